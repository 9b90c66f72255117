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
.PRECIOUS: $(PNR_BUILD)/synth.done $(PNR_BUILD)/layout.done $(PNR_BUILD)/equiv.done $(PNR_BUILD)/equiv_gates.done \
  $(PNR_BUILD)/synth_units.done $(PNR_BUILD)/equiv_units.done $(PNR_BUILD)/equiv_flat.done
pnr: $(PNR_BUILD)/equiv.done $(PNR_GATE_DONE)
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

# Synthesis of the whole chip, keeping its steps for the equivalence check.
# Registers that are constant or equal to others stay, as in the synthesis
# with the units kept below, so that the two netlists pair register by
# register.
$(PNR_BUILD)/synth.done: $(PNR_DEPS)
	@mkdir -p $(@D)
	SYNTH_KEEP_REGISTERS=1 $(SYNTH) $(@D)/netlist $(RTL_FILES) $(TOP) syn/ams_top.sdc $(PNR_CORES) $(@D)/stages > $(@D)/synth.log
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

# The routed netlist against the RTL, as a chain of three proofs. The RTL of
# every unit is proved against a synthesis of the chip that keeps the units
# as modules, each module on its own with the units below it as black boxes.
# That netlist is proved against the flat netlist of the layout, and the
# flat netlist against the routed one. Each link has a wall budget of its
# own, and the exit code of each is kept for the summary, which fails on
# anything but three proofs.
# The lockstep unit's output line is kept as well, because its checker-side
# register is cleared by the checker hart's reset, which the unit makes in a
# flop, and the proof takes a clear from a flop only at a module's input.
PNR_EQUIV_UNITS = ams_core ams_fetch ams_backend ams_irq ams_pmp ams_fpu ams_itcm ams_dtcm \
  ams_axi_slave ams_axi_master ams_reset_ctrl ams_slot_counter ams_lockstep ams_lockstep_out_line
PNR_EQUIV_UNIT_WALL_S ?= 1800
PNR_EQUIV_FLAT_WALL_S ?= 3600
PNR_EQUIV_ROUTED_WALL_S ?= 1800
PNR_UNITS_NETLIST = $(PNR_BUILD)/units/netlist/$(TOP).v

# Synthesis of the chip with the units kept, for the proof alone. It waits
# for the flat synthesis, so that the two never run at once.
$(PNR_BUILD)/synth_units.done: $(PNR_DEPS) | $(PNR_BUILD)/synth.done
	@mkdir -p $(@D)/units
	SYNTH_KEEP_REGISTERS=1 $(SYNTH) $(@D)/units/netlist $(RTL_FILES) $(TOP) syn/ams_top.sdc $(PNR_CORES) $(@D)/units/stages \
	  "$(PNR_EQUIV_UNITS)" > $(@D)/units/synth.log
	touch $@

# First link: each module of the netlist with the units kept against its RTL
$(PNR_BUILD)/equiv_units.done: $(PNR_BUILD)/synth_units.done
	status=0; start=$$(date +%s); \
	  EQUIV_WALL_S=$(PNR_EQUIV_UNIT_WALL_S) $(EQUIV_UNITS) $(@D)/equiv_units $(TOP) $(RTL_FILES) \
	    $(PNR_UNITS_NETLIST) $(@D)/units/stages $(PNR_EQUIV_UNITS) > $(@D)/equiv_units.log 2>&1 || status=$$?; \
	  echo "equiv_exit $$status $$(( $$(date +%s) - start ))" > $(@D)/equiv_units.status
	touch $@

# Second link: the netlist with the units kept against the flat one,
# register by register. Both syntheses keep registers that are constant or
# equal to others, so the flat netlist lacks only registers that nothing
# in the chip reads, which the other keeps where they reach a unit's output
# port. Those are listed with their fate in the flat synthesis before the
# check runs.
$(PNR_BUILD)/equiv_flat.done: $(PNR_BUILD)/synth_units.done $(PNR_BUILD)/synth.done
	pnr/netlist_modules.py compare $(PNR_UNITS_NETLIST) $(TOP) $(@D)/netlist/$(TOP).v $(TOP) \
	  $(@D)/stages/ladder.txt > $(@D)/equiv_flat_registers.txt
	status=0; start=$$(date +%s); \
	  EQUIV_WALL_S=$(PNR_EQUIV_FLAT_WALL_S) $(EQUIV_GATES) $(@D)/equiv_flat $(TOP) \
	    $(PNR_UNITS_NETLIST) $(@D)/netlist/$(TOP).v > $(@D)/equiv_flat.log 2>&1 || status=$$?; \
	  echo "equiv_exit $$status $$(( $$(date +%s) - start ))" > $(@D)/equiv_flat.status
	touch $@

# Third link: the routed netlist against the flat one, register by register.
# The layout keeps every register under its name, so this needs no reset.
$(PNR_BUILD)/equiv_gates.done: $(PNR_BUILD)/layout.done
	pnr/netlist_modules.py compare $(@D)/netlist/$(TOP).v $(TOP) $(PNR_NETLIST) $(TOP) > $(@D)/equiv_gates_registers.txt
	status=0; start=$$(date +%s); \
	  EQUIV_WALL_S=$(PNR_EQUIV_ROUTED_WALL_S) $(EQUIV_GATES) $(@D)/equiv_gates $(TOP) $(@D)/netlist/$(TOP).v $(PNR_NETLIST) \
	    > $(@D)/equiv_gates.log 2>&1 || status=$$?; \
	  echo "equiv_exit $$status $$(( $$(date +%s) - start ))" > $(@D)/equiv_gates.status
	touch $@

# The chain passes only when every link is proved
$(PNR_BUILD)/equiv.done: $(PNR_BUILD)/equiv_units.done $(PNR_BUILD)/equiv_flat.done $(PNR_BUILD)/equiv_gates.done
	status=0; total=0; for link in equiv_units equiv_flat equiv_gates; do \
	  read -r word code seconds < $(@D)/$$link.status; \
	  [ "$$code" = 0 ] || status=1; total=$$(( total + seconds )); \
	  echo "$$link exit $$code $$seconds s"; \
	done > $(@D)/equiv.log; \
	  echo "equiv_exit $$status $$total" > $(@D)/equiv.status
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
