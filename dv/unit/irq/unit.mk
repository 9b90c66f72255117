# Interrupt controller against the testbench's cycle model, at 64 sources and
# at the 8 sources of the formal proofs, and once from a random start state

IRQ_SIM_FILES   := dv/unit/irq/files.f
IRQ_SEEDS       := 1 2 3 4 5
IRQ_SMALL_SEEDS := 1 2 3
IRQ_CYCLES      := 100000

.PHONY: test-irq
test-irq:
	@mkdir -p $(BUILD_DIR)/irq
	@set -e; \
	run() { \
	  top=$$1; seed=$$2; shift 2; log=$(BUILD_DIR)/irq/$${top}_$${seed}.log; \
	  if $(SIM) -f $(IRQ_SIM_FILES) --top $$top --seed $$seed "$$@" +seed=$$seed \
	       +cycles=$(IRQ_CYCLES) > $$log 2>&1 \
	     && grep -q '^1 passed, 0 failed' $$log; then \
	    echo "PASS $$top seed $$seed"; \
	  else \
	    tail -n 40 $$log; echo "FAIL $$top seed $$seed ($$log)"; exit 1; \
	  fi; \
	}; \
	for seed in $(IRQ_SEEDS); do run tb_irq $$seed; done; \
	for seed in $(IRQ_SMALL_SEEDS); do run tb_irq_small $$seed; done; \
	run tb_irq 11 --random-init ams_irq

UNIT_TESTS += test-irq
