+incdir+.
rgv_lks_tmr.v
rgv_lks_secded_enc.v
rgv_lks_secded_fix.v
rgv_lks_secded_dec.v
rgv_lks_rstdly.v
rgv_lks_delay.v
rgv_lks_cmp.v
rgv_lks_ckpt.v
rgv_lks_stb.v
rgv_lks_axi_port.v
rgv_lks_axi.v
rgv_lks_rec.v
rgv_lks_regs.v
rgv_lks_top.v
