# GATE-LEVEL CHECKS (outside CI, after make synth)
# Each unit's netlist replaces its RTL in turn, with the rest of the block in RTL.
# The combiner's tap products stay RTL, as 256 of them do not fit the simulator.
# Parameters of black boxes are dropped by the stitch, as for timing.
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

# netlists and replaced RTL of each unit
gate_netlist = $(SYN_WORK)/results/asap7/$(1)/part/1_2_yosys.v
gate_parts = $(if $(filter ayb_combiner,$(1)),ayb_combiner ayb_cmb_lane, \
  $(if $(filter ayb_solver,$(1)),ayb_solver ayb_solver_colbuf,$(1)))
gate_replaced = $(foreach module,$(call gate_parts,$(1)),$(filter %/$(module).v,$(GATE_RTL)))

.PHONY: gate-reset
gate-reset: $(addprefix gate-reset-,$(GATE_UNITS))

gate-reset-%:
	@for netlist in $(foreach part,$(call gate_parts,$*),$(call gate_netlist,$(part))); do \
	  test -s $$netlist || { echo "FAIL: no netlist $$netlist, run make synth"; exit 1; }; \
	done
	mkdir -p $(GATE_BUILD)
	STITCH_ABSTRACTS="ayb_cmb_prod ayb_cmb_lane ayb_solver_colbuf $(SYNTH_UNITS)" \
	  syn/stitch.sh $(GATE_BUILD)/$*.v $* \
	  $(foreach part,$(call gate_parts,$*),$(call gate_netlist,$(part)))
	iverilog -g2005 -o $(GATE_BUILD)/reset_$*.vvp -s ayb_gate_reset_tb -I rtl/include \
	  dv/gate/ayb_gate_reset_tb.v $(GATE_BUILD)/$*.v \
	  $(filter-out $(call gate_replaced,$*),$(GATE_RTL)) $(GATE_MACROS) $(GATE_CELLS) \
	  > $(GATE_BUILD)/reset_$*.build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(GATE_BUILD)/reset_$*.build.log | tail -20; exit 1; }
	vvp -n $(GATE_BUILD)/reset_$*.vvp > $(GATE_BUILD)/reset_$*.log 2>&1
	@grep -E '^(PASS|FAIL)' $(GATE_BUILD)/reset_$*.log | head -12
	@grep -q '^PASS' $(GATE_BUILD)/reset_$*.log
	@! grep -q '^FAIL' $(GATE_BUILD)/reset_$*.log
