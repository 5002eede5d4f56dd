# LINE, BRANCH AND COVER-POINT COVERAGE
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_DATA := $(COVERAGE_BUILD)/data
COVERAGE_RESULTS := $(COVERAGE_BUILD)/results
COVERAGE_FLAGS := --cc --exe --build --coverage-line --coverage-user --assert -O2 \
	--x-assign unique --x-initial unique -Wno-fatal
COVERAGE_RANDOM_INIT := +verilator+rand+reset+2 +verilator+seed+$$(1)

# Tests whose lines, branches and cover points the other runs reach as well, left out to keep the
# target short. make coverage-select writes the list from a coverage run of every test; a test not
# in it, a new one for example, is run.
COVERAGE_SKIP_FILE := dv/coverage/skipped.txt
COVERAGE_SKIP := $(shell grep -v '^\#' $(COVERAGE_SKIP_FILE))
COVERAGE_TESTS = $(filter-out $(COVERAGE_SKIP),$(UNIT_TESTS) $(TOP_TESTS))

# Every testbench is built and run by its own rule, pointed at the coverage build folder. The
# data file name reaches each run through run_test.sh.
COVERAGE_MAKE = COVERAGE_RUN_DATA=$(CURDIR)/$(COVERAGE_DATA) $(MAKE) --no-print-directory \
	BUILD=$(COVERAGE_BUILD) RESULTS=$(COVERAGE_RESULTS) SIM_VERILATE=dv/coverage/verilate.sh \
	'SIM_FLAGS=$(COVERAGE_FLAGS)' 'SIM_RANDOM_INIT=$(COVERAGE_RANDOM_INIT)'

.PHONY: coverage coverage-run coverage-report coverage-select

coverage: coverage-run
	$(MAKE) --no-print-directory coverage-report

coverage-report:
	python3 dv/coverage/report.py --data $(COVERAGE_DATA) --results $(COVERAGE_RESULTS) \
		--exclusions dv/coverage/exclusions.txt --known dv/known_failures.txt \
		--write $(COVERAGE_BUILD)/merged.dat --since $(COVERAGE_BUILD)/started $(COVERAGE_TESTS)

# Runs every test with coverage and writes the list of those the others make redundant.
coverage-select:
	$(MAKE) --no-print-directory coverage-run COVERAGE_SKIP=
	python3 dv/coverage/choose_runs.py --data $(COVERAGE_DATA) --results $(COVERAGE_RESULTS) \
		--exclusions dv/coverage/exclusions.txt --write $(COVERAGE_SKIP_FILE) $(UNIT_TESTS) $(TOP_TESTS)

coverage-run:
	rm -rf $(COVERAGE_DATA) $(COVERAGE_RESULTS)
	mkdir -p $(COVERAGE_DATA)
	touch $(COVERAGE_BUILD)/started

# every test must run through run_test.sh, which names its data file
	$(COVERAGE_MAKE) -n $(COVERAGE_TESTS) | grep '^dv/run_test.sh ' >$(COVERAGE_BUILD)/runs.txt
	test "$$(wc -l <$(COVERAGE_BUILD)/runs.txt)" -eq $(words $(COVERAGE_TESTS))
	mkdir -p $$(awk '{print $$4}' $(COVERAGE_BUILD)/runs.txt | xargs -n 1 dirname | sort -u)

# builds, the top-level ones first, then runs with the longest test first
	$(COVERAGE_MAKE) -k $(PARALLEL) $$(awk '{print $$4}' $(COVERAGE_BUILD)/runs.txt | sort -u | $(TOP_FIRST)) \
		>$(COVERAGE_BUILD)/build.log 2>&1 || (tail -n 40 $(COVERAGE_BUILD)/build.log; false)
	$(COVERAGE_MAKE) -k $(PARALLEL) $(call longest_first,$(COVERAGE_TESTS)) >$(COVERAGE_BUILD)/run.log 2>&1 \
		|| (tail -n 40 $(COVERAGE_BUILD)/run.log; false)
	dv/summary.sh $(COVERAGE_RESULTS) dv/known_failures.txt $(COVERAGE_TESTS) | tail -n 2 | sed "s/^tests:/coverage runs:/"
