+incdir+.
rgv_secded_enc.v
rgv_secded_dec.v
