+incdir+.
rgv_cmt.v
