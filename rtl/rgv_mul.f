+incdir+.
rgv_mul_dp.v
rgv_mul_req.v
rgv_mul_stage.v
rgv_mul_pipe.v
rgv_stop.v
rgv_war.v
rgv_context.v
rgv_mul_seq.v
rgv_mul.v
