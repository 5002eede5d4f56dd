UNIT_TESTS += unit-buf-traffic unit-buf-traffic-random-init unit-buf-exhaust unit-buf-reclaim-rate \
	unit-buf-read-rate unit-buf-small-traffic unit-buf-small-exhaust unit-buf-small-random-init \
	unit-buf-reclaim-backlog unit-buf-small-reclaim-backlog unit-buf-macro-traffic \
	unit-buf-macro-backlog unit-buf-small-macro-traffic

BUF_BUILD := $(BUILD)/unit-buf
BUF_SMALL_BUILD := $(BUILD)/unit-buf-small
BUF_SOURCES := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/ram/ask_ram_2p.sv \
	rtl/buf/ask_buf_arb.sv rtl/buf/ask_buf_fifo.sv rtl/buf/ask_buf_free.sv rtl/buf/ask_buf_alloc.sv \
	rtl/buf/ask_buf_reclaim.sv rtl/buf/ask_buf_reader.sv rtl/buf/ask_buf.sv rtl/check/ask_buf_check.sv

# The macro builds read the RAMs as synthesis maps them, packed lanes included, with the macro
# models behind the wrappers.
BUF_MACRO_BUILD := $(BUILD)/unit-buf-macro
BUF_SMALL_MACRO_BUILD := $(BUILD)/unit-buf-small-macro
BUF_MACRO_SOURCES := $(BUF_SOURCES) rtl/ram/macros/fakeram7_256x256.sv rtl/ram/macros/fakeregfile_128x64.sv

$(BUF_BUILD)/Vtb: dv/unit/buf/tb_buf.cpp $(BUF_SOURCES)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(BUF_BUILD) -o Vtb --top-module ask_buf \
		$(BUF_SOURCES) dv/unit/buf/tb_buf.cpp

$(BUF_SMALL_BUILD)/Vtb: dv/unit/buf/tb_buf.cpp $(BUF_SOURCES)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(BUF_SMALL_BUILD) -o Vtb --top-module ask_buf \
		-GNUM_PORTS=1 -GNUM_CELLS=1024 -CFLAGS "-DTB_NUM_PORTS=1 -DTB_NUM_CELLS=1024" \
		$(BUF_SOURCES) dv/unit/buf/tb_buf.cpp

$(BUF_MACRO_BUILD)/Vtb: dv/unit/buf/tb_buf.cpp $(BUF_MACRO_SOURCES)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(BUF_MACRO_BUILD) -o Vtb --top-module ask_buf -DSYNTHESIS \
		$(BUF_MACRO_SOURCES) dv/unit/buf/tb_buf.cpp

$(BUF_SMALL_MACRO_BUILD)/Vtb: dv/unit/buf/tb_buf.cpp $(BUF_MACRO_SOURCES)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(BUF_SMALL_MACRO_BUILD) -o Vtb --top-module ask_buf -DSYNTHESIS \
		-GNUM_PORTS=1 -GNUM_CELLS=1024 -CFLAGS "-DTB_NUM_PORTS=1 -DTB_NUM_CELLS=1024" \
		$(BUF_MACRO_SOURCES) dv/unit/buf/tb_buf.cpp

unit-buf-traffic: $(BUF_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=traffic +seed=1

unit-buf-traffic-random-init: $(BUF_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=traffic +seed=2 $(call SIM_RANDOM_INIT,17)

unit-buf-exhaust: $(BUF_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=exhaust +seed=3

unit-buf-reclaim-rate: $(BUF_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=reclaim_rate +seed=4

unit-buf-read-rate: $(BUF_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=read_rate +seed=5

unit-buf-reclaim-backlog: $(BUF_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=reclaim_backlog +seed=9

unit-buf-small-traffic: $(BUF_SMALL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=traffic +seed=6

unit-buf-small-exhaust: $(BUF_SMALL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=exhaust +seed=7

unit-buf-small-random-init: $(BUF_SMALL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=traffic +seed=8 $(call SIM_RANDOM_INIT,29)

unit-buf-small-reclaim-backlog: $(BUF_SMALL_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=reclaim_backlog +seed=10

unit-buf-macro-traffic: $(BUF_MACRO_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=traffic +seed=11

unit-buf-macro-backlog: $(BUF_MACRO_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=reclaim_backlog +seed=12

unit-buf-small-macro-traffic: $(BUF_SMALL_MACRO_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=traffic +seed=13
