# Top-level testbench: programs against the reference model, IPC of the FOC step

TB_FILES = dv/tb/tb.f
TB_BUILD = $(BUILD_DIR)/tb
TB_MODEL_C = dv/model/ams_model.c dv/model/ams_model_fpu.c
TB_MODEL_PARTS = $(TB_MODEL_C) $(wildcard dv/model/*.inc) dv/model/ams_model.h dv/model/ams_model_fpu.h
TB_KNOWN_FAILURES = dv/tb/known_failures.txt

# Extra plusargs for every run (for example +trace)
TB_PLUSARGS ?=

TOP_GROUPS = timing isa btic reset dma irq periph pmp debug lockstep fpu stack
TOP_SOURCES = $(foreach group,$(TOP_GROUPS),$(wildcard dv/tests/cases/$(group)/*.S dv/tests/cases/$(group)/*.c))

# Fault runs whose site is not in the testbench yet
TOP_PENDING =

TOP_PROGRAMS = $(filter-out $(TOP_PENDING),$(sort $(basename $(notdir $(TOP_SOURCES))))) \
               $(RANDOM_PROGRAMS) $(RANDOM_TRAFFIC_PROGRAMS)
TOP_RESULTS = $(addprefix $(TB_BUILD)/run/,$(addsuffix .result,$(TOP_PROGRAMS)))

TB_RUN_ENV = SIM="$(SIM)" RTL_SIM_FILES="$(RTL_SIM_FILES)" TB_FILES="$(TB_FILES)" \
             MODEL_C="$(TB_MODEL_C)" TB_PLUSARGS="$(TB_PLUSARGS)" RISCV_PREFIX="$(RISCV_PREFIX)"

TB_DEPS = $(TB_FILES) $(wildcard dv/tb/*.sv) $(TB_MODEL_PARTS) dv/tb/run_program.sh

# One result file a program, so that make -j runs them side by side. A failed
# run still writes its result, and the summary decides.
$(TB_BUILD)/run/%.result: $(SW_BUILD)/%.hex $(TB_DEPS)
	@mkdir -p $(@D)
	@$(TB_RUN_ENV) dv/tb/run_program.sh $* $< $@

# One program by name: make run-top PROGRAM=alu_pairs
.PHONY: run-top
run-top: $(SW_BUILD)/$(PROGRAM).hex
	@mkdir -p $(TB_BUILD)/run
	@rm -f $(TB_BUILD)/run/$(PROGRAM).result
	@$(TB_RUN_ENV) dv/tb/run_program.sh $(PROGRAM) $< $(TB_BUILD)/run/$(PROGRAM).result
	@cat $(TB_BUILD)/run/$(PROGRAM).result
	@grep -q '^PASS' $(TB_BUILD)/run/$(PROGRAM).result

# Verilator build of the same testbench, with coverage for the coverage run
TB_VERILATOR_FLAGS = --binary --timing --assert --top-module ams_tb -Wno-fatal
TB_MODEL_OBJ = $(TB_BUILD)/ams_model.o $(TB_BUILD)/ams_model_fpu.o

$(TB_MODEL_OBJ): $(TB_BUILD)/%.o: dv/model/%.c $(TB_MODEL_PARTS)
	@mkdir -p $(@D)
	$(HOST_CC) -O2 -c -o $@ $<

$(TB_BUILD)/verilator/Vams_tb: $(TB_DEPS) $(TB_MODEL_OBJ)
	verilator $(TB_VERILATOR_FLAGS) -Mdir $(@D) -f $(RTL_SIM_FILES) -f $(TB_FILES) $(abspath $(TB_MODEL_OBJ))

$(TB_BUILD)/coverage/Vams_tb: $(TB_DEPS) $(TB_MODEL_OBJ)
	verilator $(TB_VERILATOR_FLAGS) --coverage -Mdir $(@D) \
	  -f $(RTL_SIM_FILES) -f $(TB_FILES) $(abspath $(TB_MODEL_OBJ))

.PHONY: tb-verilator coverage-build
tb-verilator: $(TB_BUILD)/verilator/Vams_tb
coverage-build: $(TB_BUILD)/coverage/Vams_tb

# FOC step: built for plain rv32imc at -O2, checked against the host build of
# the same C code, and its IPC measured from mcycle and minstret
HOST_CC ?= cc
FOC_DIR = dv/tests/cases/foc
FOC_BUILD = $(BUILD_DIR)/foc
FOC_TARGET_SOURCES = $(FOC_DIR)/foc.c $(FOC_DIR)/foc_step.c
FOC_CFLAGS = -O2 -march=rv32imc -mabi=ilp32 -nostdlib -nostartfiles -T dv/sw/link.ld \
             -Wl,--no-warn-rwx-segments -Idv/sw -I$(FOC_BUILD) -I$(FOC_DIR) -Wall
FOC_IPC_TARGET = 1.25

$(FOC_BUILD)/foc_reference: $(FOC_DIR)/foc_reference.c $(FOC_DIR)/foc_step.c $(FOC_DIR)/foc.h
	@mkdir -p $(@D)
	$(HOST_CC) -O2 -Wall -Wextra -o $@ $(FOC_DIR)/foc_reference.c $(FOC_DIR)/foc_step.c

$(FOC_BUILD)/foc_expected.h: $(FOC_BUILD)/foc_reference
	$< > $@

$(FOC_BUILD)/crt0.o: dv/sw/crt0.S dv/sw/ams_test.h
	@mkdir -p $(@D)
	$(RISCV_CC) -march=rv32imc_zicsr_zifencei -mabi=ilp32 -Idv/sw -c -o $@ $<

$(SW_BUILD)/foc.elf: $(FOC_BUILD)/crt0.o $(FOC_TARGET_SOURCES) $(FOC_DIR)/foc.h $(FOC_BUILD)/foc_expected.h dv/sw/link.ld
	@mkdir -p $(@D)
	$(RISCV_CC) $(FOC_CFLAGS) -o $@ $(FOC_BUILD)/crt0.o $(FOC_TARGET_SOURCES)

TOP_RESULTS += $(TB_BUILD)/run/foc.result

# IPC of the fixed-point step against its target, from the log of the run
# above. It is judged again on every call, so a target given on the command
# line counts, and make ipc writes the same result. It stays out of
# TOP_RESULTS because it is no program of its own.
FOC_IPC_CHECK = dv/tb/foc_ipc.sh
FOC_IPC_RESULT = $(TB_BUILD)/run/foc_ipc.result

.PHONY: foc-ipc-force
foc-ipc-force:

$(FOC_IPC_RESULT): $(TB_BUILD)/run/foc.result $(FOC_IPC_CHECK) foc-ipc-force
	@$(FOC_IPC_CHECK) $< $(@D)/foc.seed1.log $(FOC_IPC_TARGET) $@ > $(@D)/foc_ipc.log

TOP_FIGURE_RESULTS = $(FOC_IPC_RESULT)

# The same step in the current-loop interrupt handler, with register stacking
# on. Only the CSR accesses of its setup and measurement need Zicsr.
FOC_STACK_CFLAGS = $(subst -march=rv32imc ,-march=rv32imc_zicsr ,$(FOC_CFLAGS))
FOC_STACK_TARGET_SOURCES = $(FOC_DIR)/foc_stack.c $(FOC_DIR)/foc_step.c

$(SW_BUILD)/foc_stack.elf: $(FOC_BUILD)/crt0.o $(FOC_STACK_TARGET_SOURCES) $(FOC_DIR)/foc.h \
                           $(FOC_DIR)/foc_stack.h $(FOC_BUILD)/foc_expected.h dv/sw/link.ld
	@mkdir -p $(@D)
	$(RISCV_CC) $(FOC_STACK_CFLAGS) -o $@ $(FOC_BUILD)/crt0.o $(FOC_STACK_TARGET_SOURCES)

# The same program with stacking off, its handler saving registers itself
$(SW_BUILD)/foc_stack_off.elf: $(FOC_BUILD)/crt0.o $(FOC_DIR)/foc_stack_off.c $(FOC_STACK_TARGET_SOURCES) \
                               $(FOC_DIR)/foc.h $(FOC_DIR)/foc_stack.h $(FOC_BUILD)/foc_expected.h dv/sw/link.ld
	@mkdir -p $(@D)
	$(RISCV_CC) $(FOC_STACK_CFLAGS) -o $@ $(FOC_BUILD)/crt0.o $(FOC_DIR)/foc_stack_off.c $(FOC_DIR)/foc_step.c

TOP_RESULTS += $(TB_BUILD)/run/foc_stack.result $(TB_BUILD)/run/foc_stack_off.result

# The float step on Zfinx, checked bit for bit against the host build. Both
# builds keep to single precision, fuse only the fmaf calls and round
# divide, square root and fmaf correctly, so they agree exactly.
FOC_FLOAT_TARGET_SOURCES = $(FOC_DIR)/foc_float.c $(FOC_DIR)/foc_float_step.c
FOC_FLOAT_CFLAGS = -O2 -march=rv32imc_zfinx -mabi=ilp32 -ffp-contract=off -fno-math-errno \
                   -nostdlib -nostartfiles -T dv/sw/link.ld -Wl,--no-warn-rwx-segments \
                   -Idv/sw -I$(FOC_BUILD) -I$(FOC_DIR) -Wall

$(FOC_BUILD)/foc_float_reference: $(FOC_DIR)/foc_float_reference.c $(FOC_DIR)/foc_float_step.c \
                                  $(FOC_DIR)/foc_float.h
	@mkdir -p $(@D)
	$(HOST_CC) -O2 -Wall -Wextra -ffp-contract=off -fno-math-errno -o $@ \
	  $(FOC_DIR)/foc_float_reference.c $(FOC_DIR)/foc_float_step.c -lm

$(FOC_BUILD)/foc_float_expected.h: $(FOC_BUILD)/foc_float_reference
	$< > $@

$(SW_BUILD)/foc_float.elf: $(FOC_BUILD)/crt0.o $(FOC_FLOAT_TARGET_SOURCES) $(FOC_DIR)/foc_float.h \
                           $(FOC_BUILD)/foc_float_expected.h dv/sw/link.ld
	@mkdir -p $(@D)
	$(RISCV_CC) $(FOC_FLOAT_CFLAGS) -o $@ $(FOC_BUILD)/crt0.o $(FOC_FLOAT_TARGET_SOURCES)

TOP_RESULTS += $(TB_BUILD)/run/foc_float.result

# Figures come from the testbench's dump of foc_measure: steps, cycles,
# instructions, errors, BTIC misses, mispredicts and jalr. A run that fails
# gives no figure. An IPC below the target fails the target too, but only
# after every figure has been printed.
# The float step has no IPC target and is printed beside the fixed-point one.
# The stacked handler's figures are its entry, from cycle 0 of the request to
# the handler's first mcycle read, its return, from the handler's last read
# to the first read of the thread after the mret, and the cycles between the
# handler's two reads.
.PHONY: ipc
ipc: $(SW_BUILD)/foc.hex $(SW_BUILD)/foc_float.hex $(SW_BUILD)/foc_stack.hex $(SW_BUILD)/foc_stack_off.hex
	@mkdir -p $(TB_BUILD)/run
	@rm -f $(TB_BUILD)/run/foc.result $(TB_BUILD)/run/foc_float.result $(TB_BUILD)/run/foc_stack.result \
	  $(TB_BUILD)/run/foc_stack_off.result
	@$(TB_RUN_ENV) dv/tb/run_program.sh foc $(SW_BUILD)/foc.hex $(TB_BUILD)/run/foc.result
	@$(TB_RUN_ENV) dv/tb/run_program.sh foc_float $(SW_BUILD)/foc_float.hex $(TB_BUILD)/run/foc_float.result
	@$(TB_RUN_ENV) dv/tb/run_program.sh foc_stack $(SW_BUILD)/foc_stack.hex $(TB_BUILD)/run/foc_stack.result
	@$(TB_RUN_ENV) dv/tb/run_program.sh foc_stack_off $(SW_BUILD)/foc_stack_off.hex \
	  $(TB_BUILD)/run/foc_stack_off.result
	@cat $(TB_BUILD)/run/foc.result $(TB_BUILD)/run/foc_float.result $(TB_BUILD)/run/foc_stack.result \
	  $(TB_BUILD)/run/foc_stack_off.result
	@$(FOC_IPC_CHECK) $(TB_BUILD)/run/foc.result $(TB_BUILD)/run/foc.seed1.log $(FOC_IPC_TARGET) \
	  $(FOC_IPC_RESULT)
	@grep -q '^PASS' $(TB_BUILD)/run/foc_float.result || { echo "ipc: the float FOC run failed, no figure"; exit 1; }
	@awk '/^ams_tb: dump/ { value[n++] = $$5 } \
	  END { if (n < 6 || value[1] == 0) { print "ipc: no float measurement in the log"; exit 1 } \
	        printf "ipc: %d float FOC steps, %d instructions in %d cycles, IPC %.3f, %.1f cycles a step\n", \
	          value[0], value[2], value[1], value[2] / value[1], value[1] / value[0]; \
	        printf "ipc: in the float steps, %d BTIC misses and %d mispredicts or jalr\n", value[4], value[5] }' \
	  $(TB_BUILD)/run/foc_float.seed1.log
	@grep -q '^PASS' $(TB_BUILD)/run/foc_stack.result || { echo "ipc: the stacked FOC run failed, no figure"; exit 1; }
	@awk '/^ams_tb: dump/ { value[n++] = $$5 } \
	  END { if (n < 9 || value[0] == 0) { print "ipc: no stacked handler measurement in the log"; exit 1 } \
	        printf "ipc: %d FOC steps in the current-loop handler with stacking, %.1f cycles a step in the handler\n", \
	          value[0], value[8] / value[0]; \
	        printf "ipc: stacked entry %d to %d cycles from the request to the handler, return %d to %d cycles from the handler to the thread\n", \
	          value[4], value[5], value[6], value[7] }' \
	  $(TB_BUILD)/run/foc_stack.seed1.log
	@grep -q '^PASS' $(TB_BUILD)/run/foc_stack_off.result || { echo "ipc: the FOC run with stacking off failed, no figure"; exit 1; }
	@awk '/^ams_tb: dump/ { value[n++] = $$5 } \
	  END { if (n < 9 || value[0] == 0) { print "ipc: no measurement with stacking off in the log"; exit 1 } \
	        printf "ipc: with stacking off and registers saved by the handler, entry %d to %d cycles, return %d to %d cycles, %.1f cycles a step in the handler\n", \
	          value[4], value[5], value[6], value[7], value[8] / value[0] }' \
	  $(TB_BUILD)/run/foc_stack_off.seed1.log
	@cat $(FOC_IPC_RESULT)
	@grep -q '^PASS' $(FOC_IPC_RESULT)

# The check itself must be able to fail: two data bits flipped behind the
# model's back in a word that use_latency loads must give a mismatch
$(TB_BUILD)/run/tb_catches_hidden_error.result: $(SW_BUILD)/use_latency.hex $(TB_DEPS)
	@mkdir -p $(@D)
	@address=$$($(RISCV_PREFIX)nm $(SW_BUILD)/use_latency.elf | awk '$$3 == "t_dtcm_buffer" { print $$1 }'); \
	log=$(@D)/tb_catches_hidden_error.log; \
	$(SIM) -f $(RTL_SIM_FILES) -f $(TB_FILES) $(TB_MODEL_C) --top ams_tb --seed 1 --random-init ams_top \
	  +hex=$< +flip=$$address:8,$$address:9 > $$log 2>&1 || true; \
	if grep -q "^ERROR.*ams_tb: .*expected" $$log && ! grep -q "^ams_tb: PASS" $$log; then \
	  echo "PASS tb_catches_hidden_error" > $@; \
	else \
	  echo "FAIL tb_catches_hidden_error (the testbench did not report the hidden error)" > $@; \
	fi

TOP_RESULTS += $(TB_BUILD)/run/tb_catches_hidden_error.result

# DMA checks that must be able to fail. Slave ITCM writes while the hart runs
# take slot cycles that the model does not know of, so commits must move.
# A double error hidden from the DMA master's reference, in a word it reads
# back at the end, must give a wrong response.
$(TB_BUILD)/run/tb_catches_dma_interference.result: $(SW_BUILD)/dma_strict_busy.hex $(TB_DEPS)
	@mkdir -p $(@D)
	@log=$(@D)/tb_catches_dma_interference.log; \
	$(SIM) -f $(RTL_SIM_FILES) -f $(TB_FILES) $(TB_MODEL_C) --top ams_tb --seed 1 --random-init ams_top \
	  +hex=$< +dma_traffic +dma_itcm_write_running > $$log 2>&1 || true; \
	if grep -q "^ERROR.*ams_tb: .*commit cycle expected" $$log && ! grep -q "^ams_tb: PASS" $$log; then \
	  echo "PASS tb_catches_dma_interference" > $@; \
	else \
	  echo "FAIL tb_catches_dma_interference (no commit moved under slave ITCM writes)" > $@; \
	fi

$(TB_BUILD)/run/tb_catches_dma_data_error.result: $(SW_BUILD)/dma_strict_busy.hex $(TB_DEPS)
	@mkdir -p $(@D)
	@log=$(@D)/tb_catches_dma_data_error.log; \
	$(SIM) -f $(RTL_SIM_FILES) -f $(TB_FILES) $(TB_MODEL_C) --top ams_tb --seed 1 --random-init ams_top \
	  +hex=$< +dma_traffic +flip=80106000:3,80106000:9 +dma_readback=80106000:1 > $$log 2>&1 || true; \
	if grep -q "^ERROR.*ams_tb_dma: read beat 0 at 80106000: rresp expected 0 seen 2" $$log && \
	   ! grep -q "^ams_tb: PASS" $$log; then \
	  echo "PASS tb_catches_dma_data_error" > $@; \
	else \
	  echo "FAIL tb_catches_dma_data_error (the hidden double error was not reported)" > $@; \
	fi

TOP_RESULTS += $(TB_BUILD)/run/tb_catches_dma_interference.result \
               $(TB_BUILD)/run/tb_catches_dma_data_error.result

# The debug module's register check must be able to fail: a write through
# the port that the model is not told of must show in the next read
$(TB_BUILD)/run/tb_catches_debug_hidden_write.result: $(SW_BUILD)/debug_halt.hex $(TB_DEPS)
	@mkdir -p $(@D)
	@log=$(@D)/tb_catches_debug_hidden_write.log; \
	$(SIM) -f $(RTL_SIM_FILES) -f $(TB_FILES) $(TB_MODEL_C) --top ams_tb --seed 1 --random-init ams_top \
	  +hex=$< +dbg=halt:65,hw:x10:12345678,r:x10,resume > $$log 2>&1 || true; \
	if grep -q "^ERROR.*ams_tb_debug: read 100a .*rdata expected 000186a0 seen 12345678" $$log && \
	   ! grep -q "^ams_tb: PASS" $$log; then \
	  echo "PASS tb_catches_debug_hidden_write" > $@; \
	else \
	  echo "FAIL tb_catches_debug_hidden_write (the hidden register write was not reported)" > $@; \
	fi

TOP_RESULTS += $(TB_BUILD)/run/tb_catches_debug_hidden_write.result

# The drop check must be able to fail: a debug module that sees the request
# block a cycle late must miss the done of the read that the block drops
DEBUG_DROP_SOURCE = dv/tests/cases/debug/debug_access_core_reset.S

$(TB_BUILD)/run/tb_catches_debug_drop.result: $(SW_BUILD)/debug_access_core_reset.hex $(DEBUG_DROP_SOURCE) $(TB_DEPS)
	@mkdir -p $(@D)
	@log=$(@D)/tb_catches_debug_drop.log; \
	args=$$(sed -n 's/^.*tb-args: *//p' $(DEBUG_DROP_SOURCE)); \
	$(SIM) -f $(RTL_SIM_FILES) -f $(TB_FILES) $(TB_MODEL_C) --top ams_tb --seed 1 --random-init ams_top \
	  +hex=$< $$args +dbg_block_delay=1 > $$log 2>&1 || true; \
	if grep -q "^ERROR.*ams_tb_debug: read 100a in cycle 297: no dbg_reg_done_o in cycle 299" $$log && \
	   ! grep -q "^ams_tb: PASS" $$log; then \
	  echo "PASS tb_catches_debug_drop" > $@; \
	else \
	  echo "FAIL tb_catches_debug_drop (a missing done before the request block was not reported)" > $@; \
	fi

TOP_RESULTS += $(TB_BUILD)/run/tb_catches_debug_drop.result

# The bus check must be able to fail: a model told one cycle more than the
# responder's latency must see every response come early
$(TB_BUILD)/run/tb_catches_bus_latency.result: $(SW_BUILD)/periph_lat3.hex $(TB_DEPS)
	@mkdir -p $(@D)
	@log=$(@D)/tb_catches_bus_latency.log; \
	$(SIM) -f $(RTL_SIM_FILES) -f $(TB_FILES) $(TB_MODEL_C) --top ams_tb --seed 1 --random-init ams_top \
	  +hex=$< +periph_mem=40000000:40000fff +periph_latency=3 +periph_model_latency=4 > $$log 2>&1 || true; \
	if grep -q "^ERROR.*ams_tb: .*response cycle expected" $$log && ! grep -q "^ams_tb: PASS" $$log; then \
	  echo "PASS tb_catches_bus_latency" > $@; \
	else \
	  echo "FAIL tb_catches_bus_latency (no early response reported)" > $@; \
	fi

TOP_RESULTS += $(TB_BUILD)/run/tb_catches_bus_latency.result

# The reset check of the bus model must be able to fail: each master valid
# forced high for a cycle while rst_ni is asserted, at the start and at the
# reset in the middle of the program, must be reported six times in all
$(TB_BUILD)/run/tb_catches_valid_in_reset.result: $(SW_BUILD)/system_reset_mid_program.hex $(TB_DEPS)
	@mkdir -p $(@D)
	@log=$(@D)/tb_catches_valid_in_reset.log; \
	$(SIM) -f $(RTL_SIM_FILES) -f $(TB_FILES) $(TB_MODEL_C) --top ams_tb --seed 1 --random-init ams_top \
	  +hex=$< +sys_reset_at=900 +force_valid_in_reset > $$log 2>&1 || true; \
	missing=""; \
	for reset in 1 2; do \
	  for valid in awvalid wvalid arvalid; do \
	    grep -q "^ERROR.*axi responder: $$valid 1 while rst_ni is asserted (reset $$reset)" $$log || \
	      missing="$$missing $$valid@$$reset"; \
	  done; \
	done; \
	if [ -z "$$missing" ] && ! grep -q "^ams_tb: PASS" $$log; then \
	  echo "PASS tb_catches_valid_in_reset" > $@; \
	else \
	  echo "FAIL tb_catches_valid_in_reset (not reported:$${missing:- none, but the run passed})" > $@; \
	fi

TOP_RESULTS += $(TB_BUILD)/run/tb_catches_valid_in_reset.result

# The slot check must be able to fail: a model told that a scheduled ITCM
# write is pending one slot period late must see the refetch come early
$(TB_BUILD)/run/tb_catches_itcm_write_slot.result: $(SW_BUILD)/dma_itcm_patch.hex $(TB_DEPS)
	@mkdir -p $(@D)
	@elf=$(SW_BUILD)/dma_itcm_patch.elf; \
	target=$$($(RISCV_PREFIX)nm $$elf | awk '$$3 == "patch_fn" { print $$1 }'); \
	source=$$($(RISCV_PREFIX)nm $$elf | awk '$$3 == "patch_new" { print $$1 }'); \
	log=$(@D)/tb_catches_itcm_write_slot.log; \
	$(SIM) -f $(RTL_SIM_FILES) -f $(TB_FILES) $(TB_MODEL_C) --top ams_tb --seed 1 --random-init ams_top \
	  +hex=$< +slot_phase=0 +dma_itcm_write=300:$$target:$$source:1 +dma_itcm_model_delay=16 \
	  > $$log 2>&1 || true; \
	if grep -q "^ERROR.*ams_tb: .*commit cycle expected" $$log && ! grep -q "^ams_tb: PASS" $$log; then \
	  echo "PASS tb_catches_itcm_write_slot" > $@; \
	else \
	  echo "FAIL tb_catches_itcm_write_slot (no early refetch reported)" > $@; \
	fi

TOP_RESULTS += $(TB_BUILD)/run/tb_catches_itcm_write_slot.result

# The checks of a run that ends halted must be able to fail, on the boot
# program outside ITCM with six traps and eight reads compared. A floor of
# seven traps must fail it, and so must a script that ends with a resume and
# one that halts the hart without reading anything.
END_HALTED_SOURCE = dv/tests/cases/reset/boot_addr_outside.S
END_HALTED_ARGS_trap_floor = +min_traps=7
END_HALTED_ARGS_end_running = +min_traps=1 +dbg=halt:8,r:mcause,resume
END_HALTED_ARGS_no_reads = +min_traps=1 +dbg=halt:8

define END_HALTED_CATCH_RULE
$$(TB_BUILD)/run/tb_catches_$(1).result: $$(SW_BUILD)/boot_addr_outside.hex $$(END_HALTED_SOURCE) $$(TB_DEPS)
	@mkdir -p $$(@D)
	@log=$$(@D)/tb_catches_$(1).log; extra="$$(END_HALTED_ARGS_$(1))"; \
	args=$$$$(sed -n 's/^.*tb-args: *//p' $$(END_HALTED_SOURCE) | sed 's/+min_traps=[^ ]*//'); \
	case "$$$$extra" in *+dbg=*) args=$$$$(echo $$$$args | sed 's/+dbg=[^ ]*//') ;; esac; \
	$$(SIM) -f $$(RTL_SIM_FILES) -f $$(TB_FILES) $$(TB_MODEL_C) --top ams_tb --seed 1 --random-init ams_top \
	  +hex=$$< $$$$args $$$$extra > $$$$log 2>&1 || true; \
	if grep -q "^ERROR.*$(2)" $$$$log && ! grep -q "^ams_tb: PASS" $$$$log; then \
	  echo "PASS tb_catches_$(1)" > $$@; \
	else \
	  echo "FAIL tb_catches_$(1) ($(3))" > $$@; \
	fi

