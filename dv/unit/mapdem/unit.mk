UNIT_TESTS += unit-mapdem-map unit-mapdem-map-random unit-mapdem-dem unit-mapdem-dem-random
UNIT_TESTS += unit-mapdem-map-pass-delay unit-mapdem-report-age
UNIT_TESTS += unit-mapdem-dem-macros unit-mapdem-report-age-macros

MAPDEM_BUILD := $(BUILD)/unit-mapdem
MAPDEM_SOURCES := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/ram/ask_ram_2p.sv \
	rtl/map/ask_map_scale.sv rtl/map/ask_map.sv \
	rtl/dem/ask_dem_estimate.sv rtl/dem/ask_dem_bank.sv rtl/dem/ask_dem.sv \
	rtl/check/ask_map_check.sv rtl/check/ask_dem_check.sv dv/unit/mapdem/tb_mapdem.sv

$(MAPDEM_BUILD)/Vtb: $(MAPDEM_SOURCES) dv/unit/mapdem/tb_mapdem.cpp
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(MAPDEM_BUILD) -o Vtb --top-module tb_mapdem \
		$(MAPDEM_SOURCES) dv/unit/mapdem/tb_mapdem.cpp

# The same bench with the RAM wrappers mapped onto the macro models as in synthesis, so the
# packed macro rows of the demand tracker are simulated
MAPDEM_MACRO_BUILD := $(BUILD)/unit-mapdem-macros

MAPDEM_MACROS := rtl/ram/macros/fakeregfile_128x64.sv rtl/ram/macros/fakeregfile_32x46.sv

$(MAPDEM_MACRO_BUILD)/Vtb: $(MAPDEM_SOURCES) $(MAPDEM_MACROS) dv/unit/mapdem/tb_mapdem.cpp
	$(SIM_VERILATE) $(SIM_FLAGS) +define+ASK_RAM_MACROS -Mdir $(MAPDEM_MACRO_BUILD) -o Vtb \
		--top-module tb_mapdem $(MAPDEM_MACROS) $(MAPDEM_SOURCES) dv/unit/mapdem/tb_mapdem.cpp

unit-mapdem-map: $(MAPDEM_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=map

unit-mapdem-map-random: $(MAPDEM_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=map $(call SIM_RANDOM_INIT,11)

# The pass starts 37 cycles into each frame, as after a replay of staged rows
unit-mapdem-map-pass-delay: $(MAPDEM_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=map +pass_delay=37

unit-mapdem-dem: $(MAPDEM_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=dem

unit-mapdem-dem-random: $(MAPDEM_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=dem $(call SIM_RANDOM_INIT,23)

# Frames of 12 cycles, so reports pass the age limit and charges pass 2^32 words
unit-mapdem-report-age: $(MAPDEM_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=report_age

unit-mapdem-dem-macros: $(MAPDEM_MACRO_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=dem

unit-mapdem-report-age-macros: $(MAPDEM_MACRO_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=report_age
