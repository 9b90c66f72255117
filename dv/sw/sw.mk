# Test programs: every .S or .c under dv/tests/cases/<group>/ builds into
# $(SW_BUILD)/<name>.elf and <name>.hex, and so does every generated source
# in $(SW_BUILD)/gen.

BUILD_DIR ?= build
SW_BUILD = $(BUILD_DIR)/sw
RISCV_PREFIX ?= riscv64-unknown-elf-
RISCV_CC = $(RISCV_PREFIX)gcc
RISCV_OBJCOPY = $(RISCV_PREFIX)objcopy
RISCV_OBJDUMP = $(RISCV_PREFIX)objdump

SW_CFLAGS = -march=rv32imc_zicsr_zifencei -mabi=ilp32 -O2 -nostdlib -nostartfiles \
            -mno-relax -ffreestanding -fno-tree-loop-distribute-patterns \
            -T dv/sw/link.ld -Wl,--no-warn-rwx-segments -Idv/sw -Wall
SW_COMMON = dv/sw/crt0.S dv/sw/ams_test.h dv/sw/link.ld

# Float programs run on Zfinx: the float instructions read and write the
# integer registers. Every other program keeps plain rv32imc, so that a float
# instruction there is a build error.
SW_FLOAT_MARCH = -march=rv32imc_zfinx_zicsr_zifencei
SW_EXTRA_FLAGS =
SW_GROUPS = $(notdir $(wildcard dv/tests/cases/*))

# Every program lands in one folder, so names must be unique across groups
SW_NAMES = $(basename $(notdir $(wildcard dv/tests/cases/*/*.S dv/tests/cases/*/*.c)))
SW_DUPLICATES = $(strip $(foreach name,$(sort $(SW_NAMES)),$(if $(word 2,$(filter $(name),$(SW_NAMES))),$(name))))
ifneq ($(SW_DUPLICATES),)
$(error test programs with the same name in two groups: $(SW_DUPLICATES))
endif

define SW_GROUP_RULES
$$(SW_BUILD)/%.elf: dv/tests/cases/$(1)/%.S $$(SW_COMMON)
	@mkdir -p $$(@D)
	$$(RISCV_CC) $$(SW_CFLAGS) $$(SW_EXTRA_FLAGS) -o $$@ dv/sw/crt0.S $$<

$$(SW_BUILD)/%.elf: dv/tests/cases/$(1)/%.c $$(SW_COMMON)
	@mkdir -p $$(@D)
	$$(RISCV_CC) $$(SW_CFLAGS) $$(SW_EXTRA_FLAGS) -o $$@ dv/sw/crt0.S $$<
endef
$(foreach group,$(SW_GROUPS),$(eval $(call SW_GROUP_RULES,$(group))))

# The boot programs keep their code at a fixed ITCM address and the hart
# never runs the start-up code, so they are linked without it
BOOT_PROGRAMS = $(basename $(notdir $(wildcard dv/tests/cases/reset/boot_*.S)))
$(addprefix $(SW_BUILD)/,$(addsuffix .elf,$(BOOT_PROGRAMS))): $(SW_BUILD)/%.elf: \
    dv/tests/cases/reset/%.S dv/tests/cases/reset/boot_program.h $(SW_COMMON)
	@mkdir -p $(@D)
	$(RISCV_CC) $(SW_CFLAGS) $(SW_EXTRA_FLAGS) -o $@ $<

$(SW_BUILD)/%.elf: $(SW_BUILD)/gen/%.S $(SW_COMMON)
	@mkdir -p $(@D)
	$(RISCV_CC) $(SW_CFLAGS) $(SW_EXTRA_FLAGS) -o $@ dv/sw/crt0.S $<

$(SW_BUILD)/%.hex: $(SW_BUILD)/%.elf
	$(RISCV_OBJCOPY) -O verilog $< $@

$(SW_BUILD)/%.dis: $(SW_BUILD)/%.elf
	$(RISCV_OBJDUMP) -d $< > $@

.PRECIOUS: $(SW_BUILD)/%.elf $(SW_BUILD)/%.hex $(SW_BUILD)/gen/%.S

# Random programs with traffic: each seed also draws an interrupt schedule,
# DMA traffic, the arbiter mode, peripheral latencies and errors and debug
# halts and steps, which go on the program's tb-args line. Seeds 38 and 40
# are the two of a wider run over seeds 25 to 48 that failed. Of a run over
# seeds 41 to 400, seeds 125, 185, 325 and 327 request a resume in the slot of
# a slave write into ITCM, and 159, 225, 241 and 289 raise the cover counts
# the most.
RANDOM_TRAFFIC_SEEDS = $(shell seq 1 24) 38 40 125 185 325 327 159 225 241 289

# The mixed programs add controller writes from the thread, breakpoint
# comparators and partial, two-word and data writes into ITCM. These seeds
# are the ones of a run over seeds 1 to 120 that failed at first: resumes in
# a write slot, a BTIC fill notice after a write slot and a wfi woken in one.
MIXED_TRAFFIC_SEEDS = 14 26 29 32 66
# Float traffic programs mix float instructions with random operands and
# rounding modes into the traffic programs
FLOAT_TRAFFIC_SEEDS = 1 2 3 4 5 6
# Stacking programs turn register stacking on over the traffic of their
# seed. Their handlers keep no register of the thread and lean on the frame,
# and entries from U-mode run on a stack of their own. The seeds give slot
# mode and debug halts (1), many U-mode stretches and ecall handlers (10),
# the mixed writes in slot mode (3) and float work in the handlers (6). Of a
# run over seeds 1 to 12 of each kind, traffic seed 3 has a slot in the first
# WB cycle of a stacked mret and seed 4 a slave write into ITCM that waits
# through a stacked take, where the model and the design first disagreed.
STACK_TRAFFIC_SEEDS = 1 3 4 10
STACK_MIXED_TRAFFIC_SEEDS = 3
STACK_FLOAT_TRAFFIC_SEEDS = 6
RANDOM_TRAFFIC_PROGRAMS = $(addprefix random_traffic_,$(RANDOM_TRAFFIC_SEEDS)) \
                          $(addprefix mixed_traffic_,$(MIXED_TRAFFIC_SEEDS)) \
                          $(addprefix float_traffic_,$(FLOAT_TRAFFIC_SEEDS)) \
                          $(addprefix stack_traffic_,$(STACK_TRAFFIC_SEEDS)) \
                          $(addprefix stack_mixed_traffic_,$(STACK_MIXED_TRAFFIC_SEEDS)) \
                          $(addprefix stack_float_traffic_,$(STACK_FLOAT_TRAFFIC_SEEDS))

$(SW_BUILD)/gen/random_traffic_%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	python3 dv/scripts/gen_random.py --seed $* --traffic --output $@

$(SW_BUILD)/gen/mixed_traffic_%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	python3 dv/scripts/gen_random.py --seed $* --traffic --mixed --output $@

$(SW_BUILD)/gen/float_traffic_%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	python3 dv/scripts/gen_random.py --seed $* --traffic --float --output $@

$(SW_BUILD)/float_traffic_%.elf: SW_EXTRA_FLAGS = $(SW_FLOAT_MARCH)

$(SW_BUILD)/gen/stack_traffic_%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	python3 dv/scripts/gen_random.py --seed $* --traffic --stack --output $@

$(SW_BUILD)/gen/stack_mixed_traffic_%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	python3 dv/scripts/gen_random.py --seed $* --traffic --mixed --stack --output $@

$(SW_BUILD)/gen/stack_float_traffic_%.S: dv/scripts/gen_random.py
	@mkdir -p $(@D)
	python3 dv/scripts/gen_random.py --seed $* --traffic --float --stack --output $@

$(SW_BUILD)/stack_float_traffic_%.elf: SW_EXTRA_FLAGS = $(SW_FLOAT_MARCH)

.SECONDARY: $(addprefix $(SW_BUILD)/gen/,$(addsuffix .S,$(RANDOM_TRAFFIC_PROGRAMS)))

# Directed ISA programs
ISA_SOURCES = $(wildcard dv/tests/cases/isa/*.S dv/tests/cases/isa/*.c)
ISA_PROGRAMS = $(sort $(basename $(notdir $(ISA_SOURCES))))
ISA_HEX = $(addprefix $(SW_BUILD)/,$(addsuffix .hex,$(ISA_PROGRAMS)))

.PHONY: sw-isa
sw-isa: $(ISA_HEX)

# Float programs
FPU_SOURCES = $(wildcard dv/tests/cases/fpu/*.S dv/tests/cases/fpu/*.c)
FPU_PROGRAMS = $(sort $(basename $(notdir $(FPU_SOURCES))))
FPU_HEX = $(addprefix $(SW_BUILD)/,$(addsuffix .hex,$(FPU_PROGRAMS)))

$(addprefix $(SW_BUILD)/,$(addsuffix .elf,$(FPU_PROGRAMS))): SW_EXTRA_FLAGS = $(SW_FLOAT_MARCH)

.PHONY: sw-fpu
sw-fpu: $(FPU_HEX)

# BTIC programs
BTIC_SOURCES = $(wildcard dv/tests/cases/btic/*.S dv/tests/cases/btic/*.c)
BTIC_PROGRAMS = $(sort $(basename $(notdir $(BTIC_SOURCES))))
BTIC_HEX = $(addprefix $(SW_BUILD)/,$(addsuffix .hex,$(BTIC_PROGRAMS)))

.PHONY: sw-btic
sw-btic: $(BTIC_HEX)
