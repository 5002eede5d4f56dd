SYNTH_DIR := $(BUILD)/synth
SYNTH_THREADS ?= $(JOBS)
SYNTH_SDC := syn/ask_top.sdc
SYNTH_REPORTS := results.txt paths.txt endpoints.txt reset_paths.txt estimate.txt cells.txt memories.txt \
  self_check.txt units.txt ask_top.v
SYNTH_UNITS := ing cls pol buf qm sch dem map dba tl csr stat top

.PHONY: synth synth-full synth-layout

# Both builds run even when the first one misses timing.
synth:
	$(MAKE) -k synth-full synth-layout

# SYNTHESIS
synth-full synth-layout: synth-%:
	rm -rf $(SYNTH_DIR)/$*
	mkdir -p $(SYNTH_DIR)/$*
	TMPDIR=/tmp gatesyn tools/synth.tcl rtl/ask_$*.f $(SYNTH_SDC) $(SYNTH_DIR)/$* $(SYNTH_THREADS) "$(RAM_MACROS)" \
	  > $(SYNTH_DIR)/$*/synth.log 2>&1 || { tail -n 30 $(SYNTH_DIR)/$*/synth.log; exit 1; }

	@# REPORTS PRESENT
	@for report in $(SYNTH_REPORTS); do \
	  test -s $(SYNTH_DIR)/$*/$$report || { echo "synth-$*: $$report is missing or empty"; exit 1; }; \
	done

	@# UNIT REPORT
	@# Every unit has its row, and the rows add up to the cells and registers of the whole build.
	@awk -v units="$(SYNTH_UNITS)" ' \
	  FILENAME == ARGV[1] { if ($$1 == "cells") cells = $$2; if ($$1 == "registers") registers = $$2; next } \
	  NF == 5 && $$1 != "unit" && $$1 != "macro" { seen[$$1] = 1; sum_cells += $$2; sum_flops += $$3 } \
	  END { n = split(units, list, " "); for (i = 1; i <= n; i++) if (!(list[i] in seen)) { print "no row for " list[i]; bad = 1 } \
	    if (cells == "" || sum_cells != cells) { print "unit cells " sum_cells " against " cells; bad = 1 } \
	    if (registers == "" || sum_flops != registers) { print "unit flops " sum_flops " against " registers; bad = 1 } \
	    exit bad }' $(SYNTH_DIR)/$*/results.txt $(SYNTH_DIR)/$*/units.txt \
	  || { echo "FAIL synth-$*: the unit report does not match the build (units.txt)"; exit 1; }

	@# SUMMARY
	@grep -E '^(cells|registers|area|worst slack|total negative slack) ' $(SYNTH_DIR)/$*/results.txt \
	  | sed 's/^/synth-$*: /' | tee $(SYNTH_DIR)/$*/summary.txt
	@awk '$$1 == "macro" { total[$$3] += $$4 } END { for (macro in total) print "synth-$*: macro " macro " " total[macro] }' \
	  $(SYNTH_DIR)/$*/units.txt | sort | tee -a $(SYNTH_DIR)/$*/summary.txt
	@sed 's/^/synth-$*: /' $(SYNTH_DIR)/$*/units.txt | tee -a $(SYNTH_DIR)/$*/summary.txt
	@grep -o 'FLOW-040\] .*' $(SYNTH_DIR)/$*/synth.log | sed 's/^/synth-$*: /' | tee -a $(SYNTH_DIR)/$*/summary.txt

	@# SETUP CHECKS
	@awk '/^worst slack / { found = 1; if ($$3 == "none" || $$3 < 0) late = 1 } END { exit !(found && !late) }' \
	  $(SYNTH_DIR)/$*/results.txt || { echo "FAIL synth-$*: negative or untimed setup slack (failing.txt)"; exit 1; }
	@grep -q 'FLOW-040.* is met' $(SYNTH_DIR)/$*/synth.log \
	  || { echo "FAIL synth-$*: the layout estimate misses the clock (estimate.txt)"; exit 1; }
	@echo "PASS synth-$*"
