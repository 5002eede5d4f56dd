`verilator_config
// The package holds every shared constant, and each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ask_pkg.sv"

// Checkers sample rst_n synchronously in their disable conditions, while the design uses it as an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/top/ask_top.sv" -match "*rst_n*"

// The statistics take the VID, length and drop flag of the classifier's descriptor and the ID and words of each charge.
lint_off -rule UNUSEDSIGNAL -file "*rtl/stat/ask_stat.sv" -match "*cls_stat_desc*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stat/ask_stat.sv" -match "*tl_stat_charge*"

// The ingress checker reads a few fields of each descriptor, report and configuration struct it takes.
lint_off -rule UNUSEDSIGNAL -file "*rtl/check/ask_ing_check.sv" -match "*csr_ing_regs*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/check/ask_ing_check.sv" -match "*framer_ing_word*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/check/ask_ing_check.sv" -match "*ing_cls_desc*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/check/ask_ing_check.sv" -match "*ing_buf_reclaim*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/check/ask_ing_check.sv" -match "*ing_dem_report*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/check/ask_ing_check.sv" -match "*ing_dem_used*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/check/ask_ing_check.sv" -match "*ing_tl_delim*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/check/ask_ing_check.sv" -match "*ing_csr_event*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/check/ask_ing_check.sv" -match "*csr_ing_cfg_req*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/check/ask_ing_check.sv" -match "*ing_csr_cfg_rsp*"
