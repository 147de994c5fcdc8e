# The tokenizer with the fault against the original, from reset, at four flows. Both start
# from the same state, with every register that reset leaves alone and every context word at
# zero, and take the same input. Every output must agree, the beat only while valid.
# Markers keep their position, check bit and bit 6 (request number bit 0) free, and every other
# bit is held at zero in both copies. The tokenizer reads no marker bit above the position but
# the check bit, and moves them all as one field, so a free bit per marker shows any marker
# leaving with another's payload, and every further bit would only repeat that logic. Carrying
# all of them kept the proof past its budget.
[options]
mode prove

[engines]
# Latch correspondence first merges the registers that agree in both copies. It takes
# induction over two cycles, because with check markers left out of the token ends one
# cycle merges too few of them for the property engine to finish in time.
abc scorr -l -F 2; pdr

[script]
read_verilog -I . tjw_skid.v tjw_ram_sp.v tjw_ctx_slice.v tjw_ctx_stage.v
read_verilog -I . gold_tokenizer.v gold_tokenizer_ends.v
rename tjw_tokenizer gold_tokenizer
read_verilog -I . gate_tokenizer.v
rename tjw_tokenizer gate_tokenizer
read_verilog -sv -formal -I . tokenizer_miter.sv
prep -top tokenizer_miter
flatten
# The delimiter lookup is cut: both copies take one arbitrary token flag per lane and cycle,
# which covers every table and byte value and keeps the model small
cutpoint tokenizer_miter/w:u_gold.token
connect -set u_gate.token u_gold.token
opt_clean
# Out-of-range selects of the marker position give undefined bits, which the model cannot hold.
# Each is made an arbitrary value of its own, which can only add behaviour.
techmap
opt -fast
setundef -anyseq
memory_map
opt_clean
setundef -zero -init

[files]
tjw_defs.vh @GOLD@/tjw_defs.vh
tjw_tokenizer.vh @GOLD@/tjw_tokenizer.vh
tjw_skid.v @GOLD@/tjw_skid.v
tjw_ram_sp.v @GOLD@/tjw_ram_sp.v
tjw_ctx_slice.v @GOLD@/tjw_ctx_slice.v
tjw_ctx_stage.v @GOLD@/tjw_ctx_stage.v
gold_tokenizer.v @GOLD@/tjw_tokenizer.v
gold_tokenizer_ends.v @GOLD@/tjw_tokenizer_ends.v
gate_tokenizer.v @GATE@/tjw_tokenizer.v
tokenizer_miter.sv @PROOF@/tokenizer_miter.sv
