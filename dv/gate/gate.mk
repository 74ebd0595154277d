# GATE-LEVEL CHECKS (outside CI, after make synth)
# Each unit's netlists replace its RTL in turn, with the rest of the block in RTL.
# A unit's netlist is stitched from its own part and the parts of its repeated
# modules (SYNTH_SUBPARTS in the Makefile). Parameters of instances of parts are
# dropped by the stitch, as for timing.
GATE_BUILD := $(BUILD)/gate
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(addprefix $(GATE_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v)
GATE_MACROS := dv/gate/fakeram7_64x256.v dv/gate/fakeram7_256x32.v \
  dv/gate/fakeregfile_128x64.v
GATE_RTL = $(shell syn/flist.sh $(RTL_F))
GATE_UNITS := ayb_top ayb_ingest ayb_presteer ayb_combiner ayb_wbank ayb_cov ayb_solver \
  ayb_regs
GATE_REPEATED := ayb_cmb_prod ayb_cmb_lane ayb_ingest_cal ayb_ingest_align ayb_cov_mac \
  ayb_solver_lane
GATE_ABSTRACTS = $(sort $(foreach unit,$(SYNTH_UNITS),$(SYNTH_SUBPARTS.$(unit)))) \
  $(SYNTH_UNITS) $(GATE_SOLVER_PARTS)

# Parts of the solver, each run alone with the rest of the solver in RTL, in the
# reset check and the top-level test. The shell is the solver's own logic.
GATE_SOLVER_PARTS := ayb_solver_colbuf ayb_solver_lane ayb_solver_load ayb_solver_gram \
  ayb_solver_pivot ayb_solver_back ayb_solver_write ayb_cfg_store ayb_solver_ctrl \
  ayb_solver_seq ayb_solver_shell

# netlists and replaced RTL of each unit or part
# This file is included before SYN_WORK is set, and rules below name netlists,
# so their folder is taken from BUILD.
GATE_SYN_RESULTS := $(abspath $(BUILD))/syn/results/asap7
gate_netlist = $(GATE_SYN_RESULTS)/$(1)/part/1_2_yosys.v
gate_parts = $(filter-out $(GATE_RESET_RTL.$(2)),$(SYNTH_SUBPARTS.$(1)) $(1))
gate_netlists = $(or $(GATE_NETLISTS.$(1)), \
  $(foreach part,$(call gate_parts,$(1),$(2)),$(call gate_netlist,$(part))))
gate_module = $(or $(GATE_MODULE.$(1)),$(1))
gate_replaced = $(foreach module,$(call gate_parts,$(1),$(2)), \
  $(filter %/$(call gate_module,$(module)).v,$(GATE_RTL)))
# With glue, which enters the build as it is, Yosys keeps every netlist as a top.
gate_hierarchy = $(if $(GATE_GLUE.$(1)), \
  delete $(call gate_module,$(1)); setattr -mod -unset top; hierarchy, \
  hierarchy -top $(call gate_module,$(1)))
gate_stitch = STITCH_ABSTRACTS="$(GATE_ABSTRACTS)" \
  STITCH_PARAMS="$(GATE_STITCH_PARAMS.$(1))" syn/stitch.sh $(2) $(call gate_module,$(1)) \
  $(GATE_GLUE.$(1)) $(call gate_netlists,$(1),$(3))

# SOLVER SEQUENCERS AND SHELL
# The solver's eight sequencers differ only in LANE, and the part flow maps a
# module once, so every LANE value is mapped as a part of its own
# (syn/config.mk), whose module is renamed after synthesis. In both checks the
# glue dv/gate/ayb_solver_seq.v stands for the RTL module and instantiates the
# netlist of its LANE. The sequencer's checker reads only ports, so it stays
# bound to the glue. The shell is the solver mapped with every sub-module a
# black box, which stays RTL and keeps its header parameters.
GATE_SEQ_PARTS := $(foreach lane,0 1 2 3 4 5 6 7,ayb_solver_seq_lane$(lane))
GATE_NETLISTS.ayb_solver_seq := $(GATE_SEQ_PARTS:%=$(GATE_BUILD)/%.v)
GATE_GLUE.ayb_solver_seq := dv/gate/ayb_solver_seq.v
GATE_MODULE.ayb_solver_shell := ayb_solver
GATE_STITCH_PARAMS.ayb_solver_shell := ayb_solver_seq.LANE ayb_solver_lane.TAG_W
# The solver's checker reads only its ports, so it stays bound to the shell.
GATE_KEPT_BINDS.ayb_solver_shell := ayb_solver_chk

$(foreach part,$(GATE_SEQ_PARTS) ayb_solver_shell,$(call gate_netlist,$(part))): \
  $(call gate_netlist,%):
	mkdir -p $(SYN_WORK)
	TMPDIR=/tmp /usr/bin/time -v -o $(SYN_WORK)/$*_synth.time $(SYN_FLOW) \
	  SYNTH_TOP=$* $@ > $(SYN_WORK)/$*_synth.log 2>&1 \
	  || { tail -20 $(SYN_WORK)/$*_synth.log; echo "FAIL: synthesis of $*"; exit 1; }
	@grep -E 'Elapsed|Maximum resident' $(SYN_WORK)/$*_synth.time

$(GATE_BUILD)/ayb_solver_seq_lane%.v: $(call gate_netlist,ayb_solver_seq_lane%)
	mkdir -p $(@D)
	sed 's/^module ayb_solver_seq(/module ayb_solver_seq_lane$*(/' $< > $@
	@grep -q '^module ayb_solver_seq_lane$*(' $@ || { echo "FAIL: no module in $<"; exit 1; }

gate-reset-ayb_solver_seq gate-test-ayb_solver_seq: $(GATE_NETLISTS.ayb_solver_seq)
gate-reset-ayb_solver_shell gate-test-ayb_solver_shell: $(call gate_netlist,ayb_solver_shell)

# The 256 tap products stay RTL in the reset check, where Icarus would run them
# on the platform's cell models.
GATE_RESET_RTL.reset := ayb_cmb_prod

# Icarus takes the memory cap of a build (GATE_MEMORY_GB, below) as a limit of
# its address space. A part that its parent instantiates with parameters
# (VERILOG_TOP_PARAMS in syn/config.mk) gets them on its netlist's header, and
# the run fails if the parent sets others, because Icarus refuses an override
# of a parameter that a module does not declare.
.PHONY: gate-reset gate-reset-solver-parts
gate-reset: $(addprefix gate-reset-,$(GATE_UNITS))
gate-reset-solver-parts: $(addprefix gate-reset-,$(GATE_SOLVER_PARTS))

gate-reset-%:
	@for netlist in $(call gate_netlists,$*,reset); do \
	  test -s $$netlist || { echo "FAIL: no netlist $$netlist, run make synth"; exit 1; }; \
	done
	mkdir -p $(GATE_BUILD)
	$(call gate_stitch,$*,$(GATE_BUILD)/$*.v,reset)
	@params="$$($(SYN_FLOW) SYNTH_TOP=$* print-VERILOG_TOP_PARAMS \
	  | sed -n 's/^VERILOG_TOP_PARAMS: *//p')"; \
	if [ -n "$$params" ]; then \
	  echo "parameters of $* on its netlist: $$params"; \
	  awk -v module=$* -v params="$$params" \
	    'BEGIN { n = split(params, p, " "); \
	       for (i = 1; i < n; i += 2) { head = head sep "parameter integer " p[i] " = " p[i + 1]; \
	         test = test " || " p[i] " != " p[i + 1]; sep = ", " } } \
	     $$0 ~ "^module " module "\\(" { sub("^module " module, "module " module " #(" head ") "); inside = 1 } \
	     inside && /^endmodule/ { print "  initial if (0" test ") begin"; \
	       print "    $$display(\"FAIL: " module " netlist has other parameters\");"; \
	       print "    $$finish;"; print "  end"; inside = 0 } \
	     { print }' $(GATE_BUILD)/$*.v > $(GATE_BUILD)/$*.params.v \
	  && mv $(GATE_BUILD)/$*.params.v $(GATE_BUILD)/$*.v; \
	  grep -q "^module $* #(" $(GATE_BUILD)/$*.v || { echo "FAIL: no header of $* for its parameters"; exit 1; }; \
	fi
	ulimit -v $$(($(GATE_MEMORY_GB) << 20)); /usr/bin/time -v -o $(GATE_BUILD)/reset_$*.build.time \
	  iverilog -g2005 -o $(GATE_BUILD)/reset_$*.vvp -s ayb_gate_reset_tb -I rtl/include \
	  dv/gate/ayb_gate_reset_tb.v $(GATE_BUILD)/$*.v \
	  $(filter-out $(call gate_replaced,$*,reset),$(GATE_RTL)) $(GATE_MACROS) $(GATE_CELLS) \
	  > $(GATE_BUILD)/reset_$*.build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(GATE_BUILD)/reset_$*.build.log | tail -20; \
	  echo "FAIL: build of $* failed, or ran past $(GATE_MEMORY_GB) GB"; exit 1; }
	ulimit -v $$(($(GATE_MEMORY_GB) << 20)); /usr/bin/time -v -o $(GATE_BUILD)/reset_$*.run.time \
	  vvp -n $(GATE_BUILD)/reset_$*.vvp > $(GATE_BUILD)/reset_$*.log 2>&1 \
	  || { tail -20 $(GATE_BUILD)/reset_$*.log; \
	  echo "FAIL: run of $* failed, or ran past $(GATE_MEMORY_GB) GB"; exit 1; }
	@grep -E 'Elapsed|Maximum resident' $(GATE_BUILD)/reset_$*.build.time $(GATE_BUILD)/reset_$*.run.time
	@grep -E '^(PASS|FAIL)' $(GATE_BUILD)/reset_$*.log | head -12
	@grep -q '^PASS' $(GATE_BUILD)/reset_$*.log
	@! grep -q '^FAIL' $(GATE_BUILD)/reset_$*.log

