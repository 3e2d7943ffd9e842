+incdir+rtl/include
rtl/lq_reset_sync.v
rtl/lq_adapt_sum.v
rtl/lq_tic_stats.v
rtl/lq_tic_estimate.v
rtl/lq_tic_loop.v
rtl/lq_tic_trim.v
rtl/lq_tic_seq.v
rtl/lq_tic_regs.v
rtl/lq_tic.v
