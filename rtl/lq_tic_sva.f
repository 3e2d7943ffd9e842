+incdir+rtl/include
rtl/sva/lq_tic_cover_sva.sv
rtl/sva/lq_tic_bind.sv
