[tasks]
prove
cover

[options]
cover: mode cover
cover: depth 23
prove: mode prove
prove: depth 8
multiclock off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL ask_pkg.sv ask_ram_1p.sv ask_ram_2p.sv fakeram7_256x32.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeregfile_128x64.sv ask_dba_place.sv ask_grant_place_proof.sv --top ask_grant_place_proof -G ALLOCS_PER_PORT=2 -G NUM_TERMS=2 -G SIZE_BITS=4 -G OVERHEAD_BITS=2 -G FRAME_BITS=6
prep -top ask_grant_place_proof

[files]
rtl/pkg/ask_pkg.sv
rtl/ram/ask_ram_1p.sv
rtl/ram/ask_ram_2p.sv
rtl/ram/macros/fakeram7_256x32.sv
rtl/ram/macros/fakeram7_2048x39.sv
rtl/ram/macros/fakeram7_256x256.sv
rtl/ram/macros/fakeregfile_128x64.sv
rtl/dba/ask_dba_place.sv
formal/grant_map/ask_grant_place_proof.sv
