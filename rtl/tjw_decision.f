tjw_decision.v
