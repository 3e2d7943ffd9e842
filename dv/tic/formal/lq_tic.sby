# Proof size: LANES 8, SUBADCS 4 unless given
#   stats       every snapshot against the exact sums of its window's sampled
#               words, with discards and valid gaps, from reset, bounded to 12
#               cycles (windows of up to six words and their snapshot)
#   loop_codes  a code moves only in the cycle after its code step or a write,
#               by at most MAX_STEP (offset, gain) or one (skew), and never to
#               -64, from a free state at the update decision with free
#               limited accumulators, slots and codes, bounded to 4 cycles
#   loop_sums   an applied update keeps the sum of the gain and of the skew
#               accumulators unless one sits at a rail, over a whole episode
#               (error stream, wait, decision) from free limited accumulators,
#               at LANES 4 and SUBADCS 2 with the steps at their reset values,
#               bounded to 9 cycles
#   settle      no word is sampled outside COLLECT or before SETTLE words
#               since the last code change, hold or stop, and the update
#               decision lies in ESTIMATE, unbounded by k-induction
[tasks]
stats
loop_codes
loop_sums
settle

[options]
stats: mode bmc
stats: depth 12
loop_codes: mode bmc
loop_codes: depth 4
loop_sums: mode bmc
loop_sums: depth 9
settle: mode prove
settle: depth 4

[engines]
stats: smtbmc bitwuzla
loop_codes: smtbmc bitwuzla
loop_sums: smtbmc bitwuzla
settle: smtbmc yices

[script]
stats: read_slang -I rtl/include -y rtl --libext .v --top lq_tic_stats_formal -G LANES=8 -G SUBADCS=4 lq_tic_stats_formal.sv
stats: prep -top lq_tic_stats_formal
loop_codes: read_slang -I rtl/include -y rtl --libext .v --top lq_tic_loop_formal -G LANES=8 -G SUBADCS=4 -G CLAIMS=0 lq_tic_loop_formal.sv
loop_codes: prep -top lq_tic_loop_formal
loop_sums: read_slang -I rtl/include -y rtl --libext .v --top lq_tic_loop_formal -G LANES=4 -G SUBADCS=2 -G CLAIMS=1 -G STEPS=1 lq_tic_loop_formal.sv
loop_sums: prep -top lq_tic_loop_formal
settle: read_slang -I rtl/include -y rtl --libext .v --top lq_tic_seq_formal -G LANES=8 -G SUBADCS=4 lq_tic_seq_formal.sv
settle: prep -top lq_tic_seq_formal

[files]
rtl
dv/tic/formal/lq_tic_stats_formal.sv
dv/tic/formal/lq_tic_loop_formal.sv
dv/tic/formal/lq_tic_seq_formal.sv
