tjw_score.v
