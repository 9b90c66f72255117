# Issue control: pairing, scoreboard, store rule, frozen cycles and release
# rule against a model of the timing rules
ISSUE_SEEDS := 1 2 3 4

.PHONY: test-issue
test-issue:
	set -e; for seed in $(ISSUE_SEEDS); do \
	  $(SIM) -f dv/unit/issue/files.f --top tb_issue --seed $$seed; \
	done

UNIT_TESTS += test-issue
