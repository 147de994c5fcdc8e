# The faulty scoring unit from any state: while no segment is open, nothing
# reads the accumulator, so the stale sum that the set stage 3 valid adds to
# it in the first cycle after reset is never seen. Lane group rules assumed.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. tjw_ram_sp.v tjw_ctx_slice.v tjw_winner.v tjw_score.v score_reset.sv --top score_reset
prep -top score_reset
memory -nomap
opt -fast

[files]
tjw_defs.vh @GATE@/tjw_defs.vh
tjw_ram_sp.v @GATE@/tjw_ram_sp.v
tjw_ctx_slice.v @GATE@/tjw_ctx_slice.v
tjw_winner.v @GATE@/tjw_winner.v
tjw_score.v @GATE@/tjw_score.v
score_reset.sv @PROOF@/score_reset.sv
