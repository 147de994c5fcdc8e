tjw_hash.v
tjw_hash_lookahead.v
tjw_hash_chain.v
tjw_hash_step.v
tjw_hash_advance.v
tjw_hash_pair_terms.v
tjw_hash_pair.v