# TOP-LEVEL TESTS WITH ONE UNIT AS NETLIST
# Yosys flattens each module of the netlist down to its standard cells, but
# keeps the repeated parts as modules of their own. The keep_hierarchy marks of
# synthesis are cleared first, so a part is flattened into one module. Then
# dv/gate/cell_functions.py writes each cell as one assignment of its Liberty
# function, and each flop as one always block. Yosys's own Liberty import takes
# a cell apart into single gates, about four wires each, and so doubled the
# peak memory of the build. The platform's Verilog cell models are not used here, because in
# Verilator 5.052 their flops, built from user-defined primitives, update
# without the nonblocking delay, so two of them in a row pass data in one clock.
# Each repeated part is verilated alone into a library (--lib-create), bottom
# up, and its instances call that one compiled model through the wrapper that
# Verilator writes. Verilator expands every instance of a module it compiles,
# also in its hierarchical mode, and one combiner lane with its 64 tap products
# ran past 7 GB that way.
# Verilator's data-flow pass is left off and its C++ is compiled after it exits,
# to keep the peak memory of a netlist build down.
# A part mapped with parameters (VERILOG_TOP_PARAMS in syn/config.mk) gets them
# on its library's wrapper, which stops the simulation if its parent sets others.
# Checkers bound into the netlist's modules look at nets that synthesis renames
# or removes, so their binds are dropped from that build. The checkers bound to
# ayb_top stay.
GATE_JOBS ?= 2
GATE_BUILD_TIMEOUT ?= 2700
GATE_MEMORY_GB ?= 7
GATE_TIMEOUT ?= 7200
# A netlist library is tens of megabytes of straight-line C++, which GCC takes
# several times longer to compile at -O2 than at -O1.
GATE_LIBRARY_OPT ?= -O1
GATE_LIBS = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz)
GATE_VFLAGS = $(subst --binary,--cc --exe --main,$(subst -j $(TB_JOBS) ,-j $(GATE_JOBS) ,$(TB_VFLAGS)))
GATE_TEST_UNITS := ayb_top ayb_regs ayb_presteer ayb_wbank ayb_ingest ayb_cov ayb_solver ayb_combiner

