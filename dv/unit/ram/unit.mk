UNIT_TESTS += unit-ram-lanes-link unit-ram-lanes-free unit-ram-lanes-list unit-ram-lanes-link-small \
	unit-ram-lanes-free-small unit-ram-lanes-list-small

# The wrapper is built as synthesis maps it, with the macro model behind it. Each shape is a
# width, a depth, the lane count that packing gives it and a seed used by the buffer, at full size and at the layout size.
RAM_BUILD := $(BUILD)/unit-ram
RAM_SOURCES := rtl/ram/ask_ram_2p.sv rtl/ram/macros/fakeregfile_128x64.sv
RAM_SHAPES := link:13:8192:4:1 free:12:4096:4:2 list:21:8192:2:3 link-small:10:1024:4:4 \
	free-small:9:512:4:5 list-small:18:1024:2:6

ram_shape = $(word $(2),$(subst :, ,$(filter $(1):%,$(RAM_SHAPES))))

.SECONDARY: $(foreach shape,$(RAM_SHAPES),$(RAM_BUILD)-$(firstword $(subst :, ,$(shape)))/Vtb)

$(RAM_BUILD)-%/Vtb: dv/unit/ram/tb_ram.cpp $(RAM_SOURCES)
	mkdir -p $(BUILD)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(RAM_BUILD)-$* -o Vtb --top-module ask_ram_2p -DSYNTHESIS \
		-GWIDTH=$(call ram_shape,$*,2) -GDEPTH=$(call ram_shape,$*,3) -GPACKED=1 \
		$(RAM_SOURCES) dv/unit/ram/tb_ram.cpp -CFLAGS -std=c++17 >$(RAM_BUILD)-$*.log 2>&1 \
		|| (cat $(RAM_BUILD)-$*.log; false)

unit-ram-lanes-%: $(RAM_BUILD)-%/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +width=$(call ram_shape,$*,2) +depth=$(call ram_shape,$*,3) \
		+lanes=$(call ram_shape,$*,4) +seed=$(call ram_shape,$*,5)
