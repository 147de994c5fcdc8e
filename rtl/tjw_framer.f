tjw_framer.v
tjw_framer_tables.v
tjw_framer_bytes.v
tjw_framer_lines.v
tjw_framer_scan.v
tjw_framer_fold.v
tjw_framer_ends.v
tjw_framer_step.v
tjw_framer_bcd.v
tjw_framer_walk.v
tjw_framer_pack.v
