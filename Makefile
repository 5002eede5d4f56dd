# Askeaton-DBA build and test entry points.

BUILD ?= build
JOBS ?= $(shell nproc)
FULL_F := rtl/ask_full.f
LAYOUT_F := rtl/ask_layout.f
CHECK_F := rtl/ask_check.f
RESULTS := $(BUILD)/results
TEST_SECONDS := dv/test_seconds.txt

LINT_VERILATOR := verilator --lint-only -Wall --top-module ask_top rtl/lint_waivers.vlt
LINT_SLANG := slang --top ask_top

UNIT_TESTS :=
TOP_TESTS :=

include tools/tools.mk
include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/top/top.mk
-include dv/top/grant.mk
-include dv/top/review.mk
-include dv/top/stats.mk
-include dv/top/delim.mk
-include dv/top/commit.mk
-include dv/top/modes.mk
-include dv/coverage/coverage.mk
-include formal/formal.mk
-include dv/mutants/mutants.mk
-include tools/synth.mk
-include tools/pnr.mk

.PHONY: all lint test elab clean lint-full lint-layout test-run test-seconds

all: lint test elab

# LINT
lint: lint-full lint-layout

lint-full:
	$(LINT_VERILATOR) -f $(FULL_F) -f $(CHECK_F)
	$(LINT_SLANG) -f $(FULL_F) -f $(CHECK_F)

lint-layout:
	$(LINT_VERILATOR) -f $(LAYOUT_F) -f $(CHECK_F)
	$(LINT_SLANG) -f $(LAYOUT_F) -f $(CHECK_F)

# TESTS
# Make starts the prerequisites of test-run in the order given, so the longest recorded tests go
# first. A test not yet in the seconds file is placed as if it took five minutes.
longest_first = $(shell echo $(1) | tr ' ' '\n' | awk -v assumed=300 \
	'FILENAME == ARGV[1] { if ($$1 !~ /^#/) seconds[$$1] = $$2; next } \
	NF { print (($$1 in seconds) ? seconds[$$1] : assumed), FNR, $$1 }' \
	$(or $(wildcard $(TEST_SECONDS)),/dev/null) - | sort -k1,1nr -k2,2n | awk '{ print $$3 }')
TESTS_BY_LENGTH := $(call longest_first,$(UNIT_TESTS) $(TOP_TESTS))
ifneq ($(words $(TESTS_BY_LENGTH)),$(words $(UNIT_TESTS) $(TOP_TESTS)))
$(error the tests could not be put in order of length)
endif

# The binaries named on the run lines of a dry run
test_binaries = $$($(MAKE) --no-print-directory -n -k $(1) 2>/dev/null \
	| awk '$$1 == "dv/run_test.sh" { print $$4 }' | sort -u)

# Every binary is built before the first test starts. While a test waits for its binary, make
# starts the tests after it in the list and returns to it only at the end.
test:
	rm -rf $(RESULTS)
	-$(MAKE) -k -j$(JOBS) $(call test_binaries,test-run)
	-$(MAKE) -k -j$(JOBS) test-run
	dv/summary.sh $(RESULTS) dv/known_failures.txt $(UNIT_TESTS) $(TOP_TESTS)

test-run: $(TESTS_BY_LENGTH)

# Rewrites the seconds file from the processor times of the last make test.
test-seconds:
	dv/summary.sh --seconds $(RESULTS) $(TEST_SECONDS) $(UNIT_TESTS) $(TOP_TESTS) >$(TEST_SECONDS).tmp
	mv $(TEST_SECONDS).tmp $(TEST_SECONDS)

# SYNTHESIS FRONT END
elab: elab-full elab-layout

clean:
	rm -rf $(BUILD)
