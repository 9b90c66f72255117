# Amidships-MCU: lint, test and elaboration
#
#   make lint    Verilator -Wall and slang on the full-size and the small build,
#                each with and without the checker hart
#   make test    unit tests and top-level programs against the reference model
#   make elab    synthesis front end reads the whole design (latches, loops, drivers),
#                with and without the checker hart
#   make ipc     IPC of the field-oriented-control step
#   make synth   synthesis of the full-size design at the slow corner, with timing
#   make reset-paths  the hart reset path check, on a synthesis of its own
#   make formal  proofs at small sizes
#   make ci      every check of CI under one make -j

BUILD_DIR ?= build
SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

# Tool commands of the team flow (simulator, synthesis) live in tools/
include tools/tools.mk

RTL_FILES      := rtl/ams.f
RTL_SIM_FILES  := rtl/ams_sim.f
TOP            := ams_top

# Small sizes used by the formal proofs
SMALL_PARAMS   := -GBTIC_ENTRIES=4 -GFETCH_QUEUE_DEPTH=2 -GNUM_IRQ=8

# Build without the checker hart and the lockstep unit
NO_LOCKSTEP    := -GLOCKSTEP=0

UNIT_TESTS :=
include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/sw/sw.mk
-include dv/model/model.mk
-include dv/tb/tb.mk
-include formal/formal.mk
include pnr/pnr.mk

.PHONY: all lint lint-verilator lint-slang lint-format test elab synth synth-unit clean

all: lint test elab

# Lint
lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_FILES) rtl/lint/waivers.vlt
	verilator --lint-only -Wall --top-module $(TOP) $(SMALL_PARAMS) -f $(RTL_FILES) rtl/lint/waivers.vlt
	verilator --lint-only -Wall --top-module $(TOP) $(NO_LOCKSTEP) -f $(RTL_FILES) rtl/lint/waivers.vlt
	verilator --lint-only -Wall --top-module $(TOP) $(SMALL_PARAMS) $(NO_LOCKSTEP) -f $(RTL_FILES) rtl/lint/waivers.vlt

lint-slang:
	slang --quiet --top $(TOP) -f $(RTL_FILES)
	slang --quiet --top $(TOP) $(SMALL_PARAMS) -f $(RTL_FILES)
	slang --quiet --top $(TOP) $(NO_LOCKSTEP) -f $(RTL_FILES)
	slang --quiet --top $(TOP) $(SMALL_PARAMS) $(NO_LOCKSTEP) -f $(RTL_FILES)

# Every RTL and checker file must already be in Verible's format
VERIBLE_FLAGS := rtl/lint/verible_format.flags

lint-format:
	@files=$$(find rtl -name '*.sv' | sort); \
	  [ -n "$$files" ] || { echo "lint-format: no RTL files found" >&2; exit 1; }; \
	  bad=0; for f in $$files; do \
	    verible-verilog-syntax $$f >/dev/null 2>&1 || \
	      { echo "lint-format: $$f does not parse" >&2; bad=1; }; \
	    verible-verilog-format --flagfile=$(VERIBLE_FLAGS) --verify $$f >/dev/null 2>&1 || \
	      { echo "lint-format: $$f is not formatted" >&2; bad=1; }; \
	  done; [ $$bad -eq 0 ] && echo "lint-format: $$(echo $$files | wc -w) files formatted"

# Tests
test: $(UNIT_TESTS) $(TOP_TESTS)

# Elaboration check by the synthesis front end
elab:
	$(ELAB) $(TOP) $(RTL_FILES)
	$(ELAB) $(TOP) $(RTL_FILES) $(NO_LOCKSTEP)

# Full-size synthesis and timing estimate at the slow corner. A worst slack
# below the target, or none that can be read, fails the target.
SYNTH_SLACK_TARGET_PS = 0

SYNTH_THREADS ?= $(shell nproc)

