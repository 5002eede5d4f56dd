[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 7
cover: mode cover
cover: depth 16
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL ask_pkg.sv ask_dba_grant.sv ask_grant_cut_total.sv ask_grant_sweep_books.sv ask_grant_sweep_proof.sv --top ask_grant_sweep_proof -G ALLOCS_PER_PORT=2 -G NUM_TERMS=2 -G MAX_FRAMES_LEFT=2 -G WORDS_BITS=3 -G OVERHEAD_BITS=2
prep -top ask_grant_sweep_proof

[files]
rtl/pkg/ask_pkg.sv
rtl/dba/ask_dba_grant.sv
formal/grant_map/ask_grant_cut_total.sv
formal/grant_map/ask_grant_sweep_books.sv
formal/grant_map/ask_grant_sweep_proof.sv
