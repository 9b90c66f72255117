# Top-level testbench: programs against the reference model, IPC of the FOC step

TB_FILES = dv/tb/tb.f
TB_BUILD = $(BUILD_DIR)/tb
TB_MODEL_C = dv/model/ams_model.c
TB_KNOWN_FAILURES = dv/tb/known_failures.txt

# Extra plusargs for every run (for example +trace)
TB_PLUSARGS ?=

TOP_GROUPS = timing isa reset
TOP_SOURCES = $(foreach group,$(TOP_GROUPS),$(wildcard dv/tests/cases/$(group)/*.S dv/tests/cases/$(group)/*.c))
TOP_PROGRAMS = $(sort $(basename $(notdir $(TOP_SOURCES)))) $(RANDOM_PROGRAMS)
TOP_RESULTS = $(addprefix $(TB_BUILD)/run/,$(addsuffix .result,$(TOP_PROGRAMS)))

TB_RUN_ENV = SIM="$(SIM)" RTL_SIM_FILES="$(RTL_SIM_FILES)" TB_FILES="$(TB_FILES)" \
             MODEL_C="$(TB_MODEL_C)" TB_PLUSARGS="$(TB_PLUSARGS)" RISCV_PREFIX="$(RISCV_PREFIX)"

TB_DEPS = $(TB_FILES) $(wildcard dv/tb/*.sv) $(TB_MODEL_C) dv/tb/run_program.sh

# One result file a program, so that make -j runs them side by side. A failed
# run still writes its result, and the summary decides.
$(TB_BUILD)/run/%.result: $(SW_BUILD)/%.hex $(TB_DEPS)
	@mkdir -p $(@D)
	@$(TB_RUN_ENV) dv/tb/run_program.sh $* $< $@
	@cat $@

.PHONY: test-top
test-top: $(TOP_RESULTS)
	@dv/tb/summarize.sh $(TB_KNOWN_FAILURES) $(TOP_RESULTS)

TOP_TESTS += test-top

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
TB_MODEL_OBJ = $(TB_BUILD)/ams_model.o

$(TB_MODEL_OBJ): $(TB_MODEL_C)
	@mkdir -p $(@D)
	$(HOST_CC) -O2 -c -o $@ $<

$(TB_BUILD)/verilator/Vams_tb: $(TB_DEPS) $(TB_MODEL_OBJ)
	verilator $(TB_VERILATOR_FLAGS) -Mdir $(@D) -f $(RTL_SIM_FILES) -f $(TB_FILES) $(abspath $(TB_MODEL_OBJ))

$(TB_BUILD)/coverage/Vams_tb: $(TB_DEPS) $(TB_MODEL_OBJ)
	verilator $(TB_VERILATOR_FLAGS) --coverage-line --coverage-user -Mdir $(@D) \
	  -f $(RTL_SIM_FILES) -f $(TB_FILES) $(abspath $(TB_MODEL_OBJ))

.PHONY: tb-verilator coverage-build
tb-verilator: $(TB_BUILD)/verilator/Vams_tb
coverage-build: $(TB_BUILD)/coverage/Vams_tb
