# Reference model, QEMU cross-check and random programs

BUILD_DIR ?= build
HOST_CC ?= cc
PYTHON ?= python3
MODEL_BUILD = $(BUILD_DIR)/model
MODEL_BIN = $(MODEL_BUILD)/ams_model
MODEL_SOURCES = dv/model/ams_model.c dv/model/ams_model_ecc.inc dv/model/ams_model_stack.inc \
                dv/model/ams_model_main.c dv/model/ams_model.h \
                dv/model/ams_model_fpu.c dv/model/ams_model_fpu.h

RUN_MODEL = $(PYTHON) dv/scripts/run_model.py --model $(MODEL_BIN) --nm $(RISCV_PREFIX)nm

$(MODEL_BIN): $(MODEL_SOURCES)
	@mkdir -p $(@D)
	$(HOST_CC) -O2 -g -Wall -Wextra -Werror -std=c11 -o $@ dv/model/ams_model.c dv/model/ams_model_fpu.c \
	  dv/model/ams_model_main.c

.PHONY: model
model: $(MODEL_BIN)

# ISA programs that QEMU cannot run the way the hart does: it emulates
# misaligned accesses instead of trapping, maps RAM and devices where the hart
# has none, has no uncorrectable memory words and always starts hart 0. These
# still run on the model and in the testbench. Programs that branch on
# counters or on CSRs that QEMU implements differently are compared up to the
# first such branch where QEMU goes another way.
# QEMU has neither the BTIC nor slot mode, so the programs that set their
# CSRs are left out as well. QEMU takes the PMP access fault ahead of the
# misaligned trap, where the hart takes the misaligned trap first, so
# pmp_misaligned is left out too, and QEMU has no interrupt controller for
# btic_short_fill_irq.
QEMU_SKIP = access_fault misaligned ecc_data mhartid_value btic_lock btic_tag_read slot_mode \
            pmp_misaligned btic_short_fill_flush btic_short_fill_irq
QEMU_ISA = $(filter-out $(QEMU_SKIP),$(ISA_PROGRAMS) $(BTIC_PROGRAMS) $(PMP_PROGRAMS))

# Every ISA program must pass its own checks on the model
.PHONY: model-isa
model-isa: $(MODEL_BIN) $(ISA_HEX)
	@status=0; for program in $(ISA_PROGRAMS); do \
	  if $(RUN_MODEL) $(SW_BUILD)/$$program.hex --quiet 2>$(MODEL_BUILD)/$$program.model.txt; then \
	    echo "PASS $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; \
	  else \
	    echo "FAIL $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; status=1; \
	  fi; \
	done; exit $$status

# and so must every BTIC program
.PHONY: model-btic
model-btic: $(MODEL_BIN) $(BTIC_HEX)
	@status=0; for program in $(BTIC_PROGRAMS); do \
	  if $(RUN_MODEL) $(SW_BUILD)/$$program.hex --quiet 2>$(MODEL_BUILD)/$$program.model.txt; then \
	    echo "PASS $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; \
	  else \
	    echo "FAIL $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; status=1; \
	  fi; \
	done; exit $$status

# The programs of both float groups and the float FOC step run on a QEMU CPU
# with Zfinx in place of F and D. QEMU has no interrupt controller, slot mode
# or debug module, so the programs that rely on them run on the model and in
# the testbench only.
QEMU_ZFINX_CPU = rv32,f=false,d=false,zfa=false,zfinx=true
QEMU_FLOAT_PROGRAMS = $(FPU_PROGRAMS)
QEMU_FPU_SKIP = $(filter fp_irq% fpu_irq% fpu_slot% fpu_debug% fpu_lockstep%,$(QEMU_FLOAT_PROGRAMS))
QEMU_FPU = $(filter-out $(QEMU_FPU_SKIP),$(QEMU_FLOAT_PROGRAMS)) foc_float

.PHONY: qemu-check
qemu-check: $(MODEL_BIN) $(ISA_HEX) $(BTIC_HEX) $(addprefix $(SW_BUILD)/,$(addsuffix .hex,$(QEMU_FPU)))
	@echo "not run on QEMU: $(QEMU_SKIP) $(QEMU_FPU_SKIP)"
	$(PYTHON) dv/scripts/qemu_check.py --model $(MODEL_BIN) \
	  $(addprefix $(SW_BUILD)/,$(addsuffix .elf,$(QEMU_ISA)))
	$(PYTHON) dv/scripts/qemu_check.py --model $(MODEL_BIN) --cpu $(QEMU_ZFINX_CPU) \
	  $(addprefix $(SW_BUILD)/,$(addsuffix .elf,$(QEMU_FPU)))

