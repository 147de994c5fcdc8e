# The scoring unit with the fault against the original, from reset, at four flows. Both take the
# same lane groups, which follow the lane group rules: the store count and the left flow for
# segment starts, a first group after reset with a start, and the first segment of a flow after
# reset with init, since reset closes every flow.
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I . tjw_ram_sp.v tjw_ctx_slice.v tjw_winner.v gold_score.v
rename tjw_score gold_score
read_verilog -I . gate_score.v
rename tjw_score gate_score
read_verilog -sv -formal score_miter.sv
prep -top score_miter
memory -nomap
opt -fast

[files]
tjw_defs.vh @GOLD@/tjw_defs.vh
tjw_ram_sp.v @GOLD@/tjw_ram_sp.v
tjw_ctx_slice.v @GOLD@/tjw_ctx_slice.v
tjw_winner.v @GOLD@/tjw_winner.v
gold_score.v @GOLD@/tjw_score.v
gate_score.v @GATE@/tjw_score.v
score_miter.sv @PROOF@/score_miter.sv
