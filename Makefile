# Askeaton-DBA build and test entry points.

BUILD ?= build
JOBS ?= $(shell nproc)
FULL_F := rtl/ask_full.f
LAYOUT_F := rtl/ask_layout.f
CHECK_F := rtl/ask_check.f
RESULTS := $(BUILD)/results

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

.PHONY: all lint test elab clean lint-full lint-layout test-run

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
test:
	rm -rf $(RESULTS)
	-$(MAKE) -k -j$(JOBS) test-run
	dv/summary.sh $(RESULTS) dv/known_failures.txt $(UNIT_TESTS) $(TOP_TESTS)

test-run: $(UNIT_TESTS) $(TOP_TESTS)

# SYNTHESIS FRONT END
elab: elab-full elab-layout

clean:
	rm -rf $(BUILD)
