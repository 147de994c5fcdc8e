tjw_dict_lookup.v
tjw_dict_scrub.v
