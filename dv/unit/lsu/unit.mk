# Load-store unit against behavioral TCMs, a slave writer and injected errors
LSU_SEEDS := 1 2 3

.PHONY: test-lsu
test-lsu:
	set -e; for seed in $(LSU_SEEDS); do \
	  $(SIM) -f dv/unit/lsu/files.f --top tb_lsu --seed $$seed +CYCLES=30000; \
	done
	$(SIM) -f dv/unit/lsu/files.f --top tb_lsu --seed 7 --random-init ams_lsu +CYCLES=10000

UNIT_TESTS += test-lsu
