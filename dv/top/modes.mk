MODES_TESTS := top-modes-random-1 top-modes-random-2
MODES_TESTS += top-layout-modes-random-1
TOP_TESTS += $(MODES_TESTS)

.PHONY: modes-test

modes-test:
	rm -f $(foreach test,$(MODES_TESTS),$(RESULTS)/$(test).result)
	-$(MAKE) -k -j$(JOBS) $(MODES_TESTS)
	dv/summary.sh $(RESULTS) dv/known_failures.txt $(MODES_TESTS)

top-modes-random-1: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=modes_random +seed=1
top-modes-random-2: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=modes_random +seed=2
top-layout-modes-random-1: $(TOP_LAYOUT_BUILD)/Vtop
	$(TOP_RUN) +test=modes_random +seed=1
