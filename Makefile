# Amidships-MCU: lint, test and elaboration
#
#   make lint    Verilator -Wall and slang on the full-size and the small build,
#                each with and without the checker hart
#   make test    unit tests and top-level programs against the reference model
#   make elab    synthesis front end reads the whole design (latches, loops, drivers),
#                with and without the checker hart
#   make ipc     IPC of the field-oriented-control step
#   make synth   synthesis of the full-size design at the slow corner, with timing
#   make formal  proofs at small sizes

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

.PHONY: all lint lint-verilator lint-slang lint-format test elab synth clean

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
	    verible-verilog-format --flagfile=$(VERIBLE_FLAGS) --verify $$f >/dev/null 2>&1 || \
	      { echo "lint-format: $$f is not formatted" >&2; bad=1; }; \
	  done; [ $$bad -eq 0 ] && echo "lint-format: $$(echo $$files | wc -w) files formatted"

# Tests
test: $(UNIT_TESTS) $(TOP_TESTS)

# Elaboration check by the synthesis front end
elab:
	$(ELAB) $(TOP) $(RTL_FILES)
	$(ELAB) $(TOP) $(RTL_FILES) $(NO_LOCKSTEP)

# Full-size synthesis and timing estimate at the slow corner
synth:
	@mkdir -p $(BUILD_DIR)
	$(SYNTH) $(BUILD_DIR)/synth $(RTL_FILES) $(TOP) syn/ams_top.sdc $(shell nproc) | tee $(BUILD_DIR)/synth.log
	@grep -q "^worst slack" $(BUILD_DIR)/synth.log || { echo "synth: no timing report" >&2; exit 1; }

clean:
	rm -rf $(BUILD_DIR)

# Mutants: every row of dv/mutants/mutants.tsv applied to a copy and run
# against its test, rows side by side. The tests themselves must have passed
# on the unmutated tree first (make test).
MUTANT_JOBS ?= 4
.PHONY: mutants
mutants:
	@mkdir -p $(BUILD_DIR)/mutants
	@tail -n +2 dv/mutants/mutants.tsv | cut -f1 | \
	  MUTANT_BASELINE_DONE=1 BUILD_DIR=$(abspath $(BUILD_DIR)) xargs -P $(MUTANT_JOBS) -n 1 dv/mutants/run.sh \
	  > $(BUILD_DIR)/mutants/summary.txt 2>&1 || true
	@grep -v '^mutants:' $(BUILD_DIR)/mutants/summary.txt | sort -V
	@killed=$$(grep -c ': killed' $(BUILD_DIR)/mutants/summary.txt || true); \
	  waived=$$(grep -c ': waived' $(BUILD_DIR)/mutants/summary.txt || true); \
	  equivalent=$$(grep -c ': equivalent' $(BUILD_DIR)/mutants/summary.txt || true); \
	  rows=$$(tail -n +2 dv/mutants/mutants.tsv | wc -l); \
	  echo "mutants: $$killed killed, $$equivalent proved equivalent, $$waived waived, $$rows rows"; \
	  [ $$((killed + equivalent + waived)) -eq $$rows ]
