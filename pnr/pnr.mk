# Layout of the whole chip in one piece: synthesis, place and route at both
# corners, equivalence, gate-level runs and figures

PNR_CORES ?= 3
PNR_BUILD = $(BUILD_DIR)/pnr
PNR_DEPS = $(RTL_FILES) $(shell cat $(RTL_FILES)) syn/ams_top.sdc
PNR_FLOW_DEPS = pnr/config.mk pnr/before_place.tcl pnr/after_floorplan.tcl pnr/corner_report.tcl pnr/path_report.tcl
PNR_RESULTS = $(PNR_BUILD)/flow/results/asap7/$(TOP)/base
PNR_NETLIST = $(PNR_RESULTS)/6_final.v

# Gate-level runs of the routed chip, one a program. The float program
# checks its own results and flags, so its pass means more than known
# outputs and two harts that agree. The stacking program needs no interrupt
# line: its stacked mret reads a hand-built frame, one doubleword of which the
# PMP refuses.
PNR_GATE_PROGRAMS ?= muldiv fpu_csr stack_frame_pmp
PNR_GATE_DONE = $(foreach program,$(PNR_GATE_PROGRAMS),$(PNR_BUILD)/gates_$(program).done)

.PHONY: pnr pnr-gates
.PRECIOUS: $(PNR_BUILD)/synth.done $(PNR_BUILD)/layout.done $(PNR_BUILD)/equiv.done $(PNR_BUILD)/equiv_gates.done
pnr: $(PNR_BUILD)/equiv.done $(PNR_BUILD)/equiv_gates.done $(PNR_GATE_DONE)
	status=0; pnr/layout_summary.py $(PNR_BUILD) $(TOP) > $(PNR_BUILD)/summary.txt || status=$$?; \
	  cat $(PNR_BUILD)/summary.txt; \
	  for program in $(PNR_GATE_PROGRAMS); do \
	    grep -h "^ams_gates_tb:" $(PNR_BUILD)/gates_$$program.log | sed "s/^/$$program: /"; \
	    grep -q "^ams_gates_tb: PASS" $(PNR_BUILD)/gates_$$program.log || status=1; \
	  done; \
	  [ $$status -eq 0 ]

pnr-gates: $(PNR_GATE_DONE)
	status=0; for program in $(PNR_GATE_PROGRAMS); do \
	  grep -h "^ams_gates_tb:" $(PNR_BUILD)/gates_$$program.log | sed "s/^/$$program: /"; \
	  grep -q "^ams_gates_tb: PASS" $(PNR_BUILD)/gates_$$program.log || status=1; \
	done; [ $$status -eq 0 ]

# Synthesis of the whole chip, keeping its steps for the equivalence check
$(PNR_BUILD)/synth.done: $(PNR_DEPS)
	@mkdir -p $(@D)
	$(SYNTH) $(@D)/netlist $(RTL_FILES) $(TOP) syn/ams_top.sdc $(PNR_CORES) $(@D)/stages > $(@D)/synth.log
	touch $@

# Place and route under the flow scripts, from a clean folder every time
$(PNR_BUILD)/layout.done: $(PNR_BUILD)/synth.done $(PNR_FLOW_DEPS)
	@[ -n "$(LAYOUT_EXE)" ] && [ -n "$(FLOW_HOME)" ] || { echo "pnr: router or flow scripts missing" >&2; exit 1; }
	rm -rf $(@D)/flow
	mkdir -p $(@D)/flow
	start=$$(date +%s); \
	  env -u MAKEFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(CURDIR)/pnr/config.mk PNR_SOURCE=$(CURDIR) \
	    PNR_NETLIST=$(abspath $(@D)/netlist/$(TOP).v) WORK_HOME=$(abspath $(@D)/flow) \
	    OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(PNR_CORES) finish > $(@D)/layout.log 2>&1; \
	  echo "wall_s $$(( $$(date +%s) - start ))" > $(@D)/layout.time
	touch $@

# The routed netlist against the RTL, as one flat design with a wall budget
# of its own for each attempt. The chip's registers relate to those of the
# RTL only after both resets, so the check is told of them. The exit code is
# kept for the summary, which fails on anything but a proof.
PNR_EQUIV_WALL_S ?= 5400
PNR_EQUIV_RESET = rst_ni=0 core_rst_ni=0

$(PNR_BUILD)/equiv.done: $(PNR_BUILD)/layout.done
	status=0; start=$$(date +%s); \
	  EQUIV_WALL_S=$(PNR_EQUIV_WALL_S) EQUIV_RESET="$(PNR_EQUIV_RESET)" $(EQUIV) $(@D)/equiv $(TOP) $(RTL_FILES) $(PNR_NETLIST) $(@D)/stages > $(@D)/equiv.log 2>&1 || status=$$?; \
	  echo "equiv_exit $$status $$(( $$(date +%s) - start ))" > $(@D)/equiv.status
	touch $@

# The routed netlist against the netlist of synthesis, register by register.
# It shows apart from the check above that the layout kept the logic, and it
# needs no reset, since both netlists have the same registers.
$(PNR_BUILD)/equiv_gates.done: $(PNR_BUILD)/layout.done
	status=0; start=$$(date +%s); \
	  $(EQUIV_GATES) $(@D)/equiv_gates $(TOP) $(@D)/netlist/$(TOP).v $(PNR_NETLIST) \
	    > $(@D)/equiv_gates.log 2>&1 || status=$$?; \
	  echo "equiv_exit $$status $$(( $$(date +%s) - start ))" > $(@D)/equiv_gates.status
	touch $@

# Each run starts from unknown state, on the kit's cell models and a model of
# the macro
PNR_CELL_MODELS = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/, \
  asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
PNR_GATE_TB = pnr/gates/ams_gates_tb.sv pnr/gates/fakeram7_2048x39.sv

$(PNR_BUILD)/gates_%.done: $(PNR_BUILD)/layout.done $(SW_BUILD)/%.hex $(PNR_GATE_TB)
	$(SIM) $(PNR_GATE_TB) $(PNR_NETLIST) $(PNR_CELL_MODELS) --gates --top ams_gates_tb \
	  +hex=$(abspath $(SW_BUILD)/$*.hex) > $(@D)/gates_$*.log 2>&1 || true
	touch $@
