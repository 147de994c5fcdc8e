tjw_dict_lookup.v
