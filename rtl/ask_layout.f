rtl/pkg/ask_pkg.sv
rtl/ram/ask_ram_1p.sv
rtl/ram/ask_ram_2p.sv
rtl/tl/ask_tl_timer.sv
rtl/ing/ask_ing_stage.sv
rtl/ing/ask_ing_member.sv
rtl/ing/ask_ing.sv
rtl/cls/ask_cls.sv
rtl/pol/ask_pol_mul.sv
rtl/pol/ask_pol_lane.sv
rtl/pol/ask_pol.sv
rtl/buf/ask_buf_arb.sv
rtl/buf/ask_buf_fifo.sv
rtl/buf/ask_buf_free.sv
rtl/buf/ask_buf_alloc.sv
rtl/buf/ask_buf_reclaim.sv
rtl/buf/ask_buf_reader.sv
rtl/buf/ask_buf.sv
rtl/qm/ask_qm_adm.sv
rtl/qm/ask_qm_list.sv
rtl/qm/ask_qm.sv
rtl/sch/ask_sch_drr.sv
rtl/sch/ask_sch_tx.sv
rtl/sch/ask_sch.sv
rtl/dem/ask_dem_estimate.sv
rtl/dem/ask_dem_bank.sv
rtl/dem/ask_dem.sv
rtl/map/ask_map_scale.sv
rtl/map/ask_map.sv
rtl/dba/ask_dba_cut.sv
rtl/dba/ask_dba_place.sv
rtl/dba/ask_dba_tally.sv
rtl/dba/ask_dba_grant.sv
rtl/dba/ask_dba_divide.sv
rtl/dba/ask_dba_fill.sv
rtl/dba/ask_dba_share.sv
rtl/dba/ask_dba.sv
rtl/tl/ask_tl_next.sv
rtl/tl/ask_tl_step.sv
rtl/tl/ask_tl_timeline.sv
rtl/tl/ask_tl_delim.sv
rtl/tl/ask_tl_terminal.sv
rtl/tl/ask_tl.sv
rtl/stat/ask_stat_bank.sv
rtl/stat/ask_stat_grant.sv
rtl/stat/ask_stat.sv
rtl/csr/ask_csr_commit.sv
rtl/csr/ask_csr_ports.sv
rtl/csr/ask_csr_table.sv
rtl/csr/ask_csr.sv
rtl/top/ask_top.sv
-GNUM_PORTS=1
-GALLOCS_PER_PORT=256
-GNUM_POLICERS=512
-GNUM_CELLS=1024
