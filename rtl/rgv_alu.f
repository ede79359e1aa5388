+incdir+.
rgv_alu_add.v
rgv_alu_dp.v
rgv_alu_uop.v
rgv_alu_stage.v
rgv_alu_req.v
rgv_alu_pipe.v
rgv_stop.v
rgv_war.v
rgv_context.v
rgv_alu_seq.v
rgv_alu.v
