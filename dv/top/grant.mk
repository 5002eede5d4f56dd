GRANT_BUILD := $(TOP_BUILD)
GRANT_RUN = dv/run_test.sh $(RESULTS) $@ $<

GRANT_TESTS := top-grant-maps top-grant-intervals top-grant-all-ids top-grant-report-collision
GRANT_TESTS += top-grant-strobes top-grant-rate-switch top-grant-deadline top-grant-reset
GRANT_TESTS += top-grant-delimiter-on-time top-grant-delimiter-outside
GRANT_TESTS += top-grant-delimiter-late-short top-grant-delimiter-missing
GRANT_TESTS += top-grant-delimiter-ranging top-grant-delimiter-suppress
GRANT_TESTS += top-grant-classes top-grant-congestion top-grant-monitor
GRANT_TESTS += top-grant-report-collision-classes top-grant-unallocated
GRANT_TESTS += top-grant-intervals-assured-short top-layout-intervals-assured
GRANT_TESTS += top-layout-intervals-low-rate top-grant-pass-time top-layout-pass-time
GRANT_TESTS += top-layout-report-sweep
GRANT_TESTS += top-commit-rate top-commit-pass-start
GRANT_TESTS += top-grant-overhead-order top-grant-fill-order top-grant-clip-rotation
GRANT_TESTS += top-grant-poll-carry top-grant-congestion-probe
GRANT_TESTS += top-grant-monitor-jumbo top-commit-apply-worst
TOP_TESTS += $(GRANT_TESTS)

.PHONY: grant-build grant-test

grant-build: $(GRANT_BUILD)/Vtop

grant-test:
	rm -f $(foreach test,$(GRANT_TESTS),$(RESULTS)/$(test).result)
	-$(MAKE) -k -j$(JOBS) $(GRANT_TESTS)
	dv/summary.sh $(RESULTS) dv/known_failures.txt $(GRANT_TESTS)

top-grant-maps: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_maps +seed=1
top-grant-intervals: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_intervals +seed=1
top-grant-all-ids: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_all_ids +seed=1
top-grant-report-collision: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_report_collision +seed=1
top-grant-strobes: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_strobes +seed=1
top-grant-rate-switch: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_rate_switch +seed=1
top-grant-deadline: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_deadline +seed=1
top-grant-reset: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_reset +seed=1 $(call SIM_RANDOM_INIT,6)
top-grant-delimiter-on-time: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_delimiter_on_time +seed=1
top-grant-delimiter-outside: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_delimiter_outside +seed=1
top-grant-delimiter-late-short: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_delimiter_late_short +seed=1
top-grant-delimiter-missing: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_delimiter_missing +seed=1
top-grant-delimiter-ranging: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_delimiter_ranging +seed=1
top-grant-delimiter-suppress: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_delimiter_suppress +seed=1
top-grant-classes: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_classes +seed=1
top-grant-congestion: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_congestion +seed=1
top-grant-monitor: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_monitor +seed=1
top-grant-report-collision-classes: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_report_collision_classes +seed=1
top-grant-unallocated: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_unallocated +seed=3
# Intervals of up to 16 frames on four ports, and of up to 64 frames on the layout build's one
# port at each rate, which simulates the 72 frames of the long intervals three times as fast.
top-grant-intervals-assured-short: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_intervals_assured_short +seed=5
top-layout-intervals-assured: $(TOP_LAYOUT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_intervals_assured +seed=5
top-layout-intervals-low-rate: $(TOP_LAYOUT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_intervals_assured_low_rate +seed=6
top-grant-pass-time: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_pass_time +seed=2
top-layout-pass-time: $(TOP_LAYOUT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_pass_time +seed=2
top-layout-report-sweep: $(TOP_LAYOUT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_report_sweep +seed=3
top-commit-rate: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=commit_rate +seed=1
top-commit-pass-start: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=commit_pass_start +seed=1
top-grant-overhead-order: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_overhead_order +seed=1
top-grant-fill-order: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_fill_order +seed=1
top-grant-clip-rotation: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_clip_rotation +seed=1
top-grant-poll-carry: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_poll_carry +seed=1
top-grant-congestion-probe: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_congestion_probe +seed=1
top-grant-monitor-jumbo: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=grant_monitor_jumbo +seed=1
top-commit-apply-worst: $(GRANT_BUILD)/Vtop
	$(GRANT_RUN) +test=commit_apply_worst +seed=1
