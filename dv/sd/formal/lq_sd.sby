# Proof size: LANES 8, BLOCK 4, ADAPT_LANES 8
#   tree         span products, unbounded by k-induction
#   tag          valid and tag through tree and fold, unbounded by k-induction
#   fold         decisions against every state sequence of the window matrices,
#                from free half-block matrices, bounded to 8 cycles
#   fold_path    decisions against every path of the window, from free branch
#                metrics through the tree, bounded to 7 cycles
#   fold_serial  window cost and unique-path decisions against the serial
#                recursion, from free branch metrics through the tree, on the
#                word in C1 in cycle 6, which is the first word after reset or
#                follows one from cycle 1, bounded to 11 cycles
#
# fold and fold_path take a free path of the window (start state and every
# later state) and assert that the decided path, completed by its best warm-up
# and best tail, costs no more. Free inputs are universally quantified, so the
# decided path has the least window cost for every input, and it is a path of
# the window, so that cost is reached. fold reaches paths through the window
# matrices, whose entries the tree task proves to be the span products, and
# checks that the decided survivors are those of the chosen entries.
#
# fold_serial states the claim against a serial add-compare-select recursion
# with forward and backward metrics and full traceback. Asserted in one step,
# the equality of the two minimum networks does not finish, so the harness
# asserts single-path bounds one group per cycle and joins them in cycle 10.
#
# fold holds each matrix metric to its low 2 bits, fold_path each branch
# metric to 1 bit, and fold_serial ties the branch metric bits from bit 1 up
# to 0. The solver stalls on the comparisons beyond that, so larger values
# are covered by simulation only.
[tasks]
tree
tag
fold
fold_path
fold_serial

[options]
tree: mode prove
tree: depth 4
tag: mode prove
tag: depth 8
fold: mode bmc
fold: depth 8
fold: timeout 1200
fold_path: mode bmc
fold_path: depth 7
fold_path: timeout 1200
fold_serial: mode bmc
fold_serial: depth 11
fold_serial: timeout 1200

[engines]
tree: smtbmc yices
tag: smtbmc yices
fold: smtbmc yices
fold_path: smtbmc bitwuzla
fold_serial: smtbmc bitwuzla

[script]
tree: read_slang -I rtl/include -y rtl --libext .v --top lq_sd_tree_formal -G LANES=8 -G BLOCK=4 -G ADAPT_LANES=8 lq_sd_half_ref.v lq_sd_formal_stream.sv lq_sd_tree_formal.sv
tree: prep -top lq_sd_tree_formal
tag: read_slang -I rtl/include -y rtl --libext .v --top lq_sd_fold_formal -G LANES=8 -G BLOCK=4 -G ADAPT_LANES=8 -G CHECK_FOLD=0 lq_sd_serial_ref.v lq_sd_formal_stream.sv lq_sd_fold_formal.sv
tag: prep -top lq_sd_fold_formal
fold: read_slang -I rtl/include -y rtl --libext .v --top lq_sd_decide_formal -G LANES=8 -G BLOCK=4 -G ADAPT_LANES=8 -G VALUE_BITS=2 lq_sd_formal_stream.sv lq_sd_warm_tail.v lq_sd_decide_formal.sv
fold: prep -top lq_sd_decide_formal
fold_path: read_slang -I rtl/include -y rtl --libext .v --top lq_sd_path_formal -G LANES=8 -G BLOCK=4 -G ADAPT_LANES=8 -G VALUE_BITS=1 lq_sd_half_ref.v lq_sd_path_sum.v lq_sd_formal_stream.sv lq_sd_warm_tail.v lq_sd_path_formal.sv
fold_path: prep -top lq_sd_path_formal
fold_serial: read_slang -I rtl/include -y rtl --libext .v --top lq_sd_fold_formal -G LANES=8 -G BLOCK=4 -G ADAPT_LANES=8 -G CHECK_FOLD=1 -G VALUE_BITS=1 lq_sd_serial_ref.v lq_sd_formal_stream.sv lq_sd_fold_formal.sv
fold_serial: prep -top lq_sd_fold_formal
fold_serial: flatten
fold_serial: opt
fold_serial: wreduce
memory_map
opt -fast

[files]
rtl
dv/sd/formal/lq_sd_half_ref.v
dv/sd/formal/lq_sd_tree_formal.sv
dv/sd/formal/lq_sd_serial_ref.v
dv/sd/formal/lq_sd_fold_formal.sv
dv/sd/formal/lq_sd_path_sum.v
dv/sd/formal/lq_sd_path_formal.sv
dv/sd/formal/lq_sd_decide_formal.sv
dv/sd/formal/lq_sd_formal_stream.sv
dv/sd/formal/lq_sd_fold_chain.svh
dv/sd/formal/lq_sd_warm_tail.v
