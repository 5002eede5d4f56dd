STATS_TESTS := top-stats-vlan top-stats-race top-stats-grant top-uplink-gapless top-reclaim-stress
TOP_TESTS += $(STATS_TESTS)

.PHONY: stats-test

stats-test:
	rm -f $(foreach test,$(STATS_TESTS),$(RESULTS)/$(test).result)
	-$(MAKE) -k -j$(JOBS) $(STATS_TESTS)
	dv/summary.sh $(RESULTS) dv/known_failures.txt $(STATS_TESTS)

top-stats-vlan: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=stats_vlan +seed=1
top-stats-race: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=stats_race +seed=1
top-stats-grant: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=stats_grant +seed=1
top-uplink-gapless: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=uplink_gapless +seed=1
top-reclaim-stress: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=reclaim_stress +seed=1
