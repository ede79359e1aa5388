+incdir+.
rgv_rdp_dp.v
rgv_rdp.v
