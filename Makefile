# Askeaton-DBA build and test entry points.

BUILD ?= build
JOBS ?= $(shell nproc)
FULL_F := rtl/ask_full.f
LAYOUT_F := rtl/ask_layout.f
CHECK_F := rtl/ask_check.f
RESULTS := $(BUILD)/results
TEST_SECONDS := dv/test_seconds.txt

# The ASAP7 macros behind the RAM wrappers, one for each model in rtl/ram/macros
RAM_MACROS := $(sort $(basename $(notdir $(wildcard rtl/ram/macros/*.sv))))

# A sub-make takes JOBS slots of its own, unless it runs under a make that already shares its slots.
PARALLEL = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

LINT_VERILATOR := verilator --lint-only -Wall --top-module ask_top rtl/lint_waivers.vlt
LINT_SLANG := slang --top ask_top
FORMAT_VERILOG := verible-verilog-format
RTL_FILES := $(sort $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.v'))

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
-include dv/top/aggregate.mk
-include dv/top/aggregate_targets.mk
-include dv/coverage/coverage.mk
-include formal/formal.mk
-include dv/mutants/mutants.mk
-include tools/synth.mk
-include tools/netlist.mk
-include dv/netlist/netlist.mk
-include tools/pnr.mk

.PHONY: all lint test elab clean lint-full lint-layout format-check test-run test-seconds

all: lint test elab

# LINT
lint: lint-full lint-layout format-check

lint-full:
	$(LINT_VERILATOR) -f $(FULL_F) -f $(CHECK_F)
	$(LINT_SLANG) -f $(FULL_F) -f $(CHECK_F)

lint-layout:
	$(LINT_VERILATOR) -f $(LAYOUT_F) -f $(CHECK_F)
	$(LINT_SLANG) -f $(LAYOUT_F) -f $(CHECK_F)

# The formatter exits 0 on a file it cannot parse and prints it unchanged, so anything it writes
# to stderr counts as a failure.
format-check:
	@mkdir -p $(BUILD)/format
	@test -n "$(RTL_FILES)" || { echo "format-check: no RTL files found"; exit 1; }
	@status=0; \
	for file in $(RTL_FILES); do \
	  if ! $(FORMAT_VERILOG) $$file >$(BUILD)/format/out.sv 2>$(BUILD)/format/err.txt || \
	    [ -s $(BUILD)/format/err.txt ]; then \
	    echo "format-check: $$file: the formatter failed"; \
	    cat $(BUILD)/format/err.txt; \
	    status=1; \
	  elif ! cmp -s $(BUILD)/format/out.sv $$file; then \
	    echo "format-check: $$file is not formatted"; \
	    diff -u $$file $(BUILD)/format/out.sv | head -n 20; \
	    status=1; \
	  fi; \
	done; \
	[ $$status -eq 0 ] && echo "format-check: $(words $(RTL_FILES)) files formatted"; \
	exit $$status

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

# The binaries named on the run lines of a dry run, the top-level ones first because they take
# longest to build
test_binaries = $$($(MAKE) --no-print-directory -n -k $(1) 2>/dev/null \
	| awk '$$1 == "dv/run_test.sh" { print $$4 }' | sort -u | $(TOP_FIRST))
TOP_FIRST = awk '/Vtop$$/ { print; next } { rest[++count] = $$0 } \
	END { for (i = 1; i <= count; i++) print rest[i] }'

# Every binary is built before the first test starts. While a test waits for its binary, make
# starts the tests after it in the list and returns to it only at the end.
test:
	rm -rf $(RESULTS)
	-$(MAKE) -k $(PARALLEL) $(call test_binaries,test-run)
	-$(MAKE) -k $(PARALLEL) test-run
	dv/summary.sh $(RESULTS) dv/known_failures.txt $(UNIT_TESTS) $(TOP_TESTS)

test-run: $(TESTS_BY_LENGTH)

# Rewrites the seconds file from the processor times of the last make test.
test-seconds:
	dv/summary.sh --seconds $(RESULTS) $(TEST_SECONDS) $(UNIT_TESTS) $(TOP_TESTS) >$(TEST_SECONDS).tmp
	mv $(TEST_SECONDS).tmp $(TEST_SECONDS)

# CI STEPS
# .ci/run starts the long targets under one make, so they share its job slots. Each writes its
# output and exit status to the build folder. The proofs go first, so that their time limits run
# out early, and keep a sub-make with CI_FORMAL_JOBS slots of its own, because their make file asks
# for a fixed number of jobs. On two cores they take one, so every proof keeps a whole core.
CI_STEPS := ci-formal ci-test ci-coverage ci-mutants
CI_FORMAL_JOBS ?= $(if $(filter 1 2,$(JOBS)),1,2)

.PHONY: ci-steps $(CI_STEPS)

ci-steps: $(CI_STEPS)

ci-formal: CI_STEP_FLAGS = JOBS=$(CI_FORMAL_JOBS)

$(CI_STEPS): ci-%:
	mkdir -p $(BUILD)
	$(MAKE) --no-print-directory $(CI_STEP_FLAGS) $* >$(BUILD)/$*-output.txt 2>&1; \
		echo $$? >$(BUILD)/$*-status.txt

# SYNTHESIS FRONT END
elab: elab-full elab-layout

clean:
	rm -rf $(BUILD)
