# Formal proofs at small sizes and the simulation runs of their concurrent twins.

FORMAL_BUILD := $(BUILD)/formal
FORMAL_RESULTS := $(FORMAL_BUILD)/results
# The two longest proofs go first.
FORMAL_PROOFS := formal-grant-map formal-grant-map-share formal-grant-map-cut formal-grant-map-cut-cover \
	formal-grant-map-sweep formal-grant-map-sweep-cover formal-grant-map-fill formal-grant-map-fill-cover \
	formal-grant-map-place formal-grant-map-place-cover formal-grant-map-divide formal-grant-map-divide-cover \
	formal-grant-map-share-cover formal-grant-map-engine formal-grant-map-engine-cover formal-cells
FORMAL_TWINS := formal-grant-map-twin formal-grant-map-twin-verilator formal-grant-map-place-twin \
	formal-grant-map-place-twin-verilator formal-grant-map-share-twin formal-grant-map-share-twin-verilator \
	formal-grant-map-engine-twin formal-grant-map-engine-twin-verilator formal-cells-twin
TWIN_VERILATE := verilator

FORMAL_MAP_RTL := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/ram/ask_ram_2p.sv rtl/dba/ask_dba_cut.sv \
	rtl/dba/ask_dba_place.sv rtl/dba/ask_dba_tally.sv rtl/dba/ask_dba_grant.sv \
	rtl/dba/ask_dba_divide.sv rtl/dba/ask_dba_share.sv rtl/dba/ask_dba_fill.sv rtl/dba/ask_dba.sv
FORMAL_MAP_LEMMAS := formal/grant_map/ask_grant_cut_spec.sv formal/grant_map/ask_grant_cut_total.sv formal/grant_map/ask_grant_cut_books.sv \
	formal/grant_map/ask_grant_sweep_books.sv formal/grant_map/ask_grant_fill_books.sv \
	formal/grant_map/ask_grant_divide_books.sv formal/grant_map/ask_grant_share_tally.sv
FORMAL_MAP_TWIN_SRC := $(FORMAL_MAP_RTL) rtl/check/ask_dba_check.sv $(FORMAL_MAP_LEMMAS) formal/grant_map/ask_grant_map_proof.sv \
	formal/twins/ask_grant_map_proof_check.sv formal/twins/tb_grant_map.cpp
FORMAL_PLACE_TWIN_SRC := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/ram/ask_ram_2p.sv rtl/dba/ask_dba_place.sv \
	formal/grant_map/ask_grant_place_proof.sv formal/twins/ask_grant_place_proof_check.sv \
	formal/twins/tb_grant_place.cpp
FORMAL_SHARE_TWIN_SRC := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv rtl/ram/ask_ram_2p.sv rtl/dba/ask_dba_divide.sv \
	rtl/dba/ask_dba_fill.sv rtl/dba/ask_dba_share.sv formal/grant_map/ask_grant_divide_books.sv \
	formal/grant_map/ask_grant_fill_books.sv formal/grant_map/ask_grant_share_tally.sv \
	formal/grant_map/ask_grant_share_proof.sv formal/twins/ask_grant_share_proof_check.sv \
	formal/twins/tb_grant_share.cpp
# The engine proof reads stand-ins of the cut, the guaranteed sweep, the share and placement in
# place of their RTL files.
FORMAL_ENGINE_STAND_INS := formal/grant_map/engine/ask_dba_cut.sv formal/grant_map/engine/ask_dba_grant.sv \
	formal/grant_map/engine/ask_dba_share.sv formal/grant_map/engine/ask_dba_place.sv
FORMAL_ENGINE_TWIN_SRC := rtl/pkg/ask_pkg.sv rtl/ram/ask_ram_1p.sv $(FORMAL_ENGINE_STAND_INS) rtl/dba/ask_dba_tally.sv \
	rtl/dba/ask_dba.sv formal/grant_map/ask_grant_share_tally.sv formal/grant_map/ask_grant_engine_proof.sv \
	formal/twins/ask_grant_engine_proof_check.sv formal/twins/tb_grant_engine.cpp
