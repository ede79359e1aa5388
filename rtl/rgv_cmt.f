+incdir+.
rgv_undo.v
rgv_cmt.v
