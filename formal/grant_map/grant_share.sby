[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 34
cover: vcd off
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL ask_pkg.sv ask_ram_1p.sv ask_ram_2p.sv ask_dba_divide.sv ask_dba_fill.sv ask_dba_share.sv ask_grant_divide_books.sv ask_grant_fill_books.sv ask_grant_share_tally.sv ask_grant_share_proof.sv --top ask_grant_share_proof
prep -top ask_grant_share_proof

[files]
rtl/pkg/ask_pkg.sv
rtl/ram/ask_ram_1p.sv
rtl/ram/ask_ram_2p.sv
rtl/dba/ask_dba_divide.sv
rtl/dba/ask_dba_fill.sv
rtl/dba/ask_dba_share.sv
formal/grant_map/ask_grant_divide_books.sv
formal/grant_map/ask_grant_fill_books.sv
formal/grant_map/ask_grant_share_tally.sv
formal/grant_map/ask_grant_share_proof.sv