FORMAL_CELLS_PKG := build/formal/cells_pkg/ask_pkg.sv
FORMAL_CELLS_RTL := rtl/ram/ask_ram_1p.sv rtl/ram/ask_ram_2p.sv \
	rtl/buf/ask_buf_arb.sv rtl/buf/ask_buf_fifo.sv rtl/buf/ask_buf_free.sv rtl/buf/ask_buf_alloc.sv \
	rtl/buf/ask_buf_reclaim.sv rtl/buf/ask_buf_reader.sv rtl/buf/ask_buf.sv rtl/qm/ask_qm_list.sv
FORMAL_PROOFS += formal-cells-prove formal-cells-cover
FORMAL_TWINS += formal-cells-twin-verilator

.PHONY: formal formal-run $(FORMAL_PROOFS) $(FORMAL_TWINS)

formal:
	rm -rf $(FORMAL_RESULTS)
	-$(MAKE) -k -j$(JOBS) formal-run
	dv/summary.sh $(FORMAL_RESULTS) dv/known_failures.txt $(FORMAL_PROOFS) $(FORMAL_TWINS) \
		>$(FORMAL_BUILD)/summary.txt; status=$$?; sed 's/^tests:/formal:/' $(FORMAL_BUILD)/summary.txt; \
		exit $$status

formal-run: $(FORMAL_PROOFS) $(FORMAL_TWINS)

# Cell indices, counts, lengths and queue numbers are package constants, so the cell proof reads a
# copy cut down to four cells and two queues.
$(FORMAL_CELLS_PKG): rtl/pkg/ask_pkg.sv
	mkdir -p $(dir $@)
	sed -e 's/ CELL_W = 13;/ CELL_W = 2;/' -e 's/ CELL_COUNT_W = 8;/ CELL_COUNT_W = 3;/' \
		-e 's/ LEN_W = 14;/ LEN_W = 10;/' -e 's/ NUM_QUEUES = 256;/ NUM_QUEUES = 2;/' \
		-e 's/ QUEUE_W = 8;/ QUEUE_W = 1;/' $< >$@.tmp
	test $$(grep -c -e ' CELL_W = 2;' -e ' CELL_COUNT_W = 3;' -e ' LEN_W = 10;' \
		-e ' NUM_QUEUES = 2;' -e ' QUEUE_W = 1;' $@.tmp) -eq 5
	mv $@.tmp $@

# PROOFS
formal-grant-map:
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/grant_map/grant_map.sby bmc $(FORMAL_BUILD)/grant_map

# Lemmas of the room, each on its unit alone, by k-induction
formal-grant-map-cut:
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/grant_map/grant_cut.sby prove $(FORMAL_BUILD)/grant_cut

formal-grant-map-cut-cover:
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/grant_map/grant_cut.sby cover $(FORMAL_BUILD)/grant_cut_cover

formal-grant-map-sweep:
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/grant_map/grant_sweep.sby prove $(FORMAL_BUILD)/grant_sweep

formal-grant-map-sweep-cover:
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/grant_map/grant_sweep.sby cover $(FORMAL_BUILD)/grant_sweep_cover

formal-grant-map-fill:
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/grant_map/grant_fill.sby prove $(FORMAL_BUILD)/grant_fill

formal-grant-map-fill-cover:
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/grant_map/grant_fill.sby cover $(FORMAL_BUILD)/grant_fill_cover

# The class steps of the share, with the divider proved on its own
formal-grant-map-divide:
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/grant_map/grant_divide.sby prove $(FORMAL_BUILD)/grant_divide

formal-grant-map-divide-cover:
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/grant_map/grant_divide.sby cover $(FORMAL_BUILD)/grant_divide_cover

