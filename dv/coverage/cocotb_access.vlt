`verilator_config

// The testbench drives the top ports and reads the port checker's failure count
public_flat_rw -module "tjw_waf" -var "*"
public_flat_rw -module "tjw_waf_checker" -var "failure_count"
// and deposits values into the counters
public_flat_rw -module "tjw_ctrl_counters" -var "low_reg"
public_flat_rw -module "tjw_ctrl_counters" -var "high_reg"
// and reads the scrubber's events and the lane copies, and deposits copies
public_flat_rw -module "tjw_dict_lookup" -var "ev_*"
public_flat_rw -module "tjw_dict_lookup" -var "scrub_status_*"
// and watches the scrubber's walk while it is enabled with an image valid
public_flat_rw -module "tjw_dict_lookup" -var "cfg_scrub_*"
public_flat_rw -module "tjw_dict_lookup" -var "dict_valid"
public_flat_rw -module "tjw_ram_sp" -var "mem"
// and counts the verdict FIFO's entries, credits and releases for the three-in-one-cycle test
public_flat_rw -module "tjw_decision" -var "write_ptr_reg"
public_flat_rw -module "tjw_decision" -var "read_ptr_reg"
public_flat_rw -module "tjw_decision" -var "credit_return"
public_flat_rw -module "tjw_decision" -var "img_release"
