UNIT_TESTS += unit-stat-line-rate unit-stat-random unit-stat-grant unit-stat-reset \
	unit-stat-carry unit-stat-random-init unit-stat-layout unit-stat-agg-line-rate \
	unit-stat-agg-race unit-stat-agg-carry unit-stat-agg-random-init unit-stat-agg-layout
STAT_BUILD := $(BUILD)/unit-stat
STAT_LAYOUT_BUILD := $(BUILD)/unit-stat-layout
STAT_SOURCES := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/ram/ask_ram_2p.sv \
	rtl/stat/ask_stat_bank.sv rtl/stat/ask_stat_grant.sv \
	rtl/stat/ask_stat.sv \
	rtl/check/ask_stat_check.sv rtl/check/ask_stat_grant_check.sv

$(STAT_BUILD)/Vtb: dv/unit/stat/tb_stat.cpp $(STAT_SOURCES)
	mkdir -p $(BUILD)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(STAT_BUILD) -o Vtb --top-module ask_stat \
		$(STAT_SOURCES) dv/unit/stat/tb_stat.cpp \
		-CFLAGS -std=c++17 >$(STAT_BUILD).log 2>&1 || (cat $(STAT_BUILD).log; false)

$(STAT_LAYOUT_BUILD)/Vtb: dv/unit/stat/tb_stat.cpp $(STAT_SOURCES)
	mkdir -p $(BUILD)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(STAT_LAYOUT_BUILD) -o Vtb --top-module ask_stat \
		-GNUM_PORTS=1 -GALLOCS_PER_PORT=256 $(STAT_SOURCES) dv/unit/stat/tb_stat.cpp \
		-CFLAGS "-std=c++17 -DSTAT_PORTS=1 -DSTAT_ALLOCS=256" \
		>$(STAT_LAYOUT_BUILD).log 2>&1 || (cat $(STAT_LAYOUT_BUILD).log; false)

unit-stat-line-rate: $(STAT_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=line_rate

unit-stat-random: $(STAT_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=random +seed=3

unit-stat-grant: $(STAT_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=grant +seed=5

unit-stat-reset: $(STAT_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=reset +seed=7

unit-stat-carry: $(STAT_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=carry +seed=9

unit-stat-random-init: $(STAT_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=random +seed=11 $(call SIM_RANDOM_INIT,29)

unit-stat-layout: $(STAT_LAYOUT_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=random +seed=13

unit-stat-agg-line-rate: $(STAT_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=agg_line_rate +seed=15

unit-stat-agg-race: $(STAT_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=agg_race +seed=17

unit-stat-agg-carry: $(STAT_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=agg_carry +seed=19

unit-stat-agg-random-init: $(STAT_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=agg_line_rate +seed=21 $(call SIM_RANDOM_INIT,31)

unit-stat-agg-layout: $(STAT_LAYOUT_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=agg_race +seed=23
