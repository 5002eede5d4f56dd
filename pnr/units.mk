# UNITS
# Each unit is laid out on its own at the layout size of rtl/ask_layout.f. The
# parameters are those that ask_top passes to the unit at that size.
PNR_UNITS := tl_timer sch ing tl stat csr cls qm pol dem map dba buf

PNR_PARAMS_tl_timer :=
PNR_PARAMS_sch :=
PNR_PARAMS_ing := PORT=0
PNR_PARAMS_tl := PORT=0 ALLOCS_PER_PORT=256
PNR_PARAMS_stat := NUM_PORTS=1 ALLOCS_PER_PORT=256
PNR_PARAMS_csr := NUM_PORTS=1 ALLOCS_PER_PORT=256 NUM_POLICERS=512 NUM_CELLS=1024
PNR_PARAMS_cls := NUM_PORTS=1 NUM_POLICERS=512
PNR_PARAMS_qm := NUM_CELLS=1024
PNR_PARAMS_pol := NUM_POLICERS=512
PNR_PARAMS_dem := NUM_PORTS=1 ALLOCS_PER_PORT=256
PNR_PARAMS_map := NUM_PORTS=1 ALLOCS_PER_PORT=256
PNR_PARAMS_dba := NUM_PORTS=1 ALLOCS_PER_PORT=256
PNR_PARAMS_buf := NUM_PORTS=1 NUM_CELLS=1024
