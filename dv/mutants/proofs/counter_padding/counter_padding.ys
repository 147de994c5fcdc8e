# The fault widens the zero padding of a counter step by two bits. The assignment keeps
# only the low bits, so the counter block is the same circuit: both sides are read, mapped to
# the same cells, and proved equal register by register.
read_verilog -I @GOLD@ @GOLD@/tjw_ctrl_counters.v
hierarchy -top tjw_ctrl_counters
proc
opt -full
rename tjw_ctrl_counters gold
design -stash gold

read_verilog -I @GATE@ @GATE@/tjw_ctrl_counters.v
hierarchy -top tjw_ctrl_counters
proc
opt -full
rename tjw_ctrl_counters gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
