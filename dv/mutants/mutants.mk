# MUTATION TESTING
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_BUILD := $(BUILD)/mutants
MUTANT_UNITS ?=
MUTANT_JOBS ?= $(JOBS)
MUTANT_PARALLEL = $(if $(filter command line environment,$(origin MUTANT_JOBS)),-j$(MUTANT_JOBS),$(PARALLEL))
MUTANT_TIMEOUT ?= 300
MUTANT_TOOL := dv/mutants/mutant.py --table $(MUTANT_TABLE) --work $(MUTANT_BUILD) --units "$(MUTANT_UNITS)"
MUTANT_IDS := $(shell dv/mutants/mutant.py ids --table $(MUTANT_TABLE) --units "$(MUTANT_UNITS)")
MUTANT_ROWS := $(addprefix mutant-,$(MUTANT_IDS))

.PHONY: mutants mutants-run mutant-baseline $(MUTANT_ROWS)

mutants:
	rm -rf $(MUTANT_BUILD)
	-$(MAKE) -k $(MUTANT_PARALLEL) mutants-run
	$(MUTANT_TOOL) --known dv/known_failures.txt summary

mutants-run: mutant-baseline $(MUTANT_ROWS)

# The unmutated copy runs every named test, so a row is judged only against a test that passes.
mutant-baseline:
	$(MUTANT_TOOL) --timeout $(MUTANT_TIMEOUT) baseline

$(MUTANT_ROWS): mutant-%:
	$(MUTANT_TOOL) --timeout $(MUTANT_TIMEOUT) run $*

# DIRECTED TESTS FOR SURVIVORS
UNIT_TESTS += unit-csr-table-commands unit-tl-terminal-rows unit-ing-cell-banks unit-stat-agg-rows
MUTANT_TESTS_BUILD := $(MUTANT_BUILD)/tests
MUTANT_TESTS_FLAGS := $(SIM_FLAGS) --prefix Vtb -o Vtb -CFLAGS -std=c++17
MUTANT_CSR_SOURCES := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/csr/ask_csr_commit.sv \
	rtl/csr/ask_csr_ports.sv rtl/csr/ask_csr_table.sv rtl/csr/ask_csr.sv rtl/check/ask_csr_check.sv \
	dv/mutants/tb_csr_tables.sv
MUTANT_TL_SOURCES := rtl/pkg/ask_pkg.sv rtl/tl/ask_tl_terminal.sv dv/mutants/tb_tl_terminal.sv
MUTANT_ING_SOURCES := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/ing/ask_ing_stage.sv \
	rtl/ing/ask_ing_member.sv rtl/ing/ask_ing.sv rtl/check/ask_ing_check.sv dv/mutants/tb_ing_banks.sv
MUTANT_STAT_SOURCES := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/stat/ask_stat_bank.sv \
	dv/mutants/tb_stat_agg_rows.sv

$(MUTANT_TESTS_BUILD)/csr/Vtb: $(MUTANT_CSR_SOURCES) dv/mutants/tb_main.cpp
	mkdir -p $(@D)
	$(SIM_VERILATE) $(MUTANT_TESTS_FLAGS) -Mdir $(@D) --top-module tb_csr_tables \
		$(MUTANT_CSR_SOURCES) dv/mutants/tb_main.cpp >$(@D).log 2>&1 || (cat $(@D).log; false)

$(MUTANT_TESTS_BUILD)/tl/Vtb: $(MUTANT_TL_SOURCES) dv/mutants/tb_main.cpp
	mkdir -p $(@D)
	$(SIM_VERILATE) $(MUTANT_TESTS_FLAGS) -Mdir $(@D) --top-module tb_tl_terminal \
		$(MUTANT_TL_SOURCES) dv/mutants/tb_main.cpp >$(@D).log 2>&1 || (cat $(@D).log; false)

$(MUTANT_TESTS_BUILD)/ing/Vtb: $(MUTANT_ING_SOURCES) dv/mutants/tb_main.cpp
	mkdir -p $(@D)
	$(SIM_VERILATE) $(MUTANT_TESTS_FLAGS) -Mdir $(@D) --top-module tb_ing_banks \
		$(MUTANT_ING_SOURCES) dv/mutants/tb_main.cpp >$(@D).log 2>&1 || (cat $(@D).log; false)

$(MUTANT_TESTS_BUILD)/stat/Vtb: $(MUTANT_STAT_SOURCES) dv/mutants/tb_main.cpp
	mkdir -p $(@D)
	$(SIM_VERILATE) $(MUTANT_TESTS_FLAGS) -Mdir $(@D) --top-module tb_stat_agg_rows \
		$(MUTANT_STAT_SOURCES) dv/mutants/tb_main.cpp >$(@D).log 2>&1 || (cat $(@D).log; false)

unit-csr-table-commands: $(MUTANT_TESTS_BUILD)/csr/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +cycles=20000

unit-tl-terminal-rows: $(MUTANT_TESTS_BUILD)/tl/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +cycles=40000

unit-ing-cell-banks: $(MUTANT_TESTS_BUILD)/ing/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +cycles=100000

# The clear walk after reset is seen only from a random initial state.
unit-stat-agg-rows: $(MUTANT_TESTS_BUILD)/stat/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +cycles=40000 $(call SIM_RANDOM_INIT,37)