TOP_RESULTS += $$(TB_BUILD)/run/tb_catches_$(1).result
endef

$(eval $(call END_HALTED_CATCH_RULE,trap_floor,ams_tb: .* 6 traps compared with the model. at least 7 required,a run below its trap floor was not reported))
$(eval $(call END_HALTED_CATCH_RULE,end_running,ams_tb_debug: the script ended with the hart running,a run that ended running was not reported))
$(eval $(call END_HALTED_CATCH_RULE,no_reads,ams_tb_debug: the script compared no register read,a script without reads was not reported))

# Boot by DMA for programs with initialized data in DTCM: the FOC step and
# the load and store program
$(TB_BUILD)/run/%_dma_boot.result: $(SW_BUILD)/%.hex $(TB_DEPS)
	@mkdir -p $(@D)
	@$(TB_RUN_ENV) TB_PLUSARGS="$(TB_PLUSARGS) +dma_boot +dma_delay=1" \
	  dv/tb/run_program.sh $*_dma_boot $< $@

TOP_RESULTS += $(TB_BUILD)/run/foc_dma_boot.result $(TB_BUILD)/run/loadstore_dma_boot.result \
               $(TB_BUILD)/run/foc_float_dma_boot.result

# What the random programs with traffic reached, against the floors in the
# script: entries, chains, nesting, wfi, halts, steps, DMA and bus traffic
RANDOM_TRAFFIC_RESULTS = $(addprefix $(TB_BUILD)/run/,$(addsuffix .result,$(RANDOM_TRAFFIC_PROGRAMS)))

