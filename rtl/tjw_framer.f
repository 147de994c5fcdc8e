tjw_framer.v
tjw_framer_parse.v
