tjw_lane_sched.v