# A run that stops advancing fails at this limit instead of holding up the
# suite. A normal run takes seconds.
RANDOM_TRAFFIC_TIME_LIMIT = 300
$(RANDOM_TRAFFIC_RESULTS): SIM := timeout $(RANDOM_TRAFFIC_TIME_LIMIT) $(SIM)

.PHONY: random-cover
random-cover: $(RANDOM_TRAFFIC_RESULTS)
	@python3 dv/scripts/random_cover.py --nm $(RISCV_PREFIX)nm --sw $(SW_BUILD) \
	  --run $(TB_BUILD)/run $(RANDOM_TRAFFIC_PROGRAMS)

TOP_TESTS += random-cover

# Block without the checker hart: the same programs must keep the commit
# cycles of the model, and so of the build with it. Each run also compares
# its commit and cycle counts with those of the default build.
LOCKSTEP_OFF_PROGRAMS = alu branch muldiv loadstore btic_loops irq_nesting irq_wfi dma_strict \
                        debug_halt debug_step periph_lat3 lockstep_self_test fpu_timing \
                        foc_stack stack_traffic_1 boot_addr_outside boot_addr_odd \
                        boot_addr_odd_outside boot_addr_odd_halt
LOCKSTEP_OFF_RESULTS = $(addprefix $(TB_BUILD)/run/,$(addsuffix _lockstep0.result,$(LOCKSTEP_OFF_PROGRAMS)))

