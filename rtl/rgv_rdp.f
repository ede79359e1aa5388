+incdir+.
rgv_rdp_dp.v
rgv_stop.v
rgv_rdp.v
