TEST_TARGETS += header-check

.PHONY: header-check
header-check:
	mkdir -p $(BUILD)/header
	$(PYTHON) sw/check_header.py --build $(BUILD)/header --header sw/ayb_regs.h \
	  --regmap rtl/include/ayb_regmap.vh --params rtl/include/ayb_params.vh