# The share's induction takes 260 to 300 s alone and up to twice that beside other jobs on a
# busy machine, so its limit is longer than the others'.
formal-grant-map-share: export FORMAL_TIMEOUT = 1200
formal-grant-map-share:
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/grant_map/grant_share.sby prove $(FORMAL_BUILD)/grant_share

formal-grant-map-share-cover:
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/grant_map/grant_share.sby cover $(FORMAL_BUILD)/grant_share_cover

# The engine's own logic, with the units above as stand-ins that keep only what their proofs show
formal-grant-map-engine:
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/grant_map/grant_engine.sby prove $(FORMAL_BUILD)/grant_engine

formal-grant-map-engine-cover:
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/grant_map/grant_engine.sby cover $(FORMAL_BUILD)/grant_engine_cover

formal-grant-map-place:
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/grant_map/grant_place.sby prove $(FORMAL_BUILD)/grant_place

formal-grant-map-place-cover:
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/grant_map/grant_place.sby cover $(FORMAL_BUILD)/grant_place_cover

formal-cells: $(FORMAL_CELLS_PKG)
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/cells/cells.sby bmc $(FORMAL_BUILD)/cells

formal-cells-prove: $(FORMAL_CELLS_PKG)
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/cells/cells.sby prove $(FORMAL_BUILD)/cells_prove

formal-cells-cover: $(FORMAL_CELLS_PKG)
	formal/run_proof.sh $(FORMAL_RESULTS) $@ formal/cells/cells.sby cover $(FORMAL_BUILD)/cells_cover

# TWINS IN SIMULATION
FORMAL_TWIN_HEADER := formal/twins/twin_bench.h

# Each map twin is built by the simulator and again by plain Verilator.
$(FORMAL_BUILD)/grant_map_twin/Vtb: $(FORMAL_MAP_TWIN_SRC) $(FORMAL_TWIN_HEADER)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(dir $@) -o Vtb --top-module ask_grant_map_proof $(FORMAL_MAP_TWIN_SRC)

$(FORMAL_BUILD)/grant_map_twin_verilator/Vtb: $(FORMAL_MAP_TWIN_SRC) $(FORMAL_TWIN_HEADER)
	$(TWIN_VERILATE) $(SIM_FLAGS) -Mdir $(dir $@) -o Vtb --top-module ask_grant_map_proof $(FORMAL_MAP_TWIN_SRC)

$(FORMAL_BUILD)/grant_place_twin/Vtb: $(FORMAL_PLACE_TWIN_SRC) $(FORMAL_TWIN_HEADER)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(dir $@) -o Vtb --top-module ask_grant_place_proof $(FORMAL_PLACE_TWIN_SRC)

$(FORMAL_BUILD)/grant_place_twin_verilator/Vtb: $(FORMAL_PLACE_TWIN_SRC) $(FORMAL_TWIN_HEADER)
	$(TWIN_VERILATE) $(SIM_FLAGS) -Mdir $(dir $@) -o Vtb --top-module ask_grant_place_proof $(FORMAL_PLACE_TWIN_SRC)

$(FORMAL_BUILD)/grant_share_twin/Vtb: $(FORMAL_SHARE_TWIN_SRC) $(FORMAL_TWIN_HEADER)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(dir $@) -o Vtb --top-module ask_grant_share_proof $(FORMAL_SHARE_TWIN_SRC)

$(FORMAL_BUILD)/grant_share_twin_verilator/Vtb: $(FORMAL_SHARE_TWIN_SRC) $(FORMAL_TWIN_HEADER)
	$(TWIN_VERILATE) $(SIM_FLAGS) -Mdir $(dir $@) -o Vtb --top-module ask_grant_share_proof $(FORMAL_SHARE_TWIN_SRC)

$(FORMAL_BUILD)/grant_engine_twin/Vtb: $(FORMAL_ENGINE_TWIN_SRC) $(FORMAL_TWIN_HEADER)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(dir $@) -o Vtb --top-module ask_grant_engine_proof $(FORMAL_ENGINE_TWIN_SRC)

