# UNITS
# Every unit of ask_top is laid out whole at the layout size of rtl/ask_layout.f,
# with the parameters that ask_top passes it at that size. The list is in order
# of cells after synthesis, largest first, because make starts the layouts in
# this order and with several side by side the longest ones must not start last.
PNR_UNITS := tl dba qm map sch dem pol stat buf csr ing cls tl_timer

PNR_PARAMS_tl := PORT=0 ALLOCS_PER_PORT=256
PNR_PARAMS_dba := NUM_PORTS=1 ALLOCS_PER_PORT=256
PNR_PARAMS_qm := NUM_CELLS=1024
PNR_PARAMS_map := NUM_PORTS=1 ALLOCS_PER_PORT=256
PNR_PARAMS_sch :=
PNR_PARAMS_dem := NUM_PORTS=1 ALLOCS_PER_PORT=256
PNR_PARAMS_pol := NUM_POLICERS=512 NUM_AGGREGATES=128
PNR_PARAMS_stat := NUM_PORTS=1 ALLOCS_PER_PORT=256
PNR_PARAMS_buf := NUM_PORTS=1 NUM_CELLS=1024
PNR_PARAMS_csr := NUM_PORTS=1 ALLOCS_PER_PORT=256 NUM_POLICERS=512 NUM_CELLS=1024
PNR_PARAMS_ing := PORT=0
PNR_PARAMS_cls := NUM_PORTS=1 NUM_POLICERS=512
PNR_PARAMS_tl_timer :=

# PARTS
# The submodules of the timeline, the allocation engine and the queue manager
# can still be laid out alone (make pnr-<part>), which is quicker while one of
# them changes. make pnr leaves them out, because their blocks are laid out
# whole and a part's own ports carry a guessed budget where the block times
# the real paths between its submodules.
PNR_PARTS := tl_timeline tl_delim tl_terminal dba_grant dba_tally dba_share dba_cut dba_place \
  qm_adm qm_list

PNR_PARAMS_tl_timeline :=
PNR_PARAMS_tl_delim :=
PNR_PARAMS_tl_terminal := PORT=0
PNR_PARAMS_dba_grant := ALLOCS_PER_PORT=256 NUM_TERMS=128
PNR_PARAMS_dba_tally := NUM_PORTS=1 NUM_TERMS=128
PNR_PARAMS_dba_share := NUM_PORTS=1 ALLOCS_PER_PORT=256 NUM_TERMS=128
PNR_PARAMS_dba_cut := NUM_TERMS=128 MAX_FRAMES_LEFT=64
PNR_PARAMS_dba_place := NUM_PORTS=1 ALLOCS_PER_PORT=256 NUM_TERMS=128
PNR_PARAMS_qm_adm := NUM_CELLS=1024
PNR_PARAMS_qm_list := NUM_CELLS=1024

# TOP
# make pnr lays out the whole layout build after the units, with the parameters
# of its file list and the constraints of synthesis.
PNR_TOP := top
PNR_PARAMS_top = $(patsubst -G%,%,$(filter -G%,$(shell cat $(LAYOUT_F))))
PNR_SDC_top := syn/ask_top.sdc
