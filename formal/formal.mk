# Formal proofs at small sizes

BUILD_DIR ?= build
SIM ?= tools/sim
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_TOOLS := sby yosys yosys-abc yices-smt2 bitwuzla

# Longest first, so that make -j2 keeps both cores busy
FORMAL_PROOFS := \
  core:entry_cover \
  core:entry_prove \
  stack_restore:return_issue_pmp_off \
  fpu_latency:prove \
  fpu_latency:cover \
  fetch_order:calm_btic_bmc \
  fetch_order:miss_bmc \
  fetch_order:btic_bmc \
  fetch_order:calm_bmc \
  fetch_order:warm_bmc \
  fetch_order:miss_cover \
  fetch_order:btic_cover \
  fetch_order:calm_cover \
  fetch_order:calm_btic_cover \
  lockstep:walk_bmc \
  lockstep:detect \
  lockstep:selftest \
  lockstep:narrow_bmc \
  fetch_order:warm_cover \
  tcm:itcm \
  tcm:dtcm \
  btic:prove \
  btic:cover \
  irq:prove \
  irq:cover \
  stack_restore:prove_pmp_off

FORMAL_TARGETS := $(foreach p,$(FORMAL_PROOFS),formal-$(subst :,-,$(p)))

# The two runs over one whole walk of the lockstep self-test, over 4 minutes
# each. They stay out of make formal so that CI keeps inside its half hour on
# a machine that installs its packages first.
FORMAL_WALK_PROOFS := \
  lockstep:walk_347 \
  lockstep:walk_348

FORMAL_WALK_TARGETS := $(foreach p,$(FORMAL_WALK_PROOFS),formal-$(subst :,-,$(p)))

# The stacked entry's cover from reset, about 16 minutes, and the proofs of
# the whole hart with stacking free and with no stacked mret, whose induction
# steps have run for more than half an hour without an answer, are left out
# of make formal
FORMAL_LONG_PROOFS := stack:cover stack:prove stack:save

# The stacked mret's reads with the PMP free, which does not close yet, and
# the same task closed through the proof that the tracker's PMP check equals
# the hart's (both must pass)
FORMAL_LONG_PROOFS += stack_restore:prove stack_restore:pmp_equal stack_restore:prove_pmp_shared

# The two stacking proofs with the multiply, divide and float results cut
# free, under other solvers and depths, which do not close yet, and the save
# task with the frame tracker's PMP check taken from the hart's, which passes
# but counts only once stack_frame_pmp:equal passes as well
FORMAL_LONG_PROOFS += stack:save_cut_bitwuzla stack:save_cut_bitwuzla_d6 stack:save_cut_boolector
FORMAL_LONG_PROOFS += stack:prove_cut_bitwuzla stack_frame_pmp:equal
FORMAL_LONG_PROOFS += stack:save_pmp_shared

FORMAL_LONG_TARGETS := $(foreach p,$(FORMAL_LONG_PROOFS),formal-$(subst :,-,$(p)))

# Equivalence of surviving mutants, run by make mutants through the table
FORMAL_MUTANT_PROOFS := \
  m005:invariant \
  m005:shadow \
  m046:miter

FORMAL_MUTANT_TARGETS := $(foreach p,$(FORMAL_MUTANT_PROOFS),formal-$(subst :,-,$(p)))

# The same properties as concurrent assertions, in short unit simulations
FORMAL_SVA_RUNS := \
  formal/sim/fetch_props_sim.f:tb_fetch:1 \
  formal/sim/fetch_props_sim.f:tb_fetch_small:1 \
  formal/sim/irq_props_sim.f:tb_irq:1 \
  formal/sim/irq_props_sim.f:tb_irq_small:1 \
  formal/sim/lockstep_props_sim.f:tb_lockstep_sva:1 \
  formal/sim/lockstep_props_sim.f:tb_lockstep_sva:2 \
  formal/sim/lockstep_props_sim.f:tb_lockstep_sva:3 \
  formal/sim/fpu_latency_sim.f:tb_fpu_latency_sva:1 \
  formal/sim/fpu_latency_sim.f:tb_fpu_latency_sva:2
