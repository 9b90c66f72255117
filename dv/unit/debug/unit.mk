# Debug support: halt, resume, step, register access, ebreak and breakpoint
# comparators, driven by a debug-module model on the full core complex

DEBUG_SEEDS := 1 2 3

.PHONY: test-debug
test-debug:
	@mkdir -p $(BUILD_DIR)/debug
	@set -e; for seed in $(DEBUG_SEEDS); do \
	  log=$(BUILD_DIR)/debug/tb_debug_$$seed.log; \
	  if $(SIM) -f dv/unit/debug/files.f --top tb_debug --seed $$seed +seed=$$seed > $$log 2>&1 \
	     && grep -q '^tb_debug: PASS' $$log; then \
	    echo "PASS tb_debug seed $$seed"; \
	  else \
	    tail -n 40 $$log; echo "FAIL tb_debug seed $$seed ($$log)"; exit 1; \
	  fi; \
	done

UNIT_TESTS += test-debug
