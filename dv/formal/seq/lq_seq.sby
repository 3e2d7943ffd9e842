# Sequencer: restart after loss of signal by k-induction (depth 8), the
# bring-up bound and the detector bias enable by PDR, all unbounded, in both
# variants, with covers
[tasks]
restart_ffe smt restart_ffe_model
restart_dfe smt restart_dfe_model
bound_ffe pdr bound_ffe_model
bound_dfe pdr bound_dfe_model
cover_restart smt restart_dfe_model
cover_bound smt bound_dfe_model
bias_ffe pdr bias_ffe_model
bias_dfe pdr bias_dfe_model
cover_bias smt bias_dfe_model

[options]
restart_ffe: mode prove
restart_ffe: depth 8
restart_dfe: mode prove
restart_dfe: depth 8
bound_ffe: mode prove
bound_dfe: mode prove
cover_restart: mode cover
cover_restart: depth 16
cover_bound: mode cover
cover_bound: depth 24
bias_ffe: mode prove
bias_dfe: mode prove
cover_bias: mode cover
cover_bias: depth 24

[engines]
smt: smtbmc bitwuzla
pdr: abc pdr

[script]
restart_ffe_model: read_slang -Iinclude --top lq_seq_formal -G DFE=0 -G BOUND=0 lq_seq.v lq_seq_formal.sv
restart_dfe_model: read_slang -Iinclude --top lq_seq_formal -G DFE=1 -G BOUND=0 lq_seq.v lq_seq_formal.sv
bound_ffe_model: read_slang -Iinclude --top lq_seq_formal -G DFE=0 -G BOUND=1 lq_seq.v lq_seq_formal.sv
bound_dfe_model: read_slang -Iinclude --top lq_seq_formal -G DFE=1 -G BOUND=1 lq_seq.v lq_seq_formal.sv
bias_ffe_model: read_slang -Iinclude --top lq_seq_formal -G DFE=0 -G BOUND=0 -G BIAS=1 lq_seq.v lq_seq_formal.sv
bias_dfe_model: read_slang -Iinclude --top lq_seq_formal -G DFE=1 -G BOUND=0 -G BIAS=1 lq_seq.v lq_seq_formal.sv
prep -top lq_seq_formal

[files]
rtl/include
rtl/lq_seq.v
dv/formal/seq/lq_seq_formal.sv
