[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL ask_pkg.sv ask_dba_cut.sv ask_grant_cut_spec.sv ask_grant_cut_total.sv ask_grant_cut_books.sv ask_grant_cut_proof.sv --top ask_grant_cut_proof -G MAX_FRAMES_LEFT=1
prep -top ask_grant_cut_proof

[files]
rtl/pkg/ask_pkg.sv
rtl/dba/ask_dba_cut.sv
formal/grant_map/ask_grant_cut_spec.sv
formal/grant_map/ask_grant_cut_total.sv
formal/grant_map/ask_grant_cut_books.sv
formal/grant_map/ask_grant_cut_proof.sv
