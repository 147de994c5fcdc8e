tjw_ctrl.v
tjw_ctrl_loader.v
tjw_ctrl_counters.v
