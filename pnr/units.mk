# UNITS
# Each unit is laid out on its own at the layout size of rtl/ask_layout.f, with
# the parameters that its parent passes at that size. The timeline, the
# allocation engine and the queue manager are each past 40,000 cells and no
# parameter brings them below it, so their submodules are laid out instead.
# The order is by size, smallest first.
PNR_UNITS := tl_timer cls dba_grant dba_tally ing csr buf tl_timeline stat tl_terminal pol qm_adm \
  dba_share dba_cut dba_place sch tl_delim qm_list dem map

PNR_PARAMS_tl_timer :=
PNR_PARAMS_cls := NUM_PORTS=1 NUM_POLICERS=512
PNR_PARAMS_dba_grant := ALLOCS_PER_PORT=256 NUM_TERMS=128
PNR_PARAMS_dba_tally := NUM_PORTS=1 NUM_TERMS=128
PNR_PARAMS_ing := PORT=0
PNR_PARAMS_csr := NUM_PORTS=1 ALLOCS_PER_PORT=256 NUM_POLICERS=512 NUM_CELLS=1024
PNR_PARAMS_buf := NUM_PORTS=1 NUM_CELLS=1024
PNR_PARAMS_stat := NUM_PORTS=1 ALLOCS_PER_PORT=256
PNR_PARAMS_tl_timeline :=
PNR_PARAMS_pol := NUM_POLICERS=512
PNR_PARAMS_tl_terminal := PORT=0
PNR_PARAMS_qm_adm := NUM_CELLS=1024
PNR_PARAMS_dba_share := NUM_PORTS=1 ALLOCS_PER_PORT=256 NUM_TERMS=128
PNR_PARAMS_dba_cut := NUM_TERMS=128 MAX_FRAMES_LEFT=64
PNR_PARAMS_dba_place := NUM_PORTS=1 ALLOCS_PER_PORT=256 NUM_TERMS=128
PNR_PARAMS_sch :=
PNR_PARAMS_tl_delim :=
PNR_PARAMS_qm_list := NUM_CELLS=1024
PNR_PARAMS_dem := NUM_PORTS=1 ALLOCS_PER_PORT=256
PNR_PARAMS_map := NUM_PORTS=1 ALLOCS_PER_PORT=256

# The whole units that are split above, synthesized only for their size.
PNR_SPLIT_UNITS := tl dba qm
PNR_PARAMS_tl := PORT=0 ALLOCS_PER_PORT=256
PNR_PARAMS_dba := NUM_PORTS=1 ALLOCS_PER_PORT=256
PNR_PARAMS_qm := NUM_CELLS=1024
