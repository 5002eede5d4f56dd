UNIT_TESTS += unit-qmsch-random unit-qmsch-random-init unit-qmsch-hazard unit-qmsch-drr
UNIT_TESTS += unit-qmsch-throughput unit-qmsch-line-rate unit-qmsch-tables unit-qmsch-reset
QMSCH_BUILD := $(BUILD)/unit-qmsch
QMSCH_RTL := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/ram/ask_ram_2p.sv \
	rtl/qm/ask_qm_adm.sv rtl/qm/ask_qm_list.sv rtl/qm/ask_qm.sv \
	rtl/sch/ask_sch_drr.sv rtl/sch/ask_sch_tx.sv rtl/sch/ask_sch.sv \
	rtl/check/ask_qm_check.sv rtl/check/ask_sch_check.sv dv/unit/qmsch/tb_qmsch.sv

$(QMSCH_BUILD)/Vtb: dv/unit/qmsch/tb_qmsch.cpp $(QMSCH_RTL)
	mkdir -p $(QMSCH_BUILD)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(QMSCH_BUILD) -o Vtb --top-module tb_qmsch \
		$(QMSCH_RTL) dv/unit/qmsch/tb_qmsch.cpp \
		-CFLAGS -std=c++17 >$(QMSCH_BUILD).log 2>&1 || (cat $(QMSCH_BUILD).log; false)

unit-qmsch-random: $(QMSCH_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=random +seed=3 +cycles=80000

unit-qmsch-random-init: $(QMSCH_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=random +seed=17 $(call SIM_RANDOM_INIT,23)

unit-qmsch-throughput: $(QMSCH_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=throughput +seed=5

unit-qmsch-hazard: $(QMSCH_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=hazard +seed=13 +cycles=60000

unit-qmsch-line-rate: $(QMSCH_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=line-rate +seed=5

unit-qmsch-drr: $(QMSCH_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=drr +seed=7

unit-qmsch-tables: $(QMSCH_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=tables +seed=9 $(call SIM_RANDOM_INIT,29)

unit-qmsch-reset: $(QMSCH_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=reset +seed=11
