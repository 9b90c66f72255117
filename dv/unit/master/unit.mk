# AXI4 master port: random accesses, slave delays, error responses and hart
# resets in mid-transfer, on fixed seeds and once from a random start state

MASTER_SIM_FILES := dv/unit/master/files.f
MASTER_SEEDS     := 1 2 3 4 5
MASTER_CYCLES    := 20000

.PHONY: test-master
test-master:
	@mkdir -p $(BUILD_DIR)/master
	@set -e; \
	run() { \
	  seed=$$1; shift; log=$(BUILD_DIR)/master/seed_$$seed.log; \
	  if $(SIM) -f $(MASTER_SIM_FILES) --top tb_axi_master --seed $$seed \
	       +cycles=$(MASTER_CYCLES) "$$@" > $$log 2>&1 \
	     && grep -q '^1 passed, 0 failed' $$log; then \
	    echo "PASS tb_axi_master seed $$seed $$*"; \
	  else \
	    tail -n 40 $$log; echo "FAIL tb_axi_master seed $$seed ($$log)"; exit 1; \
	  fi; \
	}; \
	for seed in $(MASTER_SEEDS); do run $$seed; done; \
	run 6 +max_delay=20; \
	run 7 --random-init ams_axi_master

UNIT_TESTS += test-master
