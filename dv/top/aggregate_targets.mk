AGG_TARGET_TESTS := top-agg-line-rate top-agg-line-rate-many top-agg-accuracy top-agg-commit-enable
AGG_TARGET_TESTS += top-agg-reset top-layout-agg-line-rate
TOP_TESTS += $(AGG_TARGET_TESTS)

.PHONY: agg-target-test

agg-target-test:
	rm -f $(foreach test,$(AGG_TARGET_TESTS),$(RESULTS)/$(test).result)
	-$(MAKE) -k -j$(JOBS) $(AGG_TARGET_TESTS)
	dv/summary.sh $(RESULTS) dv/known_failures.txt $(AGG_TARGET_TESTS)

top-agg-line-rate: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=agg_line_rate +seed=1
top-agg-line-rate-many: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=agg_line_rate_many +seed=2
top-agg-accuracy: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=agg_accuracy +seed=1
top-agg-commit-enable: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=agg_commit_enable +seed=1
top-agg-reset: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=agg_reset +seed=1 $(call SIM_RANDOM_INIT,7)
top-layout-agg-line-rate: $(TOP_LAYOUT_BUILD)/Vtop
	$(TOP_RUN) +test=agg_line_rate +seed=3