$(TB_BUILD)/run/%_lockstep0.result: $(SW_BUILD)/%.hex $(TB_BUILD)/run/%.result $(TB_DEPS)
	@$(TB_RUN_ENV) SIM="$(SIM) -GLOCKSTEP=0" RUN_LABEL=$*_lockstep0 dv/tb/run_program.sh $* $< $@
	@if grep -q '^PASS' $@; then \
	  for log in $(@D)/$*.seed*.log; do \
	    other=$${log/$*.seed/$*_lockstep0.seed}; \
	    with=$$(grep -o 'PASS .*restarts' $$log); without=$$(grep -o 'PASS .*restarts' $$other); \
	    if [ -z "$$with" ] || [ "$$with" != "$$without" ]; then \
	      echo "FAIL $*_lockstep0 (counts differ from the default build: '$$with' and '$$without')" > $@; \
	    fi; \
	  done; \
	fi

.PHONY: test-lockstep0
test-lockstep0: $(LOCKSTEP_OFF_RESULTS)
	@dv/tb/summarize.sh $(TB_KNOWN_FAILURES) $(LOCKSTEP_OFF_RESULTS)

# The timing programs of the short fetch queue at the proof sizes, with and
# without the checker hart. A queue of two packets may issue later than the
# timing rules give, so these runs compare every commit's values with the
# model but not its cycle. The testbench refuses +no_cycle_check on a build
# with the default queue, and only these rules pass it.
SMALL_SIZE_PROGRAMS = small_queue_straight small_queue_loop small_queue_li
SMALL_SIZE_RESULTS = $(addprefix $(TB_BUILD)/run/,$(addsuffix _proof_sizes.result,$(SMALL_SIZE_PROGRAMS)) \
                       $(addsuffix _proof_sizes_lockstep0.result,$(SMALL_SIZE_PROGRAMS)))

