rtl/check/ask_csr_check.sv
rtl/check/ask_tl_timer_check.sv
rtl/check/ask_dba_check.sv
rtl/check/ask_dba_cut_check.sv
rtl/check/ask_buf_check.sv
rtl/check/ask_cls_check.sv
rtl/check/ask_pol_check.sv
rtl/check/ask_ing_check.sv
rtl/check/ask_map_check.sv
rtl/check/ask_dem_check.sv
rtl/check/ask_qm_check.sv
rtl/check/ask_sch_check.sv
rtl/check/ask_tl_check.sv
rtl/check/ask_stat_check.sv
rtl/check/ask_stat_grant_check.sv
