rtl/check/ask_csr_check.sv
