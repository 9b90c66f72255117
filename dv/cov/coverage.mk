# Line and branch coverage of the RTL and the cover points of dv/cov/,
# measured with Verilator over the top-level programs and the unit testbenches

COV_BUILD = $(BUILD_DIR)/cov
COV_DATA = $(COV_BUILD)/data
COV_MIN_PERCENT = 90
COV_EXCLUSIONS = dv/cov/exclusions.txt
COV_COVER_FILES = dv/cov/cover.f
# The number of C++ files Verilator writes, so a large testbench such as
# tb_tcm compiles on several cores
COV_BUILD_JOBS ?= 8

COV_VERILATOR_FLAGS = --cc --exe --timing --assert --coverage-line --coverage-user -Wno-fatal \
                      -j $(COV_BUILD_JOBS)

# Verilator's library sources compile once for every build here, through a
# compiler wrapper that keeps their objects
COV_RUNTIME = COV_RUNTIME_CACHE=$(abspath $(COV_BUILD)/runtime) OBJCACHE=$(abspath dv/cov/runtime_cache.sh)

# The models compile at -O1 in place of Verilator's -Os. Their runs are as
# fast and write the same coverage data, while the builds take about half the
# CPU time (tb_tcm alone took about 15 CPU minutes at -Os).
COV_OPT = -O1

# Verilator runs its own dependency check and skips work when nothing changed,
# so the builds are always started. The C++ build is a sub-make of ours rather
# than Verilator's --build, which forces its own -j and so would ignore the job
# slots of make -j. The "+" hands the slots on to Verilator as well.
.PHONY: cov-force
cov-force:

# Top-level testbench
COV_TOP_BINARY = $(COV_BUILD)/top/obj/Vams_tb

$(COV_TOP_BINARY): cov-force $(TB_MODEL_OBJ)
	@mkdir -p $(COV_BUILD)/top
	+verilator $(COV_VERILATOR_FLAGS) --top-module ams_tb -Mdir $(@D) \
	  -CFLAGS "-DVM_PREFIX=Vams_tb -DVM_PREFIX_INCLUDE='<Vams_tb.h>'" \
	  dv/cov/coverage_main.cpp -f $(RTL_SIM_FILES) -f $(TB_FILES) $(abspath $(TB_MODEL_OBJ)) \
	  > $(COV_BUILD)/top/build.log 2>&1 && \
	  $(MAKE) --no-print-directory -C $(@D) -f Vams_tb.mk $(COV_RUNTIME) OPT_FAST=$(COV_OPT) \
	    >> $(COV_BUILD)/top/build.log 2>&1 || \
	  { tail -n 40 $(COV_BUILD)/top/build.log; exit 1; }

# Every program of test-top with its own plusargs and seeds, except the checks
# that must fail
COV_TOP_RESULTS = $(patsubst $(TB_BUILD)/run/%,$(COV_BUILD)/top/run/%,\
                    $(filter-out $(TB_BUILD)/run/tb_catches_%,$(TOP_RESULTS)))

COV_TOP_ENV = SIM=dv/cov/sim_coverage.sh COVERAGE_BINARY=$(COV_TOP_BINARY) \
              COVERAGE_DATA=$(COV_DATA)/top COVERAGE_ASSERT_FROM=10 \
              RTL_SIM_FILES="$(RTL_SIM_FILES)" TB_FILES="$(TB_FILES)" MODEL_C="$(TB_MODEL_C)" \
              RISCV_PREFIX="$(RISCV_PREFIX)"

$(COV_BUILD)/top/run/%.result: $(SW_BUILD)/%.hex $(COV_TOP_BINARY)
	@mkdir -p $(@D)
	@$(COV_TOP_ENV) TB_PLUSARGS="$(TB_PLUSARGS)" dv/tb/run_program.sh $* $< $@

$(COV_BUILD)/top/run/%_dma_boot.result: $(SW_BUILD)/%.hex $(COV_TOP_BINARY)
	@mkdir -p $(@D)
	@$(COV_TOP_ENV) TB_PLUSARGS="$(TB_PLUSARGS) +dma_boot +dma_delay=1" \
	  dv/tb/run_program.sh $*_dma_boot $< $@

# Unit testbenches: name, file list
COV_BENCHES = tb_decoder:dv/unit/decoder/files.f \
              tb_fetch:dv/unit/fetch/fetch_sim.f \
              tb_fetch_small:dv/unit/fetch/fetch_sim.f \
              tb_irq:dv/unit/irq/files.f \
              tb_irq_small:dv/unit/irq/files.f \
              tb_issue:dv/unit/issue/files.f \
              tb_lsu:dv/unit/lsu/files.f \
              tb_csr:dv/unit/lsu/csr_files.f \
              tb_muldiv:dv/unit/muldiv/files.f \
              tb_pmp:dv/unit/pmp/files.f \
              tb_pmp_small:dv/unit/pmp/files.f \
              tb_axi_slave:dv/unit/slave/slave_sim.f \
              tb_axi_master:dv/unit/master/files.f \
              tb_tcm:dv/unit/tcm/tcm_sim.f \
              tb_ram72:dv/unit/tcm/ram72_sim.f \
              tb_debug:dv/unit/debug/files.f \
              tb_lockstep:dv/unit/lockstep/files.f \
              tb_fpu:dv/unit/fpu/files.f

