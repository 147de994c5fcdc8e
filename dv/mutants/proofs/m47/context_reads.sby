# The faulty scoring unit from reset: the slices' stores and lookups keep to the store count,
# the extra store included, every lookup is taken, and stage 3 uses only results for keys stored
# since reset. Lane group rules assumed.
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