synth:
	@mkdir -p $(BUILD_DIR)
	$(SYNTH_CHIP) $(BUILD_DIR)/synth $(RTL_FILES) $(TOP) syn/ams_top.sdc $(SYNTH_THREADS) | tee $(BUILD_DIR)/synth.log
	@status=0; \
	  if slack=$$($(SYNTH_SLACK) $(BUILD_DIR)/synth.log); then \
	    awk -v slack="$$slack" -v target=$(SYNTH_SLACK_TARGET_PS) 'BEGIN { \
	      met = slack + 0 >= target + 0; \
	      printf "synth: worst slack %+.1f ps (target at least %s ps, %s)\n", slack, target, met ? "met" : "missed"; \
	      exit !met }' || status=1; \
	  else \
	    echo "synth: no worst slack figure in $(BUILD_DIR)/synth.log" >&2; status=1; \
	  fi; \
	  exit $$status

# Hart reset paths through set and clear arcs (pnr/reset_paths.tcl), on a
# synthesis of its own that keeps the block nets under their names, because
# the check sets them to a constant. Naming them costs the timing estimate
# far more than the chip's margin, so make synth and make pnr leave them
# unnamed.
RESET_BLOCK_NETS := hart_block gen_lockstep.u_lockstep.u_out_line.checker_block_cmp_q
RESET_PATHS_NETLIST ?= $(BUILD_DIR)/synth_reset_paths/$(TOP).v
RESET_PATHS_REPORT = $(BUILD_DIR)/reset_paths.rpt

.PHONY: reset-paths
reset-paths:
	@mkdir -p $(BUILD_DIR)
	SYNTH_NAMED_NETS="$(RESET_BLOCK_NETS)" $(SYNTH_CHIP) $(BUILD_DIR)/synth_reset_paths $(RTL_FILES) $(TOP) \
	  syn/ams_top.sdc $(SYNTH_THREADS) > $(BUILD_DIR)/synth_reset_paths.log
	@[ -f $(RESET_PATHS_NETLIST) ] || { echo "reset-paths: $(RESET_PATHS_NETLIST) missing" >&2; exit 1; }
	@rm -f $(RESET_PATHS_REPORT)
	@status=0; RESET_PATHS_NETLIST=$(RESET_PATHS_NETLIST) RESET_PATHS_REPORT=$(RESET_PATHS_REPORT) RESET_PATHS_TOP=$(TOP) \
	  sta -no_init -no_splash -exit syn/reset_paths.tcl > $(BUILD_DIR)/reset_paths.log 2>&1 || status=$$?; \
	  [ -f $(RESET_PATHS_REPORT) ] && [ "$$(tail -n 1 $(RESET_PATHS_REPORT))" = "section end" ] || \
	    { echo "reset-paths: no whole report, see $(BUILD_DIR)/reset_paths.log" >&2; exit 1; }; \
	  grep -E '^(hart|start|endpoint|failure) ' $(RESET_PATHS_REPORT) | sed 's/^/reset-paths: /'; \
	  unblocked=$$(awk '$$1 == "unblocked_paths" { print $$2 }' $(RESET_PATHS_REPORT)); \
	  result=$$(awk '$$1 == "result" { print $$2 }' $(RESET_PATHS_REPORT)); \
	  echo "reset-paths: $$unblocked unblocked paths, $$result (report $(RESET_PATHS_REPORT))"; \
	  [ $$status -eq 0 ] && [ "$$result" = pass ] && [ "$$unblocked" = 0 ]

# One module alone, for its size (make synth-unit UNIT=ams_stack). Its ports
# have no delays of their own, so its slack says nothing of the chip.
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT" >&2; exit 1; }
	@mkdir -p $(BUILD_DIR)
	$(SYNTH_CHIP) $(BUILD_DIR)/synth_$(UNIT) $(RTL_FILES) $(UNIT) syn/ams_top.sdc $(shell nproc) > $(BUILD_DIR)/synth_$(UNIT).log 2>&1
	@grep -q "^area" $(BUILD_DIR)/synth_$(UNIT).log || { echo "synth-unit: no area report" >&2; exit 1; }
	@grep "^area" $(BUILD_DIR)/synth_$(UNIT).log

