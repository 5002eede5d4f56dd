UNIT_TESTS += unit-ing-directed unit-ing-random unit-ing-random-init unit-ing-back-to-back \
	unit-ing-low-rate unit-ing-exhaust unit-ing-reset unit-ing-spanning

ING_BUILD := $(BUILD)/ing/unit
ING_SOURCES := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/ing/ask_ing_stage.sv \
	rtl/ing/ask_ing_member.sv rtl/ing/ask_ing.sv rtl/check/ask_ing_check.sv

$(ING_BUILD)/Vtb: dv/unit/ing/tb_ing.cpp $(ING_SOURCES)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(ING_BUILD) -o Vtb --top-module ask_ing -GPORT=2 \
		-CFLAGS "-DTB_PORT=2" $(ING_SOURCES) dv/unit/ing/tb_ing.cpp

unit-ing-directed: $(ING_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=directed +seed=1

unit-ing-random: $(ING_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=random +seed=2

unit-ing-random-init: $(ING_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=random +seed=3 $(call SIM_RANDOM_INIT,41)

unit-ing-back-to-back: $(ING_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=back_to_back +seed=4

unit-ing-low-rate: $(ING_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=low_rate +seed=5

unit-ing-exhaust: $(ING_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=exhaust +seed=6

unit-ing-reset: $(ING_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=reset +seed=7

unit-ing-spanning: $(ING_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=spanning +seed=8
