+incdir+.
rgv_sb_copy.v
rgv_sb.v