$(TB_BUILD)/run/%_proof_sizes.result: $(SW_BUILD)/%.hex $(TB_DEPS)
	@mkdir -p $(@D)
	@$(TB_RUN_ENV) SIM="$(SIM) $(SMALL_PARAMS)" TB_PLUSARGS="$(TB_PLUSARGS) +no_cycle_check" \
	  RUN_LABEL=$*_proof_sizes dv/tb/run_program.sh $* $< $@

$(TB_BUILD)/run/%_proof_sizes_lockstep0.result: $(SW_BUILD)/%.hex $(TB_DEPS)
	@mkdir -p $(@D)
	@$(TB_RUN_ENV) SIM="$(SIM) $(SMALL_PARAMS) -GLOCKSTEP=0" TB_PLUSARGS="$(TB_PLUSARGS) +no_cycle_check" \
	  RUN_LABEL=$*_proof_sizes_lockstep0 dv/tb/run_program.sh $* $< $@

.PHONY: test-small-sizes
test-small-sizes: $(SMALL_SIZE_RESULTS)
	@dv/tb/summarize.sh $(TB_KNOWN_FAILURES) $(SMALL_SIZE_RESULTS)

# Lockstep checks that must be able to fail, on the fault run of the checker
# hart's register file. Told the wrong group, the check of the first
# difference must fail. Told a detection latency of 3 or 5 cycles, the check
# of the error against our own compare must fail. With our compare blind to
# every group, the error that the block raises must be reported.
LOCKSTEP_CATCH_PROGRAM = lockstep_regfile_checker
LOCKSTEP_CATCH_SOURCE = dv/tests/cases/lockstep/$(LOCKSTEP_CATCH_PROGRAM).S
LOCKSTEP_CATCH_DEPS = $(SW_BUILD)/$(LOCKSTEP_CATCH_PROGRAM).hex $(LOCKSTEP_CATCH_SOURCE) $(TB_DEPS)