FORMAL_SVA_CYCLES := 20000

# Faults planted in a copy of the lockstep unit: each must fail its proof
# task and the simulator run of the same properties
LOCKSTEP_FAULTS := late pairing unmasked clear_wins inputs_early reset_early block_late test_pass

# Faults planted in a copy of the hart by formal/fpu/plant_fault.sh: each must
# fail the float latency proof and its simulator form
FPU_FAULTS := late_valid flushed_flags

.PHONY: formal formal-sva formal-mutant-m005 formal-mutant-m039 formal-mutant-m046 formal-lockstep-faults formal-fpu-faults \
  $(FORMAL_TARGETS) $(FORMAL_MUTANT_TARGETS)

formal: $(FORMAL_TARGETS) formal-sva formal-lockstep-faults formal-fpu-faults
	@echo "formal: $(words $(FORMAL_TARGETS)) proofs passed"

.PHONY: formal-lockstep-walk $(FORMAL_WALK_TARGETS) $(FORMAL_LONG_TARGETS)
formal-lockstep-walk: $(FORMAL_WALK_TARGETS)

formal-sva:
	@mkdir -p $(FORMAL_DIR)
	@set -e; for run in $(FORMAL_SVA_RUNS); do \
	  files=$${run%%:*}; rest=$${run#*:}; top=$${rest%%:*}; seed=$${rest#*:}; \
	  log=$(FORMAL_DIR)/sva_$${top}_$${seed}.log; \
	  if $(SIM) -f $$files --top $$top --seed $$seed +seed=$$seed +cycles=$(FORMAL_SVA_CYCLES) \
	       > $$log 2>&1 && grep -q '^1 passed, 0 failed' $$log; then \
	    echo "PASS sva $$top seed $$seed"; \
	  else \
	    tail -n 20 $$log; echo "FAIL sva $$top seed $$seed ($$log)"; exit 1; \
	  fi; \
	done

# formal-<file>-<task> runs one task of formal/*/<file>.sby. Only PASS counts,
# so a failed, undecided or unreached result fails the target.
formal-mutant-m005: formal-m005-invariant formal-m005-shadow
	@echo "M005: proved equivalent to the unmutated design"

# M046 changes the ECC flag of a frame read only where no read fault uses it.
# The mutated sequencer beside the real one agrees on every output it drives.
formal-mutant-m046: formal-m046-miter
	@echo "M046: proved equivalent to the unmutated design"

# M039 changes the branch of the leading-zero tree that only a width of one
# less than a power of two builds. The tree is proved equal with and without
# it at both widths the FPU builds it with.
formal-mutant-m039:
	@mkdir -p $(FORMAL_DIR)
	formal/mutant/equiv_row.sh M039 ams_fpu_lzc rtl/fpu/fpu.f $(abspath $(FORMAL_DIR))/m039_w76 -G WIDTH=76
	formal/mutant/equiv_row.sh M039 ams_fpu_lzc rtl/fpu/fpu.f $(abspath $(FORMAL_DIR))/m039_w24 -G WIDTH=24

# Each task checks the tools itself. A shared prerequisite target would hold
# every task back under make -j until make's next pass over the goals, so the
# long tasks would start after the rest of a large goal such as make ci.
$(FORMAL_TARGETS) $(FORMAL_WALK_TARGETS) $(FORMAL_LONG_TARGETS) $(FORMAL_MUTANT_TARGETS): formal-%:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "formal: $$tool not found" >&2; exit 1; }; \
	done
	@mkdir -p $(FORMAL_DIR)
	@file=$(firstword $(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	sby_file=$$(ls formal/*/$$file.sby); \
	log=$(FORMAL_DIR)/$${file}_$${task}.log; \
	if sby -f $$sby_file -d $(FORMAL_DIR)/$${file}_$$task $$task > $$log 2>&1; then \
	  echo "PASS $$file $$task"; \
	else \
	  grep -E "summary|ERROR" $$log | tail -n 20; \
	  echo "FAIL $$file $$task ($$log)"; exit 1; \
	fi

# A fault counts as caught only when the proof ends in FAIL with a failed
# assertion and the simulator run stops on an assertion of the checker
formal-lockstep-faults:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "formal: $$tool not found" >&2; exit 1; }; \
	done
	@mkdir -p $(FORMAL_DIR)
	@set -e; for fault in $(LOCKSTEP_FAULTS); do \
	  log=$(FORMAL_DIR)/lockstep_fault_$$fault.log; \
	  sby -f formal/lockstep/lockstep_fault.sby -d $(FORMAL_DIR)/lockstep_fault_$$fault $$fault \
	    > $$log 2>&1 || true; \
	  if grep -q 'DONE (FAIL' $$log && grep -q 'failed assertion' $$log; then \
	    echo "CAUGHT proof $$fault: $$(grep -o 'u_lockstep_props\.[a-z_.]*' $$log | sort -u | tr '\n' ' ')"; \
	  else \
	    grep -E "summary|ERROR" $$log | tail -n 10; echo "MISSED proof $$fault ($$log)"; exit 1; \
	  fi; \
	  copy=$(FORMAL_DIR)/lockstep_sva_fault_$$fault; rm -rf $$copy; mkdir -p $$copy; cp -r rtl formal $$copy/; \
	  status=0; \
	  (cd $$copy && bash formal/lockstep/plant_fault.sh $$fault \
	    && $(CURDIR)/$(SIM) -f formal/sim/lockstep_fault_sim.f --top tb_lockstep_sva --seed 1 \
	         +seed=1 +cycles=$(FORMAL_SVA_CYCLES)) > $$copy/sim.log 2>&1 || status=$$?; \
	  if [ $$status -ne 0 ] && grep -q 'u_lockstep_compare_checker\.' $$copy/sim.log; then \
	    echo "CAUGHT sva $$fault"; \
	  else \
	    tail -n 20 $$copy/sim.log; echo "MISSED sva $$fault ($$copy/sim.log)"; exit 1; \
	  fi; \
	done
	@echo "lockstep: $(words $(LOCKSTEP_FAULTS)) planted faults caught by proof and simulation"

# A float fault counts as caught only when its bounded task ends in FAIL with a
# failed assertion and the simulator run stops on an assertion of the checker
formal-fpu-faults:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "formal: $$tool not found" >&2; exit 1; }; \
	done
	@mkdir -p $(FORMAL_DIR)
	@set -e; for fault in $(FPU_FAULTS); do \
	  log=$(FORMAL_DIR)/fpu_fault_$$fault.log; \
	  sby -f formal/fpu/fpu_latency_fault.sby -d $(FORMAL_DIR)/fpu_fault_$$fault $$fault \
	    > $$log 2>&1 || true; \
	  if grep -q 'DONE (FAIL' $$log && grep -q 'failed assertion' $$log; then \
	    echo "CAUGHT proof $$fault: $$(grep -o 'u_fpu_latency_props\.[a-z_0-9.]*' $$log | sort -u | tr '\n' ' ')"; \
	  else \
	    grep -E "summary|ERROR" $$log | tail -n 10; echo "MISSED proof $$fault ($$log)"; exit 1; \
	  fi; \
	  copy=$(FORMAL_DIR)/fpu_sva_fault_$$fault; rm -rf $$copy; mkdir -p $$copy; cp -r rtl formal $$copy/; \
	  status=0; \
	  (cd $$copy && bash formal/fpu/plant_fault.sh $$fault \
	    && $(CURDIR)/$(SIM) -f formal/sim/fpu_latency_sim.f --top tb_fpu_latency_sva --seed 1 \
	         +seed=1 +cycles=$(FORMAL_SVA_CYCLES)) > $$copy/sim.log 2>&1 || status=$$?; \
	  if [ $$status -ne 0 ] && grep -q '^ERROR: formal/sim/ams_fpu_latency_checker\.sv' $$copy/sim.log; then \
	    echo "CAUGHT sva $$fault"; \
	  else \
	    tail -n 20 $$copy/sim.log; echo "MISSED sva $$fault ($$copy/sim.log)"; exit 1; \
	  fi; \
	done
	@echo "fpu: $(words $(FPU_FAULTS)) planted faults caught by proof and simulation"
