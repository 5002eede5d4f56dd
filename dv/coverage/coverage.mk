# LINE, BRANCH AND COVER-POINT COVERAGE
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_DATA := $(COVERAGE_BUILD)/data
COVERAGE_RESULTS := $(COVERAGE_BUILD)/results
COVERAGE_FLAGS := --cc --exe --build --coverage-line --coverage-user --assert -O2 \
	--x-assign unique --x-initial unique -Wno-fatal
COVERAGE_RANDOM_INIT := +verilator+rand+reset+2 +verilator+seed+$$(1)

# Long top-level runs that add no line or branch beyond the others, skipped to keep the target short
COVERAGE_SKIP := top-grant-intervals top-grant-maps top-grant-all-ids top-grant-strobes \
	top-random-2 top-random-rinit-4
# The interval test alone runs 2.8 million cycles of the whole block, about half an hour with
# coverage on, so it is left out to keep the target within its time and its lines are not counted
COVERAGE_SKIP += top-grant-intervals-assured
COVERAGE_TESTS := $(filter-out $(COVERAGE_SKIP),$(UNIT_TESTS) $(TOP_TESTS))

# Every testbench is built and run by its own rule, pointed at the coverage build folder
COVERAGE_MAKE = $(MAKE) --no-print-directory BUILD=$(COVERAGE_BUILD) RESULTS=$(COVERAGE_RESULTS) \
	SIM_VERILATE=dv/coverage/verilate.sh 'SIM_FLAGS=$(COVERAGE_FLAGS)' \
	'SIM_RANDOM_INIT=$(COVERAGE_RANDOM_INIT)'

# The grant tests run on the top-level binary, which grant.mk would build a second time
COVERAGE_TOP_BINARY := $(COVERAGE_BUILD)/$(notdir $(TOP_BUILD))/Vtop
COVERAGE_GRANT_BINARY := $(COVERAGE_BUILD)/$(notdir $(GRANT_BUILD))/Vtop

.PHONY: coverage coverage-run coverage-report

coverage: coverage-run
	$(MAKE) --no-print-directory coverage-report

coverage-report:
	python3 dv/coverage/report.py --data $(COVERAGE_DATA) --results $(COVERAGE_RESULTS) \
		--exclusions dv/coverage/exclusions.txt --known dv/known_failures.txt \
		--write $(COVERAGE_BUILD)/merged.dat --since $(COVERAGE_BUILD)/dry-run.txt \
		$$(awk '{print $$3}' $(COVERAGE_BUILD)/runs.txt)

coverage-run:
	rm -rf $(COVERAGE_DATA) $(COVERAGE_RESULTS)
	mkdir -p $(COVERAGE_DATA)

# run lines, with the grant tests moved onto the top-level binary
	$(COVERAGE_MAKE) -n $(COVERAGE_TESTS) >$(COVERAGE_BUILD)/dry-run.txt
	awk '/^dv\/run_test.sh /{print $$0 " +verilator+coverage+file+$(COVERAGE_DATA)/" $$3 ".dat"}' \
		$(COVERAGE_BUILD)/dry-run.txt | sed 's| $(COVERAGE_GRANT_BINARY) | $(COVERAGE_TOP_BINARY) |' \
		| tac >$(COVERAGE_BUILD)/runs.txt
	test "$$(wc -l <$(COVERAGE_BUILD)/runs.txt)" -eq $(words $(COVERAGE_TESTS))
	$(COVERAGE_MAKE) -n -B $(COVERAGE_TOP_BINARY) $(COVERAGE_GRANT_BINARY) \
		| sed -E 's/ -j [0-9]+//; s/ -Mdir [^ ]+//' | uniq >$(COVERAGE_BUILD)/top-builds.txt
	test "$$(wc -l <$(COVERAGE_BUILD)/top-builds.txt)" -eq 1

# builds
	mkdir -p $$(awk '{print $$4}' $(COVERAGE_BUILD)/runs.txt | xargs -n 1 dirname)
	$(COVERAGE_MAKE) -j$(JOBS) $$(awk '{print $$4}' $(COVERAGE_BUILD)/runs.txt | sort -u) \
		>$(COVERAGE_BUILD)/build.log 2>&1 || (tail -n 40 $(COVERAGE_BUILD)/build.log; false)

# runs, longest first
	xargs -d '\n' -P $(JOBS) -I COMMAND sh -c COMMAND <$(COVERAGE_BUILD)/runs.txt
