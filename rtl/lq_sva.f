+incdir+rtl/include
rtl/sva/lq_apb_sva.sv
rtl/sva/lq_stream_sva.sv
rtl/sva/lq_core_sva.sv
rtl/sva/lq_ingress_sva.sv
rtl/sva/lq_coef_sva.sv
rtl/sva/lq_tag_sva.sv
rtl/sva/lq_slicer_sva.sv
rtl/sva/lq_ffe_sva.sv
rtl/sva/lq_dfe_sva.sv
rtl/sva/lq_monitor_sva.sv
rtl/sva/lq_adapt_sva.sv
rtl/sva/lq_timing_sva.sv
rtl/sva/lq_seq_sva.sv
rtl/sva/lq_cover_sva.sv
rtl/sva/lq_bind.sv
