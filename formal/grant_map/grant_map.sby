[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 190
prove: mode prove
multiclock off

[engines]
bmc: abc bmc3
prove: abc pdr

[script]
read_slang -D FORMAL ask_pkg.sv ask_ram_1p.sv ask_ram_2p.sv fakeram7_256x32.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeregfile_128x64.sv ask_dba_cut.sv ask_dba_place.sv ask_dba_tally.sv ask_dba_grant.sv ask_dba_divide.sv ask_dba_share.sv ask_dba_fill.sv ask_dba.sv ask_grant_cut_spec.sv ask_grant_cut_total.sv ask_grant_cut_books.sv ask_grant_sweep_books.sv ask_grant_fill_books.sv ask_grant_divide_books.sv ask_grant_share_tally.sv ask_grant_map_proof.sv --top ask_grant_map_proof
prep -top ask_grant_map_proof

[files]
rtl/pkg/ask_pkg.sv
rtl/ram/ask_ram_1p.sv
rtl/ram/ask_ram_2p.sv
rtl/ram/macros/fakeram7_256x32.sv
rtl/ram/macros/fakeram7_2048x39.sv
rtl/ram/macros/fakeram7_256x256.sv
rtl/ram/macros/fakeregfile_128x64.sv
rtl/dba/ask_dba_cut.sv
rtl/dba/ask_dba_place.sv
rtl/dba/ask_dba_tally.sv
rtl/dba/ask_dba_grant.sv
rtl/dba/ask_dba_divide.sv
rtl/dba/ask_dba_share.sv
rtl/dba/ask_dba_fill.sv
rtl/dba/ask_dba.sv
formal/grant_map/ask_grant_cut_spec.sv
formal/grant_map/ask_grant_cut_total.sv
formal/grant_map/ask_grant_cut_books.sv
formal/grant_map/ask_grant_sweep_books.sv
formal/grant_map/ask_grant_fill_books.sv
formal/grant_map/ask_grant_divide_books.sv
formal/grant_map/ask_grant_share_tally.sv
formal/grant_map/ask_grant_map_proof.sv