clean:
	rm -rf $(BUILD_DIR)

# Mutants: every row of dv/mutants/mutants.tsv applied to a copy and run
# against its test, rows side by side under make -j. A row waits for its own
# test to pass on this tree first: a unit test target, or the result of a
# top-level program. A row with any other test has run.sh check the test on
# an unmutated copy itself.
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_DIR = $(BUILD_DIR)/mutants
MUTANT_ROWS := $(shell awk -F'\t' 'NR > 1 { split($$6, word, " "); print $$1 "|" word[1] "|" word[2] }' $(MUTANT_TABLE))
MUTANT_RESULTS = $(foreach row,$(MUTANT_ROWS),$(MUTANT_DIR)/$(firstword $(subst |, ,$(row))).result)

# Row rule: id, first word of the test, second word
mutant_program_result = $(TB_BUILD)/run/$(patsubst PROGRAM=%,%,$(1)).result
MUTANT_NO_BASELINE = fails without the mutant, nothing to judge

define MUTANT_ROW
$(MUTANT_DIR)/$(1).result: mutant-force $(if $(filter run-top,$(2)),$(call mutant_program_result,$(3)),$(filter test-%,$(2)))
	@mkdir -p $$(@D)
	@$(if $(filter run-top,$(2)),grep -q '^PASS' $(call mutant_program_result,$(3)) || \
	  { echo "$(1): test '$(2) $(3)' $(MUTANT_NO_BASELINE)" > $$@; exit 0; };) \
	$(if $(filter run-top test-%,$(2)),MUTANT_BASELINE_DONE=1) BUILD_DIR=$(abspath $(BUILD_DIR)) \
	  dv/mutants/run.sh $(1) > $$@ 2>&1 || true
endef
$(foreach row,$(MUTANT_ROWS),$(eval $(call MUTANT_ROW,$(word 1,$(subst |, ,$(row))),$(word 2,$(subst |, ,$(row))),$(word 3,$(subst |, ,$(row))))))

.PHONY: mutants mutant-force
mutant-force:

mutants: $(MUTANT_RESULTS)
	@cat $(MUTANT_RESULTS) > $(MUTANT_DIR)/summary.txt
	@grep -v '^mutants:' $(MUTANT_DIR)/summary.txt | sort -V
	@killed=$$(grep -c ': killed' $(MUTANT_DIR)/summary.txt || true); \
	  waived=$$(grep -c ': waived' $(MUTANT_DIR)/summary.txt || true); \
	  equivalent=$$(grep -c ': equivalent' $(MUTANT_DIR)/summary.txt || true); \
	  rows=$$(tail -n +2 $(MUTANT_TABLE) | wc -l); \
	  echo "mutants: $$killed killed, $$equivalent proved equivalent, $$waived waived, $$rows rows"; \
	  [ $$((killed + equivalent + waived)) -eq $$rows ]

# CI: the checks under one job server, so that proofs, coverage, tests and
# mutants share the slots of make -j. Run with -k. Each part leaves a stamp in
# $(CI_DIR) when it passes, and .ci/run reads them.
CI_DIR = $(BUILD_DIR)/ci
CI_PARTS = lint elab formal coverage test mutants
CI_TARGETS = $(addprefix ci-,$(CI_PARTS))

.PHONY: ci ci-programs ci-parts ci-clean $(CI_TARGETS)

# The programs are built first, in a make of their own. Make starts jobs in
# passes over the goals, so the three steps from a generated source to a hex
# file would otherwise wait behind the proofs and the test runs, and coverage
# would start last. A program that fails here fails again in its part.
ci:
	-@$(MAKE) --no-print-directory ci-programs
	@$(MAKE) --no-print-directory ci-parts

ci-programs: $(COV_PROGRAMS) $(DECODER_HEX)

ci-parts: $(CI_TARGETS)

ci-clean:
	@rm -rf $(CI_DIR)

$(CI_TARGETS): ci-%: % | ci-clean
	@mkdir -p $(CI_DIR)
	@touch $(CI_DIR)/$*.passed
