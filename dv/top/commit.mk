COMMIT_TESTS := top-commit-stage top-commit-frame-edge top-commit-pending top-commit-queue-full
COMMIT_TESTS += top-commit-busy top-commit-table-read top-commit-status-depth
COMMIT_TESTS += top-commit-scaling-error top-commit-shadow-effect top-commit-reset
COMMIT_TESTS += top-layout-commit top-commit-aggregate
TOP_TESTS += $(COMMIT_TESTS)

.PHONY: commit-test

commit-test:
	rm -f $(foreach test,$(COMMIT_TESTS),$(RESULTS)/$(test).result)
	-$(MAKE) -k -j$(JOBS) $(COMMIT_TESTS)
	dv/summary.sh $(RESULTS) dv/known_failures.txt $(COMMIT_TESTS)

top-commit-stage: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=commit_stage +seed=1
top-commit-frame-edge: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=commit_frame_edge +seed=1
top-commit-pending: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=commit_pending +seed=1
top-commit-queue-full: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=commit_queue_full +seed=1
top-commit-busy: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=commit_busy +seed=1
top-commit-table-read: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=commit_table_read +seed=1
top-commit-status-depth: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=commit_status_depth +seed=1
top-commit-scaling-error: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=commit_scaling_error +seed=1
top-commit-shadow-effect: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=commit_shadow_effect +seed=1
top-commit-reset: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=commit_reset +seed=1 $(call SIM_RANDOM_INIT,6)
top-layout-commit: $(TOP_LAYOUT_BUILD)/Vtop
	$(TOP_RUN) +test=commit_queue_full +seed=2
top-commit-aggregate: $(TOP_BUILD)/Vtop
	$(TOP_RUN) +test=commit_aggregate +seed=1
