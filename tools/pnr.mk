include pnr/units.mk

PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 3
PNR_SDC := pnr/ask_unit.sdc
PNR_EXE := $(shell command -v laypnr)
PNR_FLOW := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
  NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$(PNR_EXE) "PNR_MACROS=$(RAM_MACROS)"

.PHONY: pnr pnr-table $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-synth-,$(PNR_UNITS) $(PNR_SPLIT_UNITS))

# Units run one after another, each on PNR_CORES cores; the table counts a unit
# that did not run as a miss. The netlist checks follow, whatever the table says.
pnr:
	-$(MAKE) -k $(addprefix pnr-,$(PNR_UNITS))
	status=0; $(MAKE) pnr-table || status=1; \
	  $(MAKE) synth-layout netlist-checks || status=1; exit $$status

pnr-table:
	pnr/unit_table.py $(PNR_DIR) $(PNR_UNITS)

# SYNTHESIS
# The netlist, the stages for the equivalence check and the reports stay in
# the unit's folder.
$(addprefix pnr-synth-,$(PNR_UNITS) $(PNR_SPLIT_UNITS)): pnr-synth-%:
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*
	TMPDIR=/tmp gatesyn tools/pnr_synth.tcl ask_$* "$(PNR_PARAMS_$*)" $(LAYOUT_F) $(PNR_SDC) $(PNR_DIR)/$* $(PNR_CORES) "$(RAM_MACROS)" \
	  > $(PNR_DIR)/$*/synth.log 2>&1 || { tail -n 30 $(PNR_DIR)/$*/synth.log; exit 1; }
	test -s $(PNR_DIR)/$*/synth.v
	@grep -E '^(cells|registers|area|worst slack) ' $(PNR_DIR)/$*/synth_results.txt | sed 's/^/pnr-synth-$*: /'

# LAYOUT
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: pnr-synth-%
	@test -n "$(PNR_EXE)" || { echo "pnr-$*: laypnr is not on PATH"; exit 1; }
	$(PNR_FLOW) UNIT=$* WORK_HOME=$(abspath $(PNR_DIR)/$*/flow) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$*/synth.v) > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/$*/flow.log; exit 1; }
	cp $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/final.v
	pnr/unit_table.py $(PNR_DIR) $*
