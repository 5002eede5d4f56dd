UNIT_TESTS += unit-pol-accuracy unit-pol-hazard unit-pol-random unit-pol-clamp unit-pol-reset unit-pol-random-init
UNIT_TESTS += unit-pol-agg-random unit-pol-agg-hazard unit-pol-agg-clamp unit-pol-agg-random-init
POL_BUILD := $(BUILD)/unit-pol
POL_SOURCES := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/pol/ask_pol_mul.sv rtl/pol/ask_pol_lane.sv \
	rtl/pol/ask_pol.sv rtl/check/ask_pol_check.sv

$(POL_BUILD)/Vtb: dv/unit/pol/tb_pol.cpp $(POL_SOURCES)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(POL_BUILD) -o Vtb --top-module ask_pol \
		$(POL_SOURCES) dv/unit/pol/tb_pol.cpp \
		-CFLAGS -std=c++17 >$(POL_BUILD).log 2>&1 || (cat $(POL_BUILD).log; false)

unit-pol-accuracy: $(POL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=accuracy

unit-pol-hazard: $(POL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=hazard

unit-pol-random: $(POL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=random

unit-pol-clamp: $(POL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=clamp

unit-pol-random-init: $(POL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=random $(call SIM_RANDOM_INIT,23)

unit-pol-reset: $(POL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=reset

unit-pol-agg-random: $(POL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=agg-random

unit-pol-agg-hazard: $(POL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=agg-hazard

unit-pol-agg-clamp: $(POL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=agg-clamp

unit-pol-agg-random-init: $(POL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=agg-random $(call SIM_RANDOM_INIT,29)
