# Unbounded proof by k-induction at LANES = 8 (the proof size) and LANES = 20,
# and reachability covers at LANES = 8
[tasks]
prove lanes8
prove20 lanes20
cover lanes8

[options]
prove: mode prove
prove: depth 6
prove20: mode prove
prove20: depth 6
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
lanes8: read_slang -I. --top lq_dfe_formal -G LANES=8 lq_dfe.v lq_dfe_map.v lq_dfe_compose.v lq_dfe_prefix.v lq_dfe_ref.v lq_dfe_formal.sv
lanes20: read_slang -I. --top lq_dfe_formal -G LANES=20 lq_dfe.v lq_dfe_map.v lq_dfe_compose.v lq_dfe_prefix.v lq_dfe_ref.v lq_dfe_formal.sv
prep -top lq_dfe_formal

[files]
rtl/include/lq_defs.vh
rtl/lq_dfe.v
rtl/lq_dfe_map.v
rtl/lq_dfe_compose.v
rtl/lq_dfe_prefix.v
dv/formal/dfe/lq_dfe_ref.v
dv/formal/dfe/lq_dfe_formal.sv
