UNIT_TESTS += unit-csr unit-csr-random-init
CSR_BUILD := $(BUILD)/unit-csr

$(CSR_BUILD)/Vtb: dv/unit/csr/tb_csr.cpp rtl/csr/ask_csr.sv rtl/pkg/ask_pkg.sv rtl/check/ask_csr_check.sv
	mkdir -p $(BUILD)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(CSR_BUILD) -o Vtb --top-module ask_csr \
		rtl/pkg/ask_pkg.sv rtl/csr/ask_csr.sv rtl/check/ask_csr_check.sv dv/unit/csr/tb_csr.cpp \
		-CFLAGS -std=c++17 >$(CSR_BUILD).log 2>&1 || (cat $(CSR_BUILD).log; false)

unit-csr: $(CSR_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $<

unit-csr-random-init: $(CSR_BUILD)/Vtb
	dv/run_test.sh $(RESULTS) $@ $< $(call SIM_RANDOM_INIT,11)
