# Fetch path: random programs, lost reads, slot cycles, redirects and ECC
# errors, at the full queue depth and at the depth of the formal proofs

FETCH_SIM_FILES  := dv/unit/fetch/fetch_sim.f
FETCH_SEEDS      := 1 2 3 4 5 6
FETCH_SMALL_SEEDS := 1 2
FETCH_CYCLES     := 20000

.PHONY: test-fetch
test-fetch:
	@mkdir -p $(BUILD_DIR)/fetch
	@set -e; \
	run() { \
	  top=$$1; seed=$$2; log=$(BUILD_DIR)/fetch/$$1_$$2.log; \
	  if $(SIM) -f $(FETCH_SIM_FILES) --top $$top --seed $$seed +seed=$$seed \
	       +cycles=$(FETCH_CYCLES) > $$log 2>&1 \
	     && grep -q '^1 passed, 0 failed' $$log; then \
	    echo "PASS $$top seed $$seed"; \
	  else \
	    tail -n 40 $$log; echo "FAIL $$top seed $$seed ($$log)"; exit 1; \
	  fi; \
	}; \
	for seed in $(FETCH_SEEDS); do run tb_fetch $$seed; done; \
	for seed in $(FETCH_SMALL_SEEDS); do run tb_fetch_small $$seed; done

UNIT_TESTS += test-fetch
