include pnr/units.mk

PNR_DIR := $(BUILD)/pnr
PNR_SDC := pnr/ask_unit.sdc
PNR_TIME = /usr/bin/time -v -o $(PNR_DIR)/$(1)/$(2)_time.txt
PNR_EXE := $(shell command -v laypnr)

# JOBS AND CORES
# A layout alone takes every core. make pnr-units runs PNR_JOBS layouts side by
# side instead, each on nproc / PNR_JOBS threads unless PNR_CORES is given. No
# more jobs start than one for every PNR_JOB_CORES cores, nor more than the
# memory free at the start holds at PNR_JOB_MIB a job. No unit's layout took
# more than 1,880 MiB on 3 cores (stat, and tl 1,867 MiB). The rest of
# PNR_JOB_MIB is left for what other users of the machine take meanwhile.
# Small units lose little on fewer threads, so jobs get two cores each rather
# than all of them. The largest units still gain from threads in placement and
# routing, and they set the end of the run.
PNR_NPROC := $(shell nproc)
PNR_CORES ?= $(PNR_NPROC)
PNR_JOB_MIB ?= 3072
PNR_JOB_CORES ?= 2
PNR_FREE_MIB := $(shell awk '/^MemAvailable:/ { print int($$2 / 1024) }' /proc/meminfo)
ifndef PNR_JOBS
PNR_JOBS := $(shell awk -v cores=$(PNR_NPROC) -v free=$(PNR_FREE_MIB) -v job=$(PNR_JOB_MIB) \
  -v per_job=$(PNR_JOB_CORES) 'BEGIN { jobs = int(cores / per_job); \
  if (int(free / job) < jobs) jobs = int(free / job); print (jobs < 1) ? 1 : jobs }')
endif
PNR_JOB_THREADS := $(if $(filter command line environment,$(origin PNR_CORES)),$(PNR_CORES),$(shell \
  expr $(PNR_NPROC) / $(PNR_JOBS)))

# The flow's own make runs its steps one at a time. Under the job slots of make
# pnr-units it started steps side by side and stopped on an SDC that another
# step writes (no rule to make target 2_1_floorplan.sdc).
PNR_FLOW := $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
  NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$(PNR_EXE) "PNR_MACROS=$(RAM_MACROS)"
PNR_LAYOUTS := $(PNR_UNITS) $(PNR_PARTS) $(PNR_TOP)

.PHONY: pnr pnr-units pnr-table $(addprefix pnr-,$(PNR_LAYOUTS)) $(addprefix pnr-synth-,$(PNR_LAYOUTS))

# The units run side by side and the top after them alone. The table
# counts a layout that did not run as a miss, and the netlist checks follow
# whatever it says.
pnr:
	-$(MAKE) pnr-units
	$(if $(PNR_TOP),-$(MAKE) pnr-$(PNR_TOP))
	status=0; $(MAKE) pnr-table || status=1; \
	  $(MAKE) synth-layout netlist-checks || status=1; exit $$status

pnr-units:
	@echo "pnr: $(PNR_JOBS) layouts at a time on $(PNR_JOB_THREADS) cores each ($(PNR_FREE_MIB) MiB free)"
	$(MAKE) -k -j$(PNR_JOBS) -Otarget PNR_JOBS=$(PNR_JOBS) PNR_CORES=$(PNR_JOB_THREADS) \
	  $(addprefix pnr-,$(PNR_UNITS))

pnr-table:
	pnr/unit_table.py $(PNR_DIR) $(PNR_UNITS) $(PNR_TOP)

# SYNTHESIS
# The netlist, the stages for the equivalence check and the reports stay in
# the unit's folder, with the wall time and peak memory of synthesis and of
# the flow (synth_time.txt, flow_time.txt).
$(addprefix pnr-synth-,$(PNR_LAYOUTS)): pnr-synth-%:
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*
	TMPDIR=/tmp $(call PNR_TIME,$*,synth) gatesyn tools/pnr_synth.tcl ask_$* "$(PNR_PARAMS_$*)" $(LAYOUT_F) \
	  $(or $(PNR_SDC_$*),$(PNR_SDC)) $(PNR_DIR)/$* $(PNR_CORES) "$(RAM_MACROS)" \
	  > $(PNR_DIR)/$*/synth.log 2>&1 || { tail -n 30 $(PNR_DIR)/$*/synth.log; exit 1; }
	test -s $(PNR_DIR)/$*/synth.v
	@grep -E '^(cells|registers|area|worst slack) ' $(PNR_DIR)/$*/synth_results.txt | sed 's/^/pnr-synth-$*: /'

# LAYOUT
$(addprefix pnr-,$(PNR_LAYOUTS)): pnr-%: pnr-synth-%
	@test -n "$(PNR_EXE)" || { echo "pnr-$*: laypnr is not on PATH"; exit 1; }
	$(call PNR_TIME,$*,flow) $(PNR_FLOW) UNIT=$* WORK_HOME=$(abspath $(PNR_DIR)/$*/flow) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$*/synth.v) > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/$*/flow.log; exit 1; }
	@grep -E 'Elapsed|Maximum resident' $(PNR_DIR)/$*/flow_time.txt | sed 's/^\s*/pnr-$*: /'
	cp $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/final.v
	pnr/unit_table.py $(PNR_DIR) $*