# C objects a bench calls over DPI
COV_BENCH_OBJECTS_tb_fpu = $(COV_BUILD)/unit/ams_model_fpu.o

$(COV_BUILD)/unit/ams_model_fpu.o: $(FPU_MODEL_C) $(dir $(FPU_MODEL_C))ams_model_fpu.h
	@mkdir -p $(@D)
	$(HOST_CC) -O2 -c -o $@ $<

define COV_BENCH_RULE
$(COV_BUILD)/unit/$(1)/V$(1): cov-force $$(COV_BENCH_OBJECTS_$(1))
	@mkdir -p $$(@D)
	+verilator $$(COV_VERILATOR_FLAGS) --top-module $(1) -Mdir $$(@D) \
	  -CFLAGS "-DVM_PREFIX=V$(1) -DVM_PREFIX_INCLUDE='<V$(1).h>'" \
	  dv/cov/coverage_main.cpp -f $(2) $$(abspath $$(COV_BENCH_OBJECTS_$(1))) \
	  > $(COV_BUILD)/unit/$(1).build.log 2>&1 && \
	  $$(MAKE) --no-print-directory -C $$(@D) -f V$(1).mk $$(COV_RUNTIME) OPT_FAST=$$(COV_OPT) \
	    >> $(COV_BUILD)/unit/$(1).build.log 2>&1 || \
	  { tail -n 40 $(COV_BUILD)/unit/$(1).build.log; exit 1; }
endef
$(foreach bench,$(COV_BENCHES),$(eval $(call COV_BENCH_RULE,$(word 1,$(subst :, ,$(bench))),$(word 2,$(subst :, ,$(bench))))))

# Unit runs as in each unit.mk: bench, seed, random start (0 or 1), what the
# log must show (passed: "1 passed, 0 failed", debug: "tb_debug: PASS", exit:
# the exit code alone), plusargs
COV_UNIT_RESULTS :=
define COV_UNIT_RUN
COV_UNIT_RESULTS += $(COV_BUILD)/unit/run/$(1)_$(2).result
$(COV_BUILD)/unit/run/$(1)_$(2).result: $(COV_BUILD)/unit/$(1)/V$(1) $(6)
	@dv/cov/run_unit.sh $$@ $$< $(COV_DATA)/unit/$(1)_$(2).dat $(2) $(3) $(4) $(5)
endef

COV_DECODER_ARGS = +RVC=$(DECODER_OUT)/rvc.hex +BASE=$(DECODER_OUT)/base.hex \
                   +BASE32=$(DECODER_OUT)/base32.hex +FLOAT32=$(DECODER_OUT)/float32.hex \
                   +RANDOM=100000
