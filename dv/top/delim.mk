DELIM_TESTS := top-grant-drift top-grant-event-overflow top-grant-ranging-queue
DELIM_TESTS += top-grant-handover-cut top-grant-handover-stall top-layout-policer-index
DELIM_TESTS += top-grant-drift-corners top-grant-event-wrap top-layout-event-wrap
DELIM_TESTS += top-grant-suppress-pass-start top-layout-suppress-pass-start
TOP_TESTS += $(DELIM_TESTS)

.PHONY: delim-test

delim-test:
	rm -f $(foreach test,$(DELIM_TESTS),$(RESULTS)/$(test).result)
	-$(MAKE) -k -j$(JOBS) $(DELIM_TESTS)
	dv/summary.sh $(RESULTS) dv/known_failures.txt $(DELIM_TESTS)

top-grant-drift: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_drift +seed=1
top-grant-event-overflow: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_event_overflow +seed=1
top-grant-ranging-queue: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_ranging_queue +seed=1
top-grant-handover-cut: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_handover_cut +seed=1
top-grant-handover-stall: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_handover_stall +seed=1
top-layout-policer-index: $(TOP_LAYOUT_BUILD)/Vtop
	$(TOP_RUN) +test=layout_policer_index +seed=1
top-grant-drift-corners: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_drift_corners +seed=1
top-grant-event-wrap: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_event_wrap +seed=1
top-layout-event-wrap: $(TOP_LAYOUT_BUILD)/Vtop
	$(TOP_RUN) +test=grant_event_wrap +seed=1
top-grant-suppress-pass-start: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_suppress_pass_start +seed=1
top-layout-suppress-pass-start: $(TOP_LAYOUT_BUILD)/Vtop
	$(TOP_RUN) +test=grant_suppress_pass_start +seed=1