GATE_TEST.ayb_top := random_config:1
# The port checker reads only the top's ports, so it stays bound to its netlist.
GATE_KEPT_BINDS.ayb_top := ayb_port_chk
GATE_TEST.ayb_regs := regs_strobe:1
GATE_TEST.ayb_presteer := random_config:1
GATE_TEST.ayb_wbank := swap_manual:1
GATE_TEST.ayb_ingest := random_config:1
GATE_TEST.ayb_ingest_cal := random_config:1
GATE_TEST.ayb_ingest_align := random_config:1
GATE_TEST.ayb_cov := adapt_sinr1:1
GATE_TEST.ayb_solver := adapt_sinr1:1
$(foreach part,$(GATE_SOLVER_PARTS),$(eval GATE_TEST.$(part) := adapt_sinr1:1))
GATE_TEST.ayb_combiner := random_config:1
gate_unbound = $(if $(GATE_GLUE.$(1)),,$(if $(wildcard rtl/$(1:ayb_%=%)/*.v), \
  $(basename $(notdir $(wildcard rtl/$(1:ayb_%=%)/*.v))), \
  $(foreach part,$(call gate_parts,$(1)),$(call gate_module,$(part)))))

.PHONY: gate-test gate-test-solver-parts
gate-test: $(addprefix gate-test-,$(GATE_TEST_UNITS))
gate-test-solver-parts: $(addprefix gate-test-,$(GATE_SOLVER_PARTS))

gate-test-%: $(ADAPT_DIR)/seed1/adapt_i3.info
	@test -n "$(GATE_TEST.$*)" || { echo "FAIL: no gate-level test named for $*"; exit 1; }
	rm -rf $(GATE_BUILD)/$* && mkdir -p $(GATE_BUILD)/$*/checkers
	$(call gate_stitch,$*,$(GATE_BUILD)/$*/$*.v)
	kept="$(filter $(GATE_REPEATED),$(call gate_parts,$*))"; \
	ulimit -v $$(($(GATE_MEMORY_GB) << 20)); TMPDIR=/tmp /usr/bin/time -v \
	  -o $(GATE_BUILD)/$*/flatten.time yosys -q -l $(GATE_BUILD)/$*/flatten.log \
	  -p "read_liberty -lib $(GATE_LIBS); read_verilog $(GATE_BUILD)/$*/$*.v; \
	  $(call gate_hierarchy,$*); setattr -mod -unset keep_hierarchy; \
	  $${kept:+setattr -mod -set keep_hierarchy 1 $$kept;} flatten; \
	  $(call gate_hierarchy,$*); opt_clean -purge; write_verilog -noattr $(GATE_BUILD)/$*/$*.cells.v"
	/usr/bin/time -v -o $(GATE_BUILD)/$*/functions.time $(PYTHON) dv/gate/cell_functions.py \
	  --netlist $(GATE_BUILD)/$*/$*.cells.v --output $(GATE_BUILD)/$*/$*.flat.v $(GATE_LIBS)
	@! grep -q '_ASAP7_75t_R' $(GATE_BUILD)/$*/$*.flat.v \
	  || { echo "FAIL: standard cells left in $(GATE_BUILD)/$*/$*.flat.v"; exit 1; }
	mkdir -p $(GATE_BUILD)/$*/blocks
	awk -v blocks="$(filter $(GATE_REPEATED),$(call gate_parts,$*))" -v dir=$(GATE_BUILD)/$*/blocks \
	  'BEGIN { n = split(blocks, names, " "); for (i = 1; i <= n; i++) block[names[i]] = 1 } \
	   /^module / { name = $$2; sub(/\(.*/, "", name); out = (name in block) ? dir "/" name ".v" : "" } \
	   out != "" { print > out; next } { print }' \
	  $(GATE_BUILD)/$*/$*.flat.v > $(GATE_BUILD)/$*/$*.rest.v
	@wrappers=; libraries=; for module in $(filter $(GATE_REPEATED),$(call gate_parts,$*)); do \
	  test -s $(GATE_BUILD)/$*/blocks/$$module.v \
	    || { echo "FAIL: $$module is not a module of the netlist"; exit 1; }; \
	  echo "library of $$module"; \
	  ( ulimit -v $$(($(GATE_MEMORY_GB) << 20)); /usr/bin/time -v \
	    -o $(GATE_BUILD)/$*/blocks/$$module.time timeout $(GATE_BUILD_TIMEOUT) sh -c \
	    "verilator --cc --lib-create $$module --top-module $$module -Wno-fatal -fno-dfg \
	    --x-assign unique --x-initial unique --timescale 1ps/1ps -j $(GATE_JOBS) \
	    --output-split 3000 --output-split-cfuncs 2000 \
	    --Mdir $(GATE_BUILD)/$*/blocks/$$module $(GATE_BUILD)/$*/blocks/$$module.v $$wrappers $(GATE_MACROS) \
	    && $(MAKE) -C $(GATE_BUILD)/$*/blocks/$$module -f V$$module.mk -j $(GATE_JOBS) \
	    OPT_FAST=$(GATE_LIBRARY_OPT) OPT_SLOW=$(GATE_LIBRARY_OPT) OPT_GLOBAL=-O2" ) \
	    > $(GATE_BUILD)/$*/blocks/$$module.log 2>&1 \
	    || { tail -20 $(GATE_BUILD)/$*/blocks/$$module.log; \
	    echo "FAIL: library of $$module failed, or ran past $(GATE_BUILD_TIMEOUT) s or $(GATE_MEMORY_GB) GB"; \
	    exit 1; }; \
	  params="$$($(SYN_FLOW) SYNTH_TOP=$$module print-VERILOG_TOP_PARAMS \
	    | sed -n 's/^VERILOG_TOP_PARAMS: *//p')"; \
	  if [ -n "$$params" ]; then \
	    awk -v module=$$module -v params="$$params" \
	      'BEGIN { n = split(params, p, " "); \
	         for (i = 1; i < n; i += 2) { head = head sep "parameter integer " p[i] " = " p[i + 1]; \
	           test = test " || " p[i] " != " p[i + 1]; sep = ", " } } \
	       $$0 == "module " module " (" { print "module " module " #(" head ") ("; next } \
	       /^endmodule/ { print "  initial if (0" test ") $$fatal(1, \"" module " netlist has other parameters\");" } \
	       { print }' $(GATE_BUILD)/$*/blocks/$$module/$$module.sv > $(GATE_BUILD)/$*/blocks/$$module/params.sv \
	    && mv $(GATE_BUILD)/$*/blocks/$$module/params.sv $(GATE_BUILD)/$*/blocks/$$module/$$module.sv; \
	  fi; \
	  wrappers="$(abspath $(GATE_BUILD))/$*/blocks/$$module/$$module.sv $$wrappers"; \
	  libraries="$(abspath $(GATE_BUILD))/$*/blocks/$$module/lib$$module.a $$libraries"; \
	done; echo "$$wrappers" > $(GATE_BUILD)/$*/wrappers.f; echo "$$libraries" > $(GATE_BUILD)/$*/libraries.f
	splits="$$(sed -n 's/^  wire \\\([A-Za-z0-9_]*\)\[\([0-9]*\)\] ;$$/\1 \2/p' $(GATE_BUILD)/$*/$*.rest.v \
	  | awk '{ if ($$2 + 1 > width[$$1]) width[$$1] = $$2 + 1 } END { for (net in width) print net ":" width[net] }')"; \
	for checker in $(TB_CHECKERS); do \
	  awk -v unbound="$(call gate_unbound,$*)" -v bound="$(GATE_KEPT_BINDS.$*)" -v splits="$$splits" \
	    'BEGIN { n = split(unbound, names, " "); for (i = 1; i <= n; i++) drop[names[i]] = 1; \
	       n = split(bound, names, " "); for (i = 1; i <= n; i++) keep[names[i]] = 1; \
	       n = split(splits, names, " "); for (i = 1; i <= n; i++) { split(names[i], f, ":"); bits[f[1]] = f[2] } } \
	     /^bind / { skip = ($$2 in drop) && !($$3 in keep); kept = ($$2 in drop) && ($$3 in keep); \
	       if (skip) print FILENAME ": " $$2 " " $$3 > "/dev/stderr" } \
	     kept { for (net in bits) if (index($$0, "(" net ")")) { cat = ""; \
	       for (b = bits[net] - 1; b >= 0; b--) cat = cat "\\" net "[" b "] " (b ? ", " : ""); \
	       sub("\\(" net "\\)", "({" cat "})") } } \
	     !skip { print } \
	     /^\);/ { skip = 0; kept = 0 }' $$checker > $(GATE_BUILD)/$*/checkers/$$(basename $$checker); \
	done 2> $(GATE_BUILD)/$*/dropped_binds.txt
	ulimit -v $$(($(GATE_MEMORY_GB) << 20)); /usr/bin/time -v -o $(GATE_BUILD)/$*/build.time \
	  timeout $(GATE_BUILD_TIMEOUT) sh -c 'verilator $(GATE_VFLAGS) -fno-dfg \
	  --Mdir $(GATE_BUILD)/$*/obj -o ayb_tb \
	  $(filter-out $(call gate_replaced,$*),$(GATE_RTL)) $(GATE_BUILD)/$*/$*.rest.v $(GATE_GLUE.$*) \
	  $$(cat $(GATE_BUILD)/$*/wrappers.f) $(GATE_MACROS) \
	  $(patsubst dv/checkers/%,$(GATE_BUILD)/$*/checkers/%,$(TB_SOURCES)) \
	  $$(cat $(GATE_BUILD)/$*/libraries.f) && $(MAKE) -C $(GATE_BUILD)/$*/obj -f Vayb_tb.mk -j $(GATE_JOBS) \
	  OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2' > $(GATE_BUILD)/$*/build.log 2>&1 \
	  || { tail -20 $(GATE_BUILD)/$*/build.log; \
	  echo "FAIL: build of $* failed, or ran past $(GATE_BUILD_TIMEOUT) s or $(GATE_MEMORY_GB) GB"; \
	  exit 1; }
	@for module in $(filter $(GATE_REPEATED),$(call gate_parts,$*)); do \
	  ! ls $(GATE_BUILD)/$*/obj | grep -q "^Vayb_tb_$${module}[._]" \
	    || { echo "FAIL: $$module was compiled into the testbench, not only its library"; exit 1; }; \
	  echo "$$module: one library, $$(grep -c "^ *$$module " $(GATE_BUILD)/$*/$*.flat.v) instances in its parent module, peak $$(sed -n 's/.*Maximum resident set size (kbytes): //p' $(GATE_BUILD)/$*/blocks/$$module.time) kB"; \
	done
	@grep -E 'Elapsed|Maximum resident' $(GATE_BUILD)/$*/flatten.time $(GATE_BUILD)/$*/functions.time \
	  $(GATE_BUILD)/$*/build.time
	$(PYTHON) -u dv/tb/run_tests.py --bin $(GATE_BUILD)/$*/obj/ayb_tb --out $(GATE_BUILD)/$* \
	  --jobs 1 --timeout $(GATE_TIMEOUT) --adapt-dir $(ADAPT_DIR) -v $(GATE_TEST.$*)
