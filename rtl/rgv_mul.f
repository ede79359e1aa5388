+incdir+.
rgv_mul_dp.v
rgv_mul.v
