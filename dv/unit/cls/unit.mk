UNIT_TESTS += unit-cls unit-cls-random-init unit-cls-layout
CLS_BUILD := $(BUILD)/unit-cls
CLS_LAYOUT_BUILD := $(BUILD)/unit-cls-layout

$(CLS_BUILD)/Vtb: dv/unit/cls/tb_cls.cpp rtl/cls/ask_cls.sv rtl/pkg/ask_pkg.sv rtl/check/ask_cls_check.sv
	mkdir -p $(BUILD)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(CLS_BUILD) -o Vtb --top-module ask_cls \
		rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/cls/ask_cls.sv rtl/check/ask_cls_check.sv \
		dv/unit/cls/tb_cls.cpp -CFLAGS -std=c++17 >$(CLS_BUILD).log 2>&1 || (cat $(CLS_BUILD).log; false)

unit-cls: $(CLS_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $<

unit-cls-random-init: $(CLS_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< $(call SIM_RANDOM_INIT,23)

$(CLS_LAYOUT_BUILD)/Vtb: dv/unit/cls/tb_cls.cpp rtl/cls/ask_cls.sv rtl/pkg/ask_pkg.sv rtl/check/ask_cls_check.sv
	mkdir -p $(BUILD)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(CLS_LAYOUT_BUILD) -o Vtb --top-module ask_cls -GNUM_POLICERS=512 \
		rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/cls/ask_cls.sv rtl/check/ask_cls_check.sv \
		dv/unit/cls/tb_cls.cpp -CFLAGS -std=c++17 >$(CLS_LAYOUT_BUILD).log 2>&1 || (cat $(CLS_LAYOUT_BUILD).log; false)

unit-cls-layout: $(CLS_LAYOUT_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +policers=512
