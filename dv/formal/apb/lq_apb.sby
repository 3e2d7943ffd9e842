# APB port with the reset synchronizers and the three register blocks at
# LANES = 20: unbounded proof by k-induction (depth 6) in both variants, and
# reachability covers
[tasks]
prove_ffe ffe
prove_dfe dfe
cover dfe

[options]
prove_ffe: mode prove
prove_ffe: depth 6
prove_dfe: mode prove
prove_dfe: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
ffe: read_slang -Iinclude --top lq_apb_formal -G DFE=0 lq_reset_sync.v lq_regs.v lq_regs_adapt.v lq_regs_mon.v lq_apb_formal.sv
dfe: read_slang -Iinclude --top lq_apb_formal -G DFE=1 lq_reset_sync.v lq_regs.v lq_regs_adapt.v lq_regs_mon.v lq_apb_formal.sv
prep -top lq_apb_formal

[files]
rtl/include
rtl/lq_reset_sync.v
rtl/lq_regs.v
rtl/lq_regs_adapt.v
rtl/lq_regs_mon.v
dv/formal/apb/lq_apb_formal.sv
