UNIT_TESTS += unit-csr unit-csr-random-init unit-csr-commit unit-csr-commit-random-init
CSR_BUILD := $(BUILD)/unit-csr
CSR_SOURCES := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/csr/ask_csr_commit.sv rtl/csr/ask_csr_ports.sv \
	rtl/csr/ask_csr_table.sv rtl/csr/ask_csr.sv rtl/check/ask_csr_check.sv

$(CSR_BUILD)/Vtb: dv/unit/csr/tb_csr.cpp $(CSR_SOURCES)
	mkdir -p $(BUILD)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(CSR_BUILD) -o Vtb --top-module ask_csr \
		$(CSR_SOURCES) dv/unit/csr/tb_csr.cpp \
		-CFLAGS -std=c++17 >$(CSR_BUILD).log 2>&1 || (cat $(CSR_BUILD).log; false)

unit-csr: $(CSR_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $<

unit-csr-random-init: $(CSR_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< $(call SIM_RANDOM_INIT,11)

unit-csr-commit: $(CSR_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=commit

unit-csr-commit-random-init: $(CSR_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< +test=commit $(call SIM_RANDOM_INIT,29)
