# Load-store unit against behavioral TCMs, a slave writer and injected errors,
# and the CSR file against a model of the CSR rules
LSU_SEEDS := 1 2 3
CSR_SEEDS := 1 2 3

.PHONY: test-lsu test-csr
test-lsu:
	set -e; for seed in $(LSU_SEEDS); do \
	  $(SIM) -f dv/unit/lsu/files.f --top tb_lsu --seed $$seed +CYCLES=30000; \
	done
	$(SIM) -f dv/unit/lsu/files.f --top tb_lsu --seed 7 --random-init ams_lsu +CYCLES=10000

test-csr:
	set -e; for seed in $(CSR_SEEDS); do \
	  $(SIM) -f dv/unit/lsu/csr_files.f --top tb_csr --seed $$seed +CYCLES=40000; \
	done
	$(SIM) -f dv/unit/lsu/csr_files.f --top tb_csr --seed 7 --random-init ams_csr +CYCLES=10000

UNIT_TESTS += test-lsu test-csr
