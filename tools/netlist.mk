# Commands of the four-state netlist run and of the equivalence check.

# FOUR-STATE SIMULATION
# Every flop and memory starts unknown. The cell models' timing blocks are left out.
SIM_FOUR_STATE = poppy sim --timescale 1ps/1ps -nospecify --top $(1)

# EQUIVALENCE CHECK
# Each unit's netlist is proved against its RTL at the layout size. The units are those that
# make pnr lays out (PNR_UNITS and PNR_TOP), and the parameters that ask_top gives each come from
# PNR_PARAMS_<unit>. A part laid out alone (PNR_PARTS) is checked with make equiv-<part>.
# EQ_ROOT holds a folder per unit with the netlist named EQ_NETLIST and the synthesis stages.
EQ_ROOT ?= $(BUILD)/pnr
EQ_NETLIST ?= final.v
EQ_DIR := $(BUILD)/equiv
EQ_WALL ?= 3600
EQ_THREADS ?= 2
EQ_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_CELL_LIBS := $(addprefix $(EQ_LIB_DIR)/asap7sc7p5t_,SIMPLE_RVT_SS_nldm_211120.lib.gz \
  AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib)
EQ_MACRO_LIBS := $(foreach macro,$(RAM_MACROS),$(EQ_LIB_DIR)/$(macro).lib)
EQ_SOURCES = $(filter-out -G%,$(shell cat $(LAYOUT_F)))
# Layout leaves cells without function in the netlist.
EQ_IGNORED_CELLS := TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R DECAPx1_ASAP7_75t_R \
  DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R DECAPx10_ASAP7_75t_R

comma := ,
quoted_list = [$(subst ' ','$(comma) ',$(patsubst %,'%',$(1)))]

.PHONY: equiv

EQ_UNITS = $(PNR_UNITS) $(PNR_TOP)

# Every unit runs, one after another, and the table counts a unit without a pass as a miss.
equiv:
	@test -n "$(PNR_UNITS)" || { echo "FAIL equiv: no unit list (PNR_UNITS)"; exit 1; }
	rm -f $(foreach unit,$(EQ_UNITS),$(EQ_DIR)/$(unit)/result.txt)
	-$(MAKE) -k $(addprefix equiv-,$(EQ_UNITS))
	@missed=0; for unit in $(EQ_UNITS); do \
	  line=$$(cat $(EQ_DIR)/$$unit/result.txt 2>/dev/null || echo "FAIL equiv-$$unit: did not run"); \
	  echo "$$line"; case "$$line" in PASS*) ;; *) missed=$$((missed + 1));; esac; \
	done; \
	echo "equiv: $$missed of $(words $(EQ_UNITS)) units without a pass"; test $$missed -eq 0

equiv-%:
	@rm -rf $(EQ_DIR)/$*
	@mkdir -p $(EQ_DIR)/$*/in
	@echo "FAIL equiv-$*: stopped before the check ran" > $(EQ_DIR)/$*/result.txt
	@test -n "$(filter $*,$(PNR_UNITS) $(PNR_PARTS) $(PNR_TOP))" \
	  || { echo "FAIL equiv-$*: $* is not in the layout's lists (PNR_UNITS, PNR_PARTS, PNR_TOP)"; exit 1; }
	@test -s $(EQ_ROOT)/$*/$(EQ_NETLIST) \
	  || { echo "FAIL equiv-$*: no netlist $(EQ_ROOT)/$*/$(EQ_NETLIST)"; exit 1; }
	@test -d $(EQ_ROOT)/$*/stages \
	  || { echo "FAIL equiv-$*: no synthesis stages $(EQ_ROOT)/$*/stages"; exit 1; }

	@# INPUTS
	@# The checker refuses inputs in its working folder and paths through links, so the
	@# netlist and stages are copied one folder below it.
	@echo "equiv-$*: $(EQ_ROOT)/$*/$(EQ_NETLIST) against ask_$* $(PNR_PARAMS_$*)"
	@cp $(EQ_ROOT)/$*/$(EQ_NETLIST) $(EQ_DIR)/$*/in/net.v
	@cp -r $(EQ_ROOT)/$*/stages $(EQ_DIR)/$*/in/stages
	@TMPDIR=/tmp gatesyn ref --top ask_$* $(addprefix -G ,$(PNR_PARAMS_$*)) \
	  $(addprefix --lib ,$(EQ_CELL_LIBS) $(EQ_MACRO_LIBS)) -o $(EQ_DIR)/$*/in/ref.v \
	  --findings $(EQ_DIR)/$*/in/findings.txt $(EQ_SOURCES) > $(EQ_DIR)/$*/ref.log 2>&1 \
	  || { tail -n 20 $(EQ_DIR)/$*/ref.log; echo "FAIL equiv-$*: no reference"; exit 1; }

	@# JOB
	@# An x in the RTL (a read past the end of an array) may take any value that serves.
	@golden_x=free; \
	if grep -qE '^(x|undriven|full_case|parallel_case|z) ' $(EQ_DIR)/$*/in/findings.txt; then \
	  golden_x=dont_care; fi; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'ask_$*'"; \
	  echo "verilog_design2_top: 'ask_$*'"; \
	  echo "liberty_files: $(call quoted_list,$(EQ_CELL_LIBS) $(EQ_MACRO_LIBS))"; \
	  echo "ignored_cells: $(call quoted_list,$(EQ_IGNORED_CELLS))"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQ_WALL)"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "report_json: 'report.json'"; } > $(EQ_DIR)/$*/job.yaml

	@# CHECK
	@# Exit 0 is the only pass; 1 is a difference and 2 no answer within the budget.
	@cd $$(realpath $(EQ_DIR)/$*) || exit 1; \
	start=$$(date +%s); \
	{ eqcheck --config job.yaml > eqcheck.log 2>&1; status=$$?; }; \
	seconds=$$(( $$(date +%s) - start )); \
	verdict=$$(grep -o 'Verdict: .*' eqcheck.log | tail -n 1); \
	if [ $$status -eq 0 ]; then \
	  echo "PASS equiv-$*: $(EQ_ROOT)/$*/$(EQ_NETLIST) in $$seconds s, $$verdict" | tee result.txt; \
	else \
	  tail -n 20 eqcheck.log; \
	  echo "FAIL equiv-$*: exit $$status in $$seconds s, $${verdict:-no verdict}" | tee result.txt; \
	  exit 1; \
	fi
