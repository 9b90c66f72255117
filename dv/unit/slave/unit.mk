# AXI4 slave port: random bursts against behavioral TCMs, a reference memory
# and an independent SECDED model, on fixed seeds

SLAVE_SIM_FILES := dv/unit/slave/slave_sim.f
SLAVE_SEEDS     := 1 2 3 4 5 6
SLAVE_EPISODES  := 200

.PHONY: test-slave coverage-slave
test-slave:
	@mkdir -p $(BUILD_DIR)/slave
	@set -e; \
	run() { \
	  seed=$$1; shift; log=$(BUILD_DIR)/slave/seed_$$seed.log; \
	  if $(SIM) -f $(SLAVE_SIM_FILES) --top tb_axi_slave --seed $$seed +seed=$$seed \
	       +episodes=$(SLAVE_EPISODES) "$$@" > $$log 2>&1 \
	     && grep -q '^1 passed, 0 failed' $$log; then \
	    echo "PASS tb_axi_slave seed $$seed $$*"; \
	  else \
	    tail -n 40 $$log; echo "FAIL tb_axi_slave seed $$seed ($$log)"; exit 1; \
	  fi; \
	}; \
	for seed in $(SLAVE_SEEDS); do run $$seed; done; \
	run 7 --random-init ams_axi_slave

# Line and branch coverage of the port from a Verilator build of the testbench
SLAVE_COVERAGE_DIR := $(BUILD_DIR)/slave/coverage

coverage-slave:
	@mkdir -p $(SLAVE_COVERAGE_DIR)
	verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal \
	  --top-module tb_axi_slave -f $(SLAVE_SIM_FILES) -Mdir $(SLAVE_COVERAGE_DIR)/obj -o tb_axi_slave
	@set -e; for seed in $(SLAVE_SEEDS); do \
	  $(SLAVE_COVERAGE_DIR)/obj/tb_axi_slave +seed=$$seed +episodes=$(SLAVE_EPISODES) \
	    +verilator+coverage+file+$(SLAVE_COVERAGE_DIR)/seed_$$seed.dat \
	    > $(SLAVE_COVERAGE_DIR)/seed_$$seed.log 2>&1; \
	  grep -q '^1 passed, 0 failed' $(SLAVE_COVERAGE_DIR)/seed_$$seed.log \
	    || { tail -n 40 $(SLAVE_COVERAGE_DIR)/seed_$$seed.log; exit 1; }; \
	done
	verilator_coverage --annotate $(SLAVE_COVERAGE_DIR)/annotated --annotate-min 1 \
	  $(SLAVE_COVERAGE_DIR)/seed_*.dat | tee $(SLAVE_COVERAGE_DIR)/summary.txt

UNIT_TESTS += test-slave
