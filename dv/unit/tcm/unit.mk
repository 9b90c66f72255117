# TCM subsystem: SECDED code, arbitration, initializer, error capture, scrub,
# and the synthesis build of the RAM wrapper on macro models
TCM_SIM_FILES   := dv/unit/tcm/tcm_sim.f
TCM_RAM72_FILES := dv/unit/tcm/ram72_sim.f
TCM_SEEDS       := 1 2 3 4 5 6 7 8

.PHONY: test-tcm
test-tcm:
	set -e; for seed in $(TCM_SEEDS); do \
	  $(SIM) -f $(TCM_SIM_FILES) --top tb_tcm --seed $$seed; \
	done
	set -e; for seed in 1 2; do \
	  $(SIM) -f $(TCM_RAM72_FILES) --top tb_ram72 --seed $$seed; \
	done

UNIT_TESTS += test-tcm
