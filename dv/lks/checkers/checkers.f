rgv_lks_top_chk.sv
../../checkers/rgv_copies_chk.sv
rgv_lks_cmp_chk.sv
rgv_lks_ckpt_chk.sv
rgv_lks_rec_chk.sv
rgv_lks_regs_chk.sv
rgv_lks_stb_chk.sv
rgv_lks_axi_chk.sv
