# The loader with the fault against the original at the design's sizes, from reset, with
# dict_wr_wait never high in two cycles in a row (lookup_wait.sby proves that of the lookup).
# Both copies take the same input and power up in the same state, any state, and every
# output must agree in every cycle after the first.
[options]
mode prove

[engines]
abc pdr

[script]
# Each copy is renamed and written out flat, so that the miter can name its registers
read_verilog -I . gold_loader.v tjw_ecc_encode.v
hierarchy -top tjw_ctrl_loader
proc
flatten
hierarchy -top tjw_ctrl_loader
rename tjw_ctrl_loader gold_loader
write_verilog -noattr gold_loader_flat.v
design -reset
read_verilog -I . gate_loader.v tjw_ecc_encode.v
hierarchy -top tjw_ctrl_loader
proc
flatten
hierarchy -top tjw_ctrl_loader
rename tjw_ctrl_loader gate_loader
write_verilog -noattr gate_loader_flat.v
design -reset
read_slang -I. gold_loader_flat.v gate_loader_flat.v loader_miter.sv --top loader_miter
prep -top loader_miter

[files]
tjw_defs.vh @GOLD@/tjw_defs.vh
tjw_ecc_columns.vh @GOLD@/tjw_ecc_columns.vh
tjw_ecc_encode.v @GOLD@/tjw_ecc_encode.v
gold_loader.v @GOLD@/tjw_ctrl_loader.v
gate_loader.v @GATE@/tjw_ctrl_loader.v
loader_miter.sv @PROOF@/loader_miter.sv