define LOCKSTEP_CATCH_RULE
$$(TB_BUILD)/run/tb_catches_lockstep_$(1).result: $$(LOCKSTEP_CATCH_DEPS)
	@mkdir -p $$(@D)
	@log=$$(@D)/tb_catches_lockstep_$(1).log; \
	args=$$$$(sed -n 's/^.*tb-args: *//p' $$(LOCKSTEP_CATCH_SOURCE) | sed 's/+lockstep_expect=[^ ]*//'); \
	$$(SIM) -f $$(RTL_SIM_FILES) -f $$(TB_FILES) $$(TB_MODEL_C) --top ams_tb --seed 1 --random-init ams_top \
	  +hex=$$(SW_BUILD)/$$(LOCKSTEP_CATCH_PROGRAM).hex $$$$args $(2) > $$$$log 2>&1 || true; \
	if grep -q "^ERROR.*ams_tb_lockstep: .*$(3)" $$$$log && ! grep -q "^ams_tb: PASS" $$$$log; then \
	  echo "PASS tb_catches_lockstep_$(1)" > $$@; \
	else \
	  echo "FAIL tb_catches_lockstep_$(1) ($(4))" > $$@; \
	fi

TOP_RESULTS += $$(TB_BUILD)/run/tb_catches_lockstep_$(1).result
endef

