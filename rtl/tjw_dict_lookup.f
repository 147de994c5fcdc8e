tjw_dict_lookup.v
tjw_dict_scrub.v
tjw_dict_log_pick.v
