+incdir+rtl/include
rtl/sva/lq_tic_stats_sva.sv
rtl/sva/lq_tic_seq_sva.sv
rtl/sva/lq_tic_loop_sva.sv
rtl/sva/lq_tic_apb_sva.sv
rtl/sva/lq_tic_cover_sva.sv
rtl/sva/lq_tic_bind.sv
