# The same miter at eight keys, the key width of the context slice in context_reads.sby
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I . tjw_ram_sp.v tjw_ctx_slice.v
read_verilog -sv -formal slice_miter.sv
chparam -set FLOW_ID_WIDTH 3 slice_miter
prep -top slice_miter
memory -nomap
opt -fast

[files]
tjw_ram_sp.v @GOLD@/tjw_ram_sp.v
tjw_ctx_slice.v @GOLD@/tjw_ctx_slice.v
slice_miter.sv @PROOF@/slice_miter.sv
