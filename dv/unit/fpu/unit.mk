# FPU against the reference model's float function, with the enable low a
# fifth of the time, then half the time, then from a random start state

FPU_SIM_FILES := dv/unit/fpu/files.f
FPU_MODEL_C   := dv/model/ams_model_fpu.c
FPU_SEEDS     := 1 2 3

.PHONY: test-fpu
test-fpu:
	@mkdir -p $(BUILD_DIR)/fpu
	@set -e; \
	run() { \
	  seed=$$1; shift; log=$(BUILD_DIR)/fpu/tb_fpu_$${seed}.log; \
	  if $(SIM) -f $(FPU_SIM_FILES) $(FPU_MODEL_C) --top tb_fpu --seed $$seed "$$@" > $$log 2>&1 \
	     && grep -q '^1 passed, 0 failed' $$log; then \
	    echo "PASS tb_fpu seed $$seed: $$(grep -m1 '^pipelined ops checked' $$log)," \
	      "$$(grep -m1 '^iterative runs' $$log)"; \
	  else \
	    tail -n 60 $$log; echo "FAIL tb_fpu seed $$seed ($$log)"; exit 1; \
	  fi; \
	}; \
	for seed in $(FPU_SEEDS); do run $$seed; done; \
	run 4 +ENABLE_PERCENT=50; \
	run 5 --random-init ams_fpu

UNIT_TESTS += test-fpu
