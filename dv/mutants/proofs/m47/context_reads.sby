# The faulty scoring unit from reset: the slice sees stores and lookups at least two cycles
# apart, and uses only the context of flows stored since reset. Lane group rules assumed.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. tjw_ram_sp.v tjw_ctx_slice.v tjw_winner.v tjw_score.v context_reads.sv --top context_reads
prep -top context_reads
memory -nomap
opt -fast

[files]
tjw_defs.vh @GATE@/tjw_defs.vh
tjw_ram_sp.v @GATE@/tjw_ram_sp.v
tjw_ctx_slice.v @GATE@/tjw_ctx_slice.v
tjw_winner.v @GATE@/tjw_winner.v
tjw_score.v @GATE@/tjw_score.v
context_reads.sv @PROOF@/context_reads.sv
