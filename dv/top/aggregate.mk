AGGREGATE_TESTS := top-agg-h1 top-agg-h2 top-agg-h3 top-agg-yellow-flood top-agg-h4 top-agg-colors top-agg-random
TOP_TESTS += $(AGGREGATE_TESTS)

.PHONY: aggregate-test

aggregate-test:
	rm -f $(foreach test,$(AGGREGATE_TESTS),$(RESULTS)/$(test).result)
	-$(MAKE) -k -j$(JOBS) $(AGGREGATE_TESTS)
	dv/summary.sh $(RESULTS) dv/known_failures.txt $(AGGREGATE_TESTS)

top-agg-h1: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=agg_h1 +seed=1
top-agg-h2: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=agg_h2 +seed=1
top-agg-h3: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=agg_h3 +seed=1
top-agg-yellow-flood: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=agg_yellow_flood +seed=1
top-agg-h4: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=agg_h4 +seed=1
top-agg-colors: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=agg_colors +seed=1
top-agg-random: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=agg_random +seed=1
