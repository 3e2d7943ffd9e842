# Commit and tag rules of the coefficient sets: unbounded proof by
# k-induction (depth 4) with lemmas on the pending set, and reachability covers
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I. --top lq_coef_formal lq_coef.v lq_dfe_offset.v lq_coef_formal.sv
prep -top lq_coef_formal

[files]
rtl/include/lq_defs.vh
rtl/include/lq_regmap.vh
rtl/lq_coef.v
rtl/lq_dfe_offset.v
dv/formal/coef/lq_coef_formal.sv