# Random programs on fixed seeds. The fault seeds add misaligned and
# out-of-map accesses, which QEMU does not trap the same way.
RANDOM_SEEDS = 1 2 3 5 8 13 21 34 55 89 144 233
RANDOM_FAULT_SEEDS = 4 7 11 19
RANDOM_COUNT ?= $(words $(RANDOM_SEEDS))
RANDOM_USED_SEEDS = $(wordlist 1,$(RANDOM_COUNT),$(RANDOM_SEEDS))
RANDOM_ISS_PROGRAMS = $(addprefix random_,$(RANDOM_USED_SEEDS))
# Peripheral seeds add loads and stores on the master port, with a latency
# from the seed, and with faults also bus errors and misaligned ones
RANDOM_PERIPH_SEEDS = 3 6 9 12
RANDOM_PERIPH_FAULT_SEEDS = 5 10
# Float seeds mix Zfinx instructions in, on random and special operands in
# every rounding mode, and the float fault seeds also write illegal values to
# frm and add illegal float encodings
RANDOM_FLOAT_SEEDS = 1 2 3 4 5 6
RANDOM_FLOAT_FAULT_SEEDS = 7 8
RANDOM_FLOAT_PROGRAMS = $(addprefix random_float_,$(RANDOM_FLOAT_SEEDS))
RANDOM_PROGRAMS = $(RANDOM_ISS_PROGRAMS) $(addprefix random_fault_,$(RANDOM_FAULT_SEEDS)) \
                  $(addprefix random_periph_,$(RANDOM_PERIPH_SEEDS)) \
                  $(addprefix random_periph_fault_,$(RANDOM_PERIPH_FAULT_SEEDS)) \
                  $(RANDOM_FLOAT_PROGRAMS) $(addprefix random_float_fault_,$(RANDOM_FLOAT_FAULT_SEEDS))
RANDOM_HEX = $(addprefix $(SW_BUILD)/,$(addsuffix .hex,$(RANDOM_PROGRAMS)))

$(SW_BUILD)/gen/random_periph_fault_%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/gen_random.py --seed $* --faults --periph --output $@

$(SW_BUILD)/gen/random_periph_%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/gen_random.py --seed $* --periph --output $@

$(SW_BUILD)/gen/random_float_fault_%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/gen_random.py --seed $* --faults --float --output $@

$(SW_BUILD)/gen/random_float_%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/gen_random.py --seed $* --float --output $@

$(SW_BUILD)/random_float_%.elf: SW_EXTRA_FLAGS = $(SW_FLOAT_MARCH)

$(SW_BUILD)/gen/random_fault_%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/gen_random.py --seed $* --faults --output $@

$(SW_BUILD)/gen/random_%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	$(PYTHON) dv/scripts/gen_random.py --seed $* --output $@

.PHONY: gen-random
gen-random: $(RANDOM_HEX)

.PHONY: model-random
model-random: $(MODEL_BIN) $(RANDOM_HEX)
	@status=0; for program in $(RANDOM_PROGRAMS); do \
	  if $(RUN_MODEL) $(SW_BUILD)/$$program.hex --quiet 2>$(MODEL_BUILD)/$$program.model.txt; then \
	    echo "PASS $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; \
	  else \
	    echo "FAIL $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; status=1; \
	  fi; \
	done; exit $$status

.PHONY: qemu-check-random
qemu-check-random: $(MODEL_BIN) $(RANDOM_HEX)
	$(PYTHON) dv/scripts/qemu_check.py --model $(MODEL_BIN) \
	  $(addprefix $(SW_BUILD)/,$(addsuffix .elf,$(RANDOM_ISS_PROGRAMS)))
	$(PYTHON) dv/scripts/qemu_check.py --model $(MODEL_BIN) --cpu $(QEMU_ZFINX_CPU) \
	  $(addprefix $(SW_BUILD)/,$(addsuffix .elf,$(RANDOM_FLOAT_PROGRAMS)))

# Keep generated sources for the testbench and for debugging
.SECONDARY: $(addprefix $(SW_BUILD)/gen/,$(addsuffix .S,$(RANDOM_PROGRAMS)))

# Float arithmetic against SoftFloat, on fixed seeds. The binding goes into a
# virtual environment in the build folder, because the system Python refuses
# installs of its own (PEP 668).
FPU_LIB = $(MODEL_BUILD)/libams_model_fpu.so
SOFTFLOAT_VENV = $(BUILD_DIR)/venv/softfloat
SOFTFLOAT_PYTHON = $(SOFTFLOAT_VENV)/bin/python
SOFTFLOAT_PACKAGE = softfloatpy==1.2.3.post1

$(FPU_LIB): dv/model/ams_model_fpu.c dv/model/ams_model_fpu.h
	@mkdir -p $(@D)
	$(HOST_CC) -O2 -Wall -Wextra -Werror -std=c11 -fPIC -shared -o $@ dv/model/ams_model_fpu.c

.PHONY: test-softfloat
test-softfloat: $(FPU_LIB) dv/scripts/softfloat_check.py $(SOFTFLOAT_VENV)/installed
	$(SOFTFLOAT_PYTHON) dv/scripts/softfloat_check.py --lib $(FPU_LIB) --seed 1

$(SOFTFLOAT_VENV)/installed:
	rm -rf $(SOFTFLOAT_VENV)
	$(PYTHON) -m venv $(SOFTFLOAT_VENV) || \
	  { echo "test-softfloat: no virtual environment (python3-venv missing)" >&2; exit 1; }
	$(SOFTFLOAT_PYTHON) -m pip install --quiet --disable-pip-version-check $(SOFTFLOAT_PACKAGE) || \
	  { echo "test-softfloat: $(SOFTFLOAT_PACKAGE) could not be installed" >&2; exit 1; }
	$(SOFTFLOAT_PYTHON) -c 'import softfloatpy'
	touch $@

