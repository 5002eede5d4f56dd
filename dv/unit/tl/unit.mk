UNIT_TESTS += unit-tl-grant-path unit-tl-grant-path-random-init unit-tl-grant-path-seed2 unit-tl-reset
UNIT_TESTS += unit-tl-port1 unit-tl-port2 unit-tl-port3
UNIT_TESTS += unit-tl-drift-wrap
TL_BUILD := $(BUILD)/unit-tl
TL_RTL := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/tl/ask_tl_timer.sv rtl/tl/ask_tl_next.sv rtl/tl/ask_tl_step.sv \
	rtl/tl/ask_tl_timeline.sv rtl/tl/ask_tl_delim.sv rtl/tl/ask_tl_terminal.sv rtl/tl/ask_tl.sv \
	rtl/check/ask_tl_check.sv dv/unit/tl/tb_tl.sv

$(TL_BUILD)/Vtb: dv/unit/tl/tb_tl.cpp $(TL_RTL)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(TL_BUILD) -o Vtb --top-module tb_tl $(TL_RTL) dv/unit/tl/tb_tl.cpp

unit-tl-grant-path: $(TL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=grant-path +seed=1

unit-tl-grant-path-random-init: $(TL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=grant-path +seed=1 $(call SIM_RANDOM_INIT,7)

unit-tl-grant-path-seed2: $(TL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=grant-path +seed=2 +frames=20

unit-tl-reset: $(TL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=reset +seed=3 $(call SIM_RANDOM_INIT,11)

# The same script on the timelines of the other ports, each its own build.
define TL_PORT_TEST
$$(TL_BUILD)-port$(1)/Vtb: dv/unit/tl/tb_tl.cpp $$(TL_RTL)
	$$(SIM_VERILATE) $$(SIM_FLAGS) -Mdir $$(TL_BUILD)-port$(1) -o Vtb --top-module tb_tl -GPORT=$(1) \
		$$(TL_RTL) dv/unit/tl/tb_tl.cpp

unit-tl-port$(1): $$(TL_BUILD)-port$(1)/Vtb
	dv/run_test.sh $$(RESULTS) $$@ $$< +test=grant-path +seed=$(1)1 +port=$(1)
endef

$(foreach p,1 2 3,$(eval $(call TL_PORT_TEST,$(p))))

unit-tl-drift-wrap: $(TL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=drift-wrap +seed=1 +frames=516
