+incdir+rtl/include
rtl/lq_coef.v
rtl/lq_dfe.v
rtl/lq_dfe_compose.v
rtl/lq_dfe_map.v
rtl/lq_dfe_offset.v
rtl/lq_dfe_prefix.v
rtl/lq_ffe.v
rtl/lq_ffe_booth_enc.v
rtl/lq_ffe_booth_pp.v
rtl/lq_ffe_correction.v
rtl/lq_ffe_csa_tree.v
rtl/lq_ffe_group.v
rtl/lq_ingress.v
rtl/lq_ingress_cal.v
rtl/lq_ingress_los.v
rtl/lq_out.v
rtl/lq_slicer.v
rtl/lq_reset_sync.v
rtl/lq_popcount.v
rtl/lq_regs.v
rtl/lq_regs_adapt.v
rtl/lq_regs_mon.v
rtl/lq_monitor.v
rtl/lq_monitor_errpow.v
rtl/lq_monitor_hist.v
rtl/lq_monitor_prbs.v
rtl/lq_adapt.v
rtl/lq_adapt_ring.v
rtl/lq_adapt_error.v
rtl/lq_adapt_grad.v
rtl/lq_adapt_sum.v
rtl/lq_adapt_acc.v
rtl/lq_adapt_round.v
rtl/lq_adapt_commit.v
rtl/lq_timing.v
rtl/lq_seq.v
rtl/lq_core.v
rtl/lq_eq_ffe.v
