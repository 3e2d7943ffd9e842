# Adaptation tokens at LANES = 20 in both variants: unbounded proofs by
# k-induction of the tokens alone and of the tokens with shadow writes,
# commit requests and their acceptance, and reachability covers
[tasks]
tokens_ffe
tokens_dfe
commits_ffe
commits_dfe full_dfe
cover full_dfe

[options]
tokens_ffe: mode prove
tokens_ffe: depth 10
tokens_dfe: mode prove
tokens_dfe: depth 12
commits_ffe: mode prove
commits_ffe: depth 10
commits_dfe: mode prove
commits_dfe: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
tokens_ffe: read_slang -Iinclude --top lq_adapt_formal -G DFE=0 -G COMMITS=0 -f files.f
tokens_dfe: read_slang -Iinclude --top lq_adapt_formal -G DFE=1 -G COMMITS=0 -f files.f
commits_ffe: read_slang -Iinclude --top lq_adapt_formal -G DFE=0 -G COMMITS=1 -f files.f
full_dfe: read_slang -Iinclude --top lq_adapt_formal -G DFE=1 -G COMMITS=1 -f files.f
prep -top lq_adapt_formal

[file files.f]
lq_adapt.v
lq_adapt_acc.v
lq_adapt_commit.v
lq_adapt_error.v
lq_adapt_grad.v
lq_adapt_ring.v
lq_adapt_round.v
lq_adapt_sum.v
lq_coef.v
lq_dfe_offset.v
lq_adapt_formal.sv

[files]
rtl/include
rtl/lq_adapt.v
rtl/lq_adapt_acc.v
rtl/lq_adapt_commit.v
rtl/lq_adapt_error.v
rtl/lq_adapt_grad.v
rtl/lq_adapt_ring.v
rtl/lq_adapt_round.v
rtl/lq_adapt_sum.v
rtl/lq_coef.v
rtl/lq_dfe_offset.v
dv/formal/adapt/lq_adapt_formal.sv
