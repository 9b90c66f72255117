# Lockstep unit against the testbench's cycle model of the interface rules,
# once from a random start state, and the synthesis front end on the unit
LOCKSTEP_FILES  := dv/unit/lockstep/files.f
LOCKSTEP_SEEDS  := 1 2 3 4 5
LOCKSTEP_CYCLES := 60000
LOCKSTEP_OUT    := $(BUILD_DIR)/lockstep

.PHONY: test-lockstep
test-lockstep:
	@mkdir -p $(LOCKSTEP_OUT)
	@set -e; \
	run() { \
	  seed=$$1; shift; log=$(LOCKSTEP_OUT)/tb_lockstep_$$seed.log; \
	  if $(SIM) -f $(LOCKSTEP_FILES) --top tb_lockstep --seed $$seed "$$@" +seed=$$seed \
	       +cycles=$(LOCKSTEP_CYCLES) > $$log 2>&1 \
	     && grep -q '^1 passed, 0 failed' $$log; then \
	    echo "PASS tb_lockstep seed $$seed"; \
	  else \
	    tail -n 40 $$log; echo "FAIL tb_lockstep seed $$seed ($$log)"; exit 1; \
	  fi; \
	}; \
	for seed in $(LOCKSTEP_SEEDS); do run $$seed; done; \
	run 11 --random-init ams_lockstep
	$(ELAB) ams_lockstep rtl/ams.f > $(LOCKSTEP_OUT)/elab.log 2>&1 \
	  || { cat $(LOCKSTEP_OUT)/elab.log; echo "FAIL ams_lockstep elaboration"; exit 1; }
	@echo "PASS ams_lockstep elaboration"

UNIT_TESTS += test-lockstep
