tjw_normalizer.v
