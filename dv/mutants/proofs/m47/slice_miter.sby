# The context slice with the extra store after reset against the original slice, from reset,
# at four flows and four data bits, under the store count that context_reads.sby proves.
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I . tjw_ram_sp.v tjw_ctx_slice.v
read_verilog -sv -formal slice_miter.sv
prep -top slice_miter
memory -nomap
opt -fast

[files]
tjw_ram_sp.v @GOLD@/tjw_ram_sp.v
tjw_ctx_slice.v @GOLD@/tjw_ctx_slice.v
slice_miter.sv @PROOF@/slice_miter.sv
