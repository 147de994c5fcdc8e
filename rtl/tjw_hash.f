tjw_hash.v