$(FORMAL_BUILD)/grant_engine_twin_verilator/Vtb: $(FORMAL_ENGINE_TWIN_SRC) $(FORMAL_TWIN_HEADER)
	$(TWIN_VERILATE) $(SIM_FLAGS) -Mdir $(dir $@) -o Vtb --top-module ask_grant_engine_proof $(FORMAL_ENGINE_TWIN_SRC)

FORMAL_CELLS_TWIN_SRC := formal/twins/tb_cells.cpp formal/twins/ask_cells_proof_check.sv \
	formal/cells/ask_cells_proof.sv $(FORMAL_CELLS_PKG) $(FORMAL_CELLS_RTL) rtl/check/ask_buf_check.sv
FORMAL_CELLS_TWIN_FILES := $(FORMAL_CELLS_PKG) $(FORMAL_CELLS_RTL) rtl/check/ask_buf_check.sv \
	formal/cells/ask_cells_proof.sv formal/twins/ask_cells_proof_check.sv formal/twins/tb_cells.cpp

$(FORMAL_BUILD)/cells_twin/Vtb: $(FORMAL_CELLS_TWIN_SRC) $(FORMAL_TWIN_HEADER)
	$(SIM_VERILATE) $(SIM_FLAGS) -Mdir $(dir $@) -o Vtb --top-module ask_cells_proof \
		$(FORMAL_CELLS_TWIN_FILES)

$(FORMAL_BUILD)/cells_twin_verilator/Vtb: $(FORMAL_CELLS_TWIN_SRC) $(FORMAL_TWIN_HEADER)
	$(TWIN_VERILATE) $(SIM_FLAGS) -Mdir $(dir $@) -o Vtb --top-module ask_cells_proof \
		$(FORMAL_CELLS_TWIN_FILES)

formal-grant-map-twin: $(FORMAL_BUILD)/grant_map_twin/Vtb
	dv/run_test.sh $(FORMAL_RESULTS) $@ $< +seed=1 +cycles=4000000

formal-grant-map-twin-verilator: $(FORMAL_BUILD)/grant_map_twin_verilator/Vtb
	dv/run_test.sh $(FORMAL_RESULTS) $@ $< +seed=2 +cycles=4000000

formal-grant-map-place-twin: $(FORMAL_BUILD)/grant_place_twin/Vtb
	dv/run_test.sh $(FORMAL_RESULTS) $@ $< +seed=1 +cycles=4000000

formal-grant-map-place-twin-verilator: $(FORMAL_BUILD)/grant_place_twin_verilator/Vtb
	dv/run_test.sh $(FORMAL_RESULTS) $@ $< +seed=2 +cycles=4000000

formal-grant-map-share-twin: $(FORMAL_BUILD)/grant_share_twin/Vtb
	dv/run_test.sh $(FORMAL_RESULTS) $@ $< +seed=1 +cycles=2000000

formal-grant-map-share-twin-verilator: $(FORMAL_BUILD)/grant_share_twin_verilator/Vtb
	dv/run_test.sh $(FORMAL_RESULTS) $@ $< +seed=2 +cycles=2000000

formal-grant-map-engine-twin: $(FORMAL_BUILD)/grant_engine_twin/Vtb
	dv/run_test.sh $(FORMAL_RESULTS) $@ $< +seed=1 +cycles=2000000

formal-grant-map-engine-twin-verilator: $(FORMAL_BUILD)/grant_engine_twin_verilator/Vtb
	dv/run_test.sh $(FORMAL_RESULTS) $@ $< +seed=2 +cycles=2000000

formal-cells-twin: $(FORMAL_BUILD)/cells_twin/Vtb
	dv/run_test.sh $(FORMAL_RESULTS) $@ $< +seed=1 +cycles=1000000

formal-cells-twin-verilator: $(FORMAL_BUILD)/cells_twin_verilator/Vtb
	dv/run_test.sh $(FORMAL_RESULTS) $@ $< +seed=2 +cycles=1000000
