# PMP check against the testbench's byte-level model of the rules, at 16 and
# 4 entries, once more under Verilator with line coverage, and the
# synthesis front end on the module alone
PMP_FILES       := dv/unit/pmp/files.f
PMP_SEEDS       := 1 2 3 4 5 6
PMP_SMALL_SEEDS := 1 2
PMP_OUT         := $(BUILD_DIR)/pmp

.PHONY: test-pmp
test-pmp:
	@mkdir -p $(PMP_OUT)
	@set -e; \
	run() { \
	  top=$$1; seed=$$2; log=$(PMP_OUT)/$$1_$$2.log; \
	  if $(SIM) -f $(PMP_FILES) --top $$top --seed $$seed +seed=$$seed > $$log 2>&1 \
	     && grep -q '^1 passed, 0 failed' $$log; then \
	    echo "PASS $$top seed $$seed"; \
	  else \
	    tail -n 40 $$log; echo "FAIL $$top seed $$seed ($$log)"; exit 1; \
	  fi; \
	}; \
	for seed in $(PMP_SEEDS); do run tb_pmp $$seed; done; \
	for seed in $(PMP_SMALL_SEEDS); do run tb_pmp_small $$seed; done
	verilator --binary --timing --assert --coverage-line -Wno-fatal -j 4 \
	  --top-module tb_pmp -f $(PMP_FILES) --Mdir $(PMP_OUT)/verilator -o tb_pmp \
	  > $(PMP_OUT)/verilator_build.log 2>&1 \
	  || { tail -n 40 $(PMP_OUT)/verilator_build.log; echo "FAIL tb_pmp Verilator build"; exit 1; }
	$(PMP_OUT)/verilator/tb_pmp +seed=7 +verilator+coverage+file+$(PMP_OUT)/coverage.dat \
	  > $(PMP_OUT)/verilator_7.log 2>&1 \
	  && grep -q '^1 passed, 0 failed' $(PMP_OUT)/verilator_7.log \
	  || { tail -n 40 $(PMP_OUT)/verilator_7.log; echo "FAIL tb_pmp Verilator seed 7"; exit 1; }
	@echo "PASS tb_pmp Verilator seed 7"
	$(ELAB) ams_pmp rtl/pmp/pmp.f > $(PMP_OUT)/elab.log 2>&1 \
	  || { cat $(PMP_OUT)/elab.log; echo "FAIL ams_pmp elaboration"; exit 1; }
	@echo "PASS ams_pmp elaboration"

UNIT_TESTS += test-pmp
