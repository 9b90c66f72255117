# Layout of every unit: synthesis, place and route, equivalence, figures

PNR_ALL_UNITS = ams_fetch ams_backend ams_irq ams_pmp ams_itcm ams_dtcm ams_axi_slave ams_axi_master \
  ams_reset_ctrl ams_slot_counter ams_lockstep ams_fpu
PNR_UNITS ?= $(PNR_ALL_UNITS)
PNR_CORES ?= 3
PNR_BUILD = $(BUILD_DIR)/pnr
PNR_DEPS = $(RTL_FILES) $(shell cat $(RTL_FILES)) syn/ams_top.sdc syn/unit_budgets.sdc
PNR_FLOW_DEPS = pnr/config.mk pnr/before_place.tcl pnr/after_floorplan.tcl pnr/corner_report.tcl

# Gate-level runs of the whole chip as synthesized, one a program. The float
# program checks its own results and flags, so its pass means more than known
# outputs and two harts that agree.
PNR_GATE_PROGRAMS ?= muldiv fpu_csr
PNR_GATE_DONE = $(foreach program,$(PNR_GATE_PROGRAMS),$(PNR_BUILD)/chip/gates_$(program).done)

.PHONY: pnr pnr-units pnr-gates pnr-budgets
.PRECIOUS: $(PNR_BUILD)/%/synth.done $(PNR_BUILD)/%/layout.done
pnr: pnr-units $(PNR_GATE_DONE)
	status=0; pnr/layout_summary.py $(PNR_BUILD) $(PNR_UNITS) > $(PNR_BUILD)/summary.txt || status=$$?; \
	  cat $(PNR_BUILD)/summary.txt; \
	  for program in $(PNR_GATE_PROGRAMS); do \
	    grep -h "^ams_gates_tb:" $(PNR_BUILD)/chip/gates_$$program.log | sed "s/^/$$program: /"; \
	    grep -q "^ams_gates_tb: PASS" $(PNR_BUILD)/chip/gates_$$program.log || status=1; \
	  done; \
	  grep -h "^worst slack" $(PNR_BUILD)/chip/synth.log | sed 's/^/whole chip before layout: /'; \
	  [ $$status -eq 0 ]

pnr-units: $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit)/equiv.done)

pnr-gates: $(PNR_GATE_DONE)
	status=0; for program in $(PNR_GATE_PROGRAMS); do \
	  grep -h "^ams_gates_tb:" $(PNR_BUILD)/chip/gates_$$program.log | sed "s/^/$$program: /"; \
	  grep -q "^ams_gates_tb: PASS" $(PNR_BUILD)/chip/gates_$$program.log || status=1; \
	done; [ $$status -eq 0 ]

# Each run starts from unknown state, on the kit's cell models and a model of
# the macro
PNR_CELL_MODELS = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/, \
  asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
PNR_GATE_TB = pnr/gates/ams_gates_tb.sv pnr/gates/fakeram7_2048x39.sv

$(PNR_BUILD)/chip/synth.done: $(PNR_DEPS)
	@mkdir -p $(@D)
	$(SYNTH) $(@D)/netlist $(RTL_FILES) $(TOP) syn/ams_top.sdc $(PNR_CORES) > $(@D)/synth.log
	touch $@

$(PNR_BUILD)/chip/gates_%.done: $(PNR_BUILD)/chip/synth.done $(SW_BUILD)/%.hex $(PNR_GATE_TB)
	$(SIM) $(PNR_GATE_TB) $(@D)/netlist/$(TOP).v $(PNR_CELL_MODELS) --gates --top ams_gates_tb \
	  +hex=$(abspath $(SW_BUILD)/$*.hex) > $(@D)/gates_$*.log 2>&1 || true
	touch $@

# Port budgets of every unit from the whole chip with the units kept, timed
# by OpenSTA. The file is committed, so run this after a change of the RTL
# that moves the timing between units.
pnr-budgets:
	@mkdir -p $(PNR_BUILD)/budgets
	$(SYNTH) $(PNR_BUILD)/budgets $(RTL_FILES) $(TOP) syn/ams_top.sdc $(PNR_CORES) "" "$(PNR_ALL_UNITS)" \
	  > $(PNR_BUILD)/budgets/synth.log
	BUDGET_NETLIST=$(PNR_BUILD)/budgets/$(TOP).v BUDGET_UNITS="$(PNR_ALL_UNITS)" BUDGET_OUT=syn/unit_budgets.sdc \
	  sta -no_init -exit syn/unit_budgets.tcl > $(PNR_BUILD)/budgets/timing.log 2>&1 || \
	  { tail -20 $(PNR_BUILD)/budgets/timing.log >&2; exit 1; }
	grep "^unit_budgets:" $(PNR_BUILD)/budgets/timing.log

# Synthesis of one unit, keeping its steps for the equivalence check. The
# constraints find the unit's port budgets by DESIGN_NAME.
$(PNR_BUILD)/%/synth.done: $(PNR_DEPS)
	@mkdir -p $(@D)
	DESIGN_NAME=$* $(SYNTH) $(@D)/netlist $(RTL_FILES) $* syn/ams_top.sdc $(PNR_CORES) $(@D)/stages > $(@D)/synth.log
	touch $@

# Place and route under the flow scripts, from a clean folder every time
$(PNR_BUILD)/%/layout.done: $(PNR_BUILD)/%/synth.done $(PNR_FLOW_DEPS)
	@[ -n "$(LAYOUT_EXE)" ] && [ -n "$(FLOW_HOME)" ] || { echo "pnr: router or flow scripts missing" >&2; exit 1; }
	rm -rf $(@D)/flow
	mkdir -p $(@D)/flow
	env -u MAKEFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/pnr/config.mk PNR_SOURCE=$(CURDIR) PNR_UNIT=$* \
	  PNR_NETLIST=$(abspath $(@D)/netlist/$*.v) WORK_HOME=$(abspath $(@D)/flow) \
	  OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(PNR_CORES) finish > $(@D)/layout.log 2>&1
	touch $@

# The routed netlist against the RTL. The exit code is kept for the summary,
# which fails on anything but a proof.
$(PNR_BUILD)/%/equiv.done: $(PNR_BUILD)/%/layout.done
	status=0; $(EQUIV) $(@D)/equiv $* $(RTL_FILES) $(@D)/flow/results/asap7/$*/base/6_final.v \
	  $(@D)/stages > $(@D)/equiv.log 2>&1 || status=$$?; echo "equiv_exit $$status" > $(@D)/equiv.status
	touch $@
