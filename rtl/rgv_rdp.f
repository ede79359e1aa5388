+incdir+.
rgv_rdp_dp.v
rgv_rdp_pipe.v
rgv_stop.v
rgv_rdp.v
