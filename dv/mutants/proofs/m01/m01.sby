# The ingress with the fault against the original, from reset, at four flows. Both take the same
# input, and every output must agree, data only while valid.
[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I . tjw_skid.v tjw_ram_sp.v gold_ingress.v
rename tjw_ingress gold_ingress
read_verilog -I . gate_ingress.v
rename tjw_ingress gate_ingress
read_verilog -sv -formal ingress_miter.sv
prep -top ingress_miter

[files]
tjw_defs.vh @GOLD@/tjw_defs.vh
tjw_skid.v @GOLD@/tjw_skid.v
tjw_ram_sp.v @GOLD@/tjw_ram_sp.v
gold_ingress.v @GOLD@/tjw_ingress.v
gate_ingress.v @GATE@/tjw_ingress.v
ingress_miter.sv @PROOF@/ingress_miter.sv