$(foreach seed,$(DECODER_SEEDS),$(eval $(call COV_UNIT_RUN,tb_decoder,$(seed),0,exit,$(COV_DECODER_ARGS),$(DECODER_HEX))))
$(foreach seed,$(FETCH_SEEDS),$(eval $(call COV_UNIT_RUN,tb_fetch,$(seed),0,passed,+seed=$(seed) +cycles=$(FETCH_CYCLES))))
$(foreach seed,$(FETCH_SMALL_SEEDS),$(eval $(call COV_UNIT_RUN,tb_fetch_small,$(seed),0,passed,+seed=$(seed) +cycles=$(FETCH_CYCLES))))
$(foreach seed,$(IRQ_SEEDS),$(eval $(call COV_UNIT_RUN,tb_irq,$(seed),0,passed,+seed=$(seed) +cycles=$(IRQ_CYCLES))))
$(foreach seed,$(IRQ_SMALL_SEEDS),$(eval $(call COV_UNIT_RUN,tb_irq_small,$(seed),0,passed,+seed=$(seed) +cycles=$(IRQ_CYCLES))))
$(eval $(call COV_UNIT_RUN,tb_irq,11,1,passed,+seed=11 +cycles=$(IRQ_CYCLES)))
$(foreach seed,$(ISSUE_SEEDS),$(eval $(call COV_UNIT_RUN,tb_issue,$(seed),0,exit)))
$(foreach seed,$(LSU_SEEDS),$(eval $(call COV_UNIT_RUN,tb_lsu,$(seed),0,exit,+CYCLES=30000)))
$(eval $(call COV_UNIT_RUN,tb_lsu,7,1,exit,+CYCLES=10000))
$(foreach seed,$(CSR_SEEDS),$(eval $(call COV_UNIT_RUN,tb_csr,$(seed),0,exit,+CYCLES=40000)))
$(eval $(call COV_UNIT_RUN,tb_csr,7,1,exit,+CYCLES=10000))
$(foreach seed,$(MULDIV_SEEDS),$(eval $(call COV_UNIT_RUN,tb_muldiv,$(seed),0,exit)))
$(eval $(call COV_UNIT_RUN,tb_muldiv,5,1,exit,+ENABLE_PERCENT=50))
$(eval $(call COV_UNIT_RUN,tb_muldiv,6,1,exit,+ENABLE_PERCENT=95))
$(foreach seed,$(PMP_SEEDS),$(eval $(call COV_UNIT_RUN,tb_pmp,$(seed),0,passed,+seed=$(seed))))
$(foreach seed,$(PMP_SMALL_SEEDS),$(eval $(call COV_UNIT_RUN,tb_pmp_small,$(seed),0,passed,+seed=$(seed))))
$(foreach seed,$(SLAVE_SEEDS),$(eval $(call COV_UNIT_RUN,tb_axi_slave,$(seed),0,passed,+seed=$(seed) +episodes=$(SLAVE_EPISODES))))
$(eval $(call COV_UNIT_RUN,tb_axi_slave,7,1,passed,+seed=7 +episodes=$(SLAVE_EPISODES)))
$(foreach seed,$(MASTER_SEEDS),$(eval $(call COV_UNIT_RUN,tb_axi_master,$(seed),0,passed,+cycles=$(MASTER_CYCLES))))
$(eval $(call COV_UNIT_RUN,tb_axi_master,6,0,passed,+cycles=$(MASTER_CYCLES) +max_delay=20))
$(eval $(call COV_UNIT_RUN,tb_axi_master,7,1,passed,+cycles=$(MASTER_CYCLES)))
$(foreach seed,$(TCM_SEEDS),$(eval $(call COV_UNIT_RUN,tb_tcm,$(seed),0,exit)))
$(foreach seed,1 2,$(eval $(call COV_UNIT_RUN,tb_ram72,$(seed),0,exit)))
$(foreach seed,$(DEBUG_SEEDS),$(eval $(call COV_UNIT_RUN,tb_debug,$(seed),0,debug,+seed=$(seed))))
$(foreach seed,$(LOCKSTEP_SEEDS),$(eval $(call COV_UNIT_RUN,tb_lockstep,$(seed),0,passed,+seed=$(seed) +cycles=$(LOCKSTEP_CYCLES))))
$(eval $(call COV_UNIT_RUN,tb_lockstep,11,1,passed,+seed=11 +cycles=$(LOCKSTEP_CYCLES)))
$(foreach seed,$(FPU_SEEDS),$(eval $(call COV_UNIT_RUN,tb_fpu,$(seed),0,passed)))
$(eval $(call COV_UNIT_RUN,tb_fpu,4,0,passed,+ENABLE_PERCENT=50))
$(eval $(call COV_UNIT_RUN,tb_fpu,5,1,passed))

# Every unit folder must have a bench here, so a new unit test is not left out
COV_UNIT_FOLDERS = $(sort $(foreach bench,$(COV_BENCHES),$(word 3,$(subst /, ,$(bench)))))
COV_MISSING_UNITS = $(filter-out $(COV_UNIT_FOLDERS),$(notdir $(wildcard dv/unit/*)))

# Programs and decoder vectors that the test targets build as well. The runs
# go in a sub-make, so these are built here first, to avoid two makes writing
# the same file when CI runs coverage and the tests side by side.
COV_PROGRAMS = $(addprefix $(SW_BUILD)/,$(addsuffix .hex,$(sort $(patsubst %_dma_boot,%,\
                 $(basename $(notdir $(COV_TOP_RESULTS)))))))

# Fresh data on every call: the runs go in a sub-make so that make -j runs
# them side by side, then the report merges what they wrote
.PHONY: coverage coverage-runs
coverage: $(COV_PROGRAMS) $(DECODER_HEX)
	@test -z "$(COV_MISSING_UNITS)" || \
	  { echo "coverage: no coverage run for dv/unit/ $(COV_MISSING_UNITS)"; exit 1; }
	@rm -rf $(COV_DATA) $(COV_BUILD)/top/run $(COV_BUILD)/unit/run $(COV_BUILD)/annotated
	@$(MAKE) --no-print-directory coverage-runs
	@test -d $(COV_DATA) || { echo "coverage: no run wrote data"; exit 1; }
	verilator_coverage --write $(COV_BUILD)/merged.dat $$(find $(COV_DATA) -name '*.dat' | sort)
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-all --annotate-min 1 \
	  $(COV_BUILD)/merged.dat > $(COV_BUILD)/annotate.log
	python3 dv/cov/coverage_report.py --data $(COV_BUILD)/merged.dat \
	  --exclusions $(COV_EXCLUSIONS) --minimum $(COV_MIN_PERCENT) --report $(COV_BUILD)/report.txt \
	  --known-failures $(TB_KNOWN_FAILURES) --cover-files $(COV_COVER_FILES) \
	  --results $(COV_TOP_RESULTS) $(COV_UNIT_RESULTS)

# A failed run still writes its result line, and the report decides
coverage-runs: $(COV_TOP_RESULTS) $(COV_UNIT_RESULTS)
