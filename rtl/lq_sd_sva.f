+incdir+rtl/include
rtl/sva/lq_sd_apb_sva.sv
rtl/sva/lq_sd_datapath_sva.sv
rtl/sva/lq_sd_fold_sva.sv
rtl/sva/lq_sd_adapt_sva.sv
rtl/sva/lq_sd_cover_sva.sv
rtl/sva/lq_sd_bind.sv
