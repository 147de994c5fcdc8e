tjw_normalizer.v
tjw_normalizer_count.v
tjw_normalizer_route.v
tjw_normalizer_compact.v
tjw_normalizer_classes.v
tjw_normalizer_escape.v
tjw_normalizer_scan.v
tjw_normalizer_values.v
tjw_normalizer_decode.v
tjw_normalizer_merge.v
tjw_normalizer_match.v
tjw_normalizer_repack.v
tjw_normalizer_back.v
