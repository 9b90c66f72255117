# Multiplier and divider against the testbench's own arithmetic
MULDIV_SEEDS := 1 2 3 4

.PHONY: test-muldiv
test-muldiv:
	set -e; for seed in $(MULDIV_SEEDS); do \
	  $(SIM) -f dv/unit/muldiv/files.f --top tb_muldiv --seed $$seed; \
	done
	$(SIM) -f dv/unit/muldiv/files.f --top tb_muldiv --seed 5 --random-init ams_div +ENABLE_PERCENT=50
	$(SIM) -f dv/unit/muldiv/files.f --top tb_muldiv --seed 6 --random-init ams_mul +ENABLE_PERCENT=95

UNIT_TESTS += test-muldiv
