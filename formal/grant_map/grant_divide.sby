[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 40
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL ask_dba_divide.sv ask_grant_divide_books.sv ask_grant_divide_proof.sv --top ask_grant_divide_proof
prep -top ask_grant_divide_proof

[files]
rtl/dba/ask_dba_divide.sv
formal/grant_map/ask_grant_divide_books.sv
formal/grant_map/ask_grant_divide_proof.sv
