tjw_ctrl.v
