UNIT_TESTS += unit-bufqm-traffic unit-bufqm-random-init unit-bufqm-small-traffic unit-bufqm-small-random-init unit-bufqm-reclaim-burst \
	unit-bufqm-line-rate-sweep unit-bufqm-line-rate-mix unit-bufqm-line-rate-jumbo unit-bufqm-line-rate-mac

BUFQM_BUILD := $(BUILD)/unit-bufqm
BUFQM_RTL := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/ram/ask_ram_2p.sv \
	rtl/buf/ask_buf_arb.sv rtl/buf/ask_buf_fifo.sv rtl/buf/ask_buf_free.sv rtl/buf/ask_buf_alloc.sv \
	rtl/buf/ask_buf_reclaim.sv rtl/buf/ask_buf_reader.sv rtl/buf/ask_buf.sv \
	rtl/qm/ask_qm_adm.sv rtl/qm/ask_qm_list.sv rtl/qm/ask_qm.sv \
	rtl/sch/ask_sch_drr.sv rtl/sch/ask_sch_tx.sv rtl/sch/ask_sch.sv \
	rtl/check/ask_buf_check.sv rtl/check/ask_qm_check.sv rtl/check/ask_sch_check.sv \
	dv/unit/bufqm/tb_bufqm.sv

$(BUFQM_BUILD)/full/Vtb: dv/unit/bufqm/tb_bufqm.cpp $(BUFQM_RTL)
	mkdir -p $(BUFQM_BUILD)/full
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(BUFQM_BUILD)/full -o Vtb --top-module tb_bufqm \
		$(BUFQM_RTL) dv/unit/bufqm/tb_bufqm.cpp \
		-CFLAGS -std=c++17 >$(BUFQM_BUILD)/full.log 2>&1 || (cat $(BUFQM_BUILD)/full.log; false)

$(BUFQM_BUILD)/small/Vtb: dv/unit/bufqm/tb_bufqm.cpp $(BUFQM_RTL)
	mkdir -p $(BUFQM_BUILD)/small
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(BUFQM_BUILD)/small -o Vtb --top-module tb_bufqm \
		-GNUM_PORTS=1 -GNUM_CELLS=1024 $(BUFQM_RTL) dv/unit/bufqm/tb_bufqm.cpp \
		-CFLAGS "-std=c++17 -DTB_NUM_PORTS=1 -DTB_NUM_CELLS=1024" \
		>$(BUFQM_BUILD)/small.log 2>&1 || (cat $(BUFQM_BUILD)/small.log; false)

unit-bufqm-traffic: $(BUFQM_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=traffic +seed=1 +cycles=120000

unit-bufqm-random-init: $(BUFQM_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=traffic +seed=2 +cycles=80000 $(call SIM_RANDOM_INIT,31)

unit-bufqm-small-traffic: $(BUFQM_BUILD)/small/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=traffic +seed=3 +cycles=120000

unit-bufqm-small-random-init: $(BUFQM_BUILD)/small/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=traffic +seed=4 +cycles=80000 $(call SIM_RANDOM_INIT,37)

unit-bufqm-reclaim-burst: $(BUFQM_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=reclaim-burst +seed=5 +cycles=20000

unit-bufqm-line-rate-sweep: $(BUFQM_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=line-rate +lengths=sweep +seed=6 +cycles=80400

unit-bufqm-line-rate-mix: $(BUFQM_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=line-rate +lengths=mix +seed=7 +cycles=150000

unit-bufqm-line-rate-jumbo: $(BUFQM_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=line-rate +lengths=jumbo +seed=8 +cycles=60000

unit-bufqm-line-rate-mac: $(BUFQM_BUILD)/full/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=line-rate +lengths=mix +ready=mac +seed=9 +cycles=100000
