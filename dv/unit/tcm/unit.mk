# TCM subsystem: SECDED code, arbitration, initializer, error capture, scrub
TCM_SIM_FILES := dv/unit/tcm/tcm_sim.f
TCM_SEEDS     := 1 2 3 4 5 6 7 8

.PHONY: test-tcm
test-tcm:
	set -e; for seed in $(TCM_SEEDS); do \
	  $(SIM) -f $(TCM_SIM_FILES) --top tb_tcm --seed $$seed; \
	done

UNIT_TESTS += test-tcm
