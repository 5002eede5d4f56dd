[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40
cover: vcd off
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL ask_pkg.sv ask_ram_1p.sv ask_dba_cut.sv ask_dba_grant.sv ask_dba_share.sv ask_dba_place.sv ask_dba_tally.sv ask_dba.sv ask_grant_share_tally.sv ask_grant_engine_proof.sv --top ask_grant_engine_proof
prep -top ask_grant_engine_proof

[files]
rtl/pkg/ask_pkg.sv
rtl/ram/ask_ram_1p.sv
formal/grant_map/engine/ask_dba_cut.sv
formal/grant_map/engine/ask_dba_grant.sv
formal/grant_map/engine/ask_dba_share.sv
formal/grant_map/engine/ask_dba_place.sv
rtl/dba/ask_dba_tally.sv
rtl/dba/ask_dba.sv
formal/grant_map/ask_grant_share_tally.sv
formal/grant_map/ask_grant_engine_proof.sv
