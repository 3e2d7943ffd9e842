+incdir+rtl/include
rtl/lq_reset_sync.v
rtl/lq_popcount.v
rtl/lq_monitor_prbs.v
rtl/lq_sd_metric.v
rtl/lq_sd_product.v
rtl/lq_sd_tree.v
rtl/lq_sd_decide.v
rtl/lq_sd_out.v
rtl/lq_sd_adapt_error.v
rtl/lq_sd_adapt_grad.v
rtl/lq_sd_adapt_set.v
rtl/lq_sd_adapt.v
rtl/lq_sd_monitor.v
rtl/lq_sd_regs.v
rtl/lq_sd.v
