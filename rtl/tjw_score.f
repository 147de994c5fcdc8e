tjw_score.v
tjw_winner.v