$(eval $(call LOCKSTEP_CATCH_RULE,group,+lockstep_expect=40,expected groups 40,the wrong group was not reported))
$(eval $(call LOCKSTEP_CATCH_RULE,late_error,+lockstep_expect=80 +lockstep_latency=5,error 0 groups 00 expected. seen error 1,an error one cycle early was not reported))
$(eval $(call LOCKSTEP_CATCH_RULE,early_error,+lockstep_expect=80 +lockstep_latency=3,error 1 groups 80 expected. seen error 0,an error one cycle late was not reported))
$(eval $(call LOCKSTEP_CATCH_RULE,blind_compare,+lockstep_expect=none +lockstep_ignore=ff,seen error 1,an error without a difference was not reported))

# Summary over every result, listed last so that all additions above count
.PHONY: test-top
test-top: $(TOP_RESULTS) $(LOCKSTEP_OFF_RESULTS) $(SMALL_SIZE_RESULTS) $(TOP_FIGURE_RESULTS)
	@dv/tb/summarize.sh $(TB_KNOWN_FAILURES) $(TOP_RESULTS) $(LOCKSTEP_OFF_RESULTS) $(SMALL_SIZE_RESULTS) \
	  $(TOP_FIGURE_RESULTS)

TOP_TESTS += test-top

-include dv/cov/coverage.mk