# Part of make test
TOP_TESTS += test-softfloat model-isa model-btic model-random qemu-check qemu-check-random

# Float programs: each must pass on the model with its tb-args line
.PHONY: model-fpu
model-fpu: $(MODEL_BIN) $(FPU_HEX)
	@status=0; for program in $(FPU_PROGRAMS); do \
	  if $(RUN_MODEL) $(SW_BUILD)/$$program.hex --quiet 2>$(MODEL_BUILD)/$$program.model.txt; then \
	    echo "PASS $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; \
	  else \
	    echo "FAIL $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; status=1; \
	  fi; \
	done; exit $$status

TOP_TESTS += model-fpu

# Interrupt programs: each must pass on the model with the schedule on its
# tb-args line
IRQ_SOURCES = $(wildcard dv/tests/cases/irq/*.S dv/tests/cases/irq/*.c)
IRQ_PROGRAMS = $(sort $(basename $(notdir $(IRQ_SOURCES))))
IRQ_HEX = $(addprefix $(SW_BUILD)/,$(addsuffix .hex,$(IRQ_PROGRAMS)))

.PHONY: model-irq
model-irq: $(MODEL_BIN) $(IRQ_HEX)
	@status=0; for program in $(IRQ_PROGRAMS); do \
	  if $(RUN_MODEL) $(SW_BUILD)/$$program.hex --quiet 2>$(MODEL_BUILD)/$$program.model.txt; then \
	    echo "PASS $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; \
	  else \
	    echo "FAIL $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; status=1; \
	  fi; \
	done; exit $$status

# PMP programs: each must pass on the model, and all but pmp_misaligned on
# QEMU as well
PMP_SOURCES = $(wildcard dv/tests/cases/pmp/*.S dv/tests/cases/pmp/*.c)
PMP_PROGRAMS = $(sort $(basename $(notdir $(PMP_SOURCES))))
PMP_HEX = $(addprefix $(SW_BUILD)/,$(addsuffix .hex,$(PMP_PROGRAMS)))
qemu-check: $(PMP_HEX)

.PHONY: model-pmp
model-pmp: $(MODEL_BIN) $(PMP_HEX)
	@status=0; for program in $(PMP_PROGRAMS); do \
	  if $(RUN_MODEL) $(SW_BUILD)/$$program.hex --quiet 2>$(MODEL_BUILD)/$$program.model.txt; then \
	    echo "PASS $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; \
	  else \
	    echo "FAIL $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; status=1; \
	  fi; \
	done; exit $$status

# Peripheral programs: each must pass on the model with the responder set up
# as its tb-args line says
PERIPH_SOURCES = $(wildcard dv/tests/cases/periph/*.S dv/tests/cases/periph/*.c)
PERIPH_PROGRAMS = $(sort $(basename $(notdir $(PERIPH_SOURCES))))
PERIPH_HEX = $(addprefix $(SW_BUILD)/,$(addsuffix .hex,$(PERIPH_PROGRAMS)))

.PHONY: model-periph
model-periph: $(MODEL_BIN) $(PERIPH_HEX)
	@status=0; for program in $(PERIPH_PROGRAMS); do \
	  if $(RUN_MODEL) $(SW_BUILD)/$$program.hex --quiet 2>$(MODEL_BUILD)/$$program.model.txt; then \
	    echo "PASS $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; \
	  else \
	    echo "FAIL $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; status=1; \
	  fi; \
	done; exit $$status

TOP_TESTS += model-irq model-pmp model-periph


# The model's own stacking programs, checked on the model alone
MODEL_STACK_SOURCES = $(wildcard dv/model/programs/*.S)
MODEL_STACK_PROGRAMS = $(sort $(basename $(notdir $(MODEL_STACK_SOURCES))))
MODEL_STACK_HEX = $(addprefix $(SW_BUILD)/,$(addsuffix .hex,$(MODEL_STACK_PROGRAMS)))

.PRECIOUS: $(SW_BUILD)/model_stack_%.elf
$(SW_BUILD)/model_stack_%.elf: dv/model/programs/model_stack_%.S dv/model/programs/stack.h \
                               dv/tests/cases/irq/irq.h $(SW_COMMON)
	@mkdir -p $(@D)
	$(RISCV_CC) $(SW_CFLAGS) -o $@ dv/sw/crt0.S $<

.PHONY: model-stack
model-stack: $(MODEL_BIN) $(MODEL_STACK_HEX)
	@status=0; for program in $(MODEL_STACK_PROGRAMS); do \
	  if $(RUN_MODEL) $(SW_BUILD)/$$program.hex --quiet 2>$(MODEL_BUILD)/$$program.model.txt; then \
	    echo "PASS $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; \
	  else \
	    echo "FAIL $$program: `cat $(MODEL_BUILD)/$$program.model.txt`"; status=1; \
	  fi; \
	done; exit $$status

TOP_TESTS += model-stack
