UNIT_TESTS += unit-dba-random unit-dba-random-init unit-dba-clip unit-dba-quiet unit-dba-load unit-dba-reset unit-dba-layout
UNIT_TESTS += unit-dba-share unit-dba-worst unit-dba-reset-share
UNIT_TESTS += unit-dba-overhead unit-dba-fill-order unit-dba-rotation
DBA_BUILD := $(BUILD)/unit-dba
DBA_RTL := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/ram/ask_ram_2p.sv rtl/tl/ask_tl_timer.sv \
	rtl/dba/ask_dba_cut.sv rtl/dba/ask_dba_place.sv rtl/dba/ask_dba_tally.sv rtl/dba/ask_dba_grant.sv \
	rtl/dba/ask_dba_divide.sv rtl/dba/ask_dba_fill.sv rtl/dba/ask_dba_share.sv rtl/dba/ask_dba.sv rtl/check/ask_dba_check.sv rtl/check/ask_dba_cut_check.sv \
	dv/unit/dba/tb_dba.sv
DBA_CFLAGS := -CFLAGS -std=c++17

$(DBA_BUILD)/full/Vtb: dv/unit/dba/tb_dba.cpp $(DBA_RTL)
	$(SIM_VERILATE) $(SIM_FLAGS) $(DBA_CFLAGS) -Mdir $(DBA_BUILD)/full -o Vtb --top-module tb_dba \
		$(DBA_RTL) dv/unit/dba/tb_dba.cpp

$(DBA_BUILD)/layout/Vtb: dv/unit/dba/tb_dba.cpp $(DBA_RTL)
	$(SIM_VERILATE) $(SIM_FLAGS) $(DBA_CFLAGS) -CFLAGS -DTB_PORTS=1 -CFLAGS -DTB_ALLOCS=256 \
		-GNUM_PORTS=1 -GALLOCS_PER_PORT=256 -Mdir $(DBA_BUILD)/layout -o Vtb --top-module tb_dba \
		$(DBA_RTL) dv/unit/dba/tb_dba.cpp

unit-dba-random: $(DBA_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=random +seed=11 +passes=6

unit-dba-random-init: $(DBA_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=random +seed=23 +passes=4 $(call SIM_RANDOM_INIT,5)

unit-dba-clip: $(DBA_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=clip +seed=3 +passes=3

unit-dba-quiet: $(DBA_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=quiet +seed=7 +passes=8

unit-dba-load: $(DBA_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=load +seed=5 +passes=3

unit-dba-reset: $(DBA_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=random +seed=17 +passes=3 +reset_cycle=5200

unit-dba-share: $(DBA_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=share +seed=31 +passes=8

unit-dba-worst: $(DBA_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=worst +seed=37 +passes=8

unit-dba-reset-share: $(DBA_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=share +seed=41 +passes=4 +reset_cycle=52000

unit-dba-overhead: $(DBA_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=overhead +seed=43 +passes=4

unit-dba-fill-order: $(DBA_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=fill-order +seed=47 +passes=4

unit-dba-rotation: $(DBA_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=rotation +seed=53 +passes=16

unit-dba-layout: $(DBA_BUILD)/layout/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=random +seed=29 +passes=4
