tjw_framer.v
