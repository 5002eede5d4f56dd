SYNTH_DIR := $(BUILD)/synth
SYNTH_THREADS ?= $(JOBS)
SYNTH_SDC := syn/ask_top.sdc
SYNTH_REPORTS := results.txt paths.txt endpoints.txt reset_paths.txt estimate.txt cells.txt memories.txt \
  self_check.txt ask_top.v

.PHONY: synth synth-full synth-layout

# Both builds run even when the first one misses timing.
synth:
	$(MAKE) -k synth-full synth-layout

# SYNTHESIS
synth-full synth-layout: synth-%:
	rm -rf $(SYNTH_DIR)/$*
	mkdir -p $(SYNTH_DIR)/$*
	TMPDIR=/tmp gatesyn tools/synth.tcl rtl/ask_$*.f $(SYNTH_SDC) $(SYNTH_DIR)/$* $(SYNTH_THREADS) \
	  > $(SYNTH_DIR)/$*/synth.log 2>&1 || { tail -n 30 $(SYNTH_DIR)/$*/synth.log; exit 1; }

	@# REPORTS PRESENT
	@for report in $(SYNTH_REPORTS); do \
	  test -s $(SYNTH_DIR)/$*/$$report || { echo "synth-$*: $$report is missing or empty"; exit 1; }; \
	done

	@# SUMMARY
	@grep -E '^(cells|registers|area|worst slack|total negative slack) ' $(SYNTH_DIR)/$*/results.txt \
	  | sed 's/^/synth-$*: /' | tee $(SYNTH_DIR)/$*/summary.txt
	@grep -E 'fake(ram|regfile)' $(SYNTH_DIR)/$*/cells.txt | awk '{ print "synth-$*: macro " $$3 " " $$1 }' \
	  | tee -a $(SYNTH_DIR)/$*/summary.txt
	@grep -o 'FLOW-040\] .*' $(SYNTH_DIR)/$*/synth.log | sed 's/^/synth-$*: /' | tee -a $(SYNTH_DIR)/$*/summary.txt

	@# SETUP CHECKS
	@awk '/^worst slack / { found = 1; if ($$3 == "none" || $$3 < 0) late = 1 } END { exit !(found && !late) }' \
	  $(SYNTH_DIR)/$*/results.txt || { echo "FAIL synth-$*: negative or untimed setup slack (failing.txt)"; exit 1; }
	@grep -q 'FLOW-040.* is met' $(SYNTH_DIR)/$*/synth.log \
	  || { echo "FAIL synth-$*: the layout estimate misses the clock (estimate.txt)"; exit 1; }
	@echo "PASS synth-$*"
