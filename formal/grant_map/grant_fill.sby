[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL ask_pkg.sv ask_dba_fill.sv ask_grant_fill_books.sv ask_grant_fill_proof.sv --top ask_grant_fill_proof -G NUM_TERMS=4 -G ALLOCS_PER_PORT=4
prep -top ask_grant_fill_proof

[files]
rtl/pkg/ask_pkg.sv
rtl/dba/ask_dba_fill.sv
formal/grant_map/ask_grant_fill_books.sv
formal/grant_map/ask_grant_fill_proof.sv
