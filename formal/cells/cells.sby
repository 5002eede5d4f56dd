[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 19
cover: mode cover
cover: depth 40
multiclock off

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D INDUCTION ask_pkg.sv ask_ram_1p.sv ask_ram_2p.sv fakeram7_256x32.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeregfile_128x64.sv ask_buf_arb.sv ask_buf_fifo.sv ask_buf_free.sv ask_buf_alloc.sv ask_buf_reclaim.sv ask_buf_reader.sv ask_buf.sv ask_qm_list.sv ask_cells_proof.sv --top ask_cells_proof
bmc: read_slang -D FORMAL ask_pkg.sv ask_ram_1p.sv ask_ram_2p.sv fakeram7_256x32.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeregfile_128x64.sv ask_buf_arb.sv ask_buf_fifo.sv ask_buf_free.sv ask_buf_alloc.sv ask_buf_reclaim.sv ask_buf_reader.sv ask_buf.sv ask_qm_list.sv ask_cells_proof.sv --top ask_cells_proof
cover: read_slang -D FORMAL ask_pkg.sv ask_ram_1p.sv ask_ram_2p.sv fakeram7_256x32.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeregfile_128x64.sv ask_buf_arb.sv ask_buf_fifo.sv ask_buf_free.sv ask_buf_alloc.sv ask_buf_reclaim.sv ask_buf_reader.sv ask_buf.sv ask_qm_list.sv ask_cells_proof.sv --top ask_cells_proof
prep -top ask_cells_proof
prove: memory_map
prove: opt -fast

[files]
build/formal/cells_pkg/ask_pkg.sv
rtl/ram/ask_ram_1p.sv
rtl/ram/ask_ram_2p.sv
rtl/ram/macros/fakeram7_256x32.sv
rtl/ram/macros/fakeram7_2048x39.sv
rtl/ram/macros/fakeram7_256x256.sv
rtl/ram/macros/fakeregfile_128x64.sv
rtl/buf/ask_buf_arb.sv
rtl/buf/ask_buf_fifo.sv
rtl/buf/ask_buf_free.sv
rtl/buf/ask_buf_alloc.sv
rtl/buf/ask_buf_reclaim.sv
rtl/buf/ask_buf_reader.sv
rtl/buf/ask_buf.sv
rtl/qm/ask_qm_list.sv
formal/cells/ask_cells_proof.sv
