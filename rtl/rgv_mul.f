+incdir+.
rgv_mul_dp.v
rgv_stop.v
rgv_mul.v
