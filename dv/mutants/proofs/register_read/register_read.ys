# The fault's line assigns the register read mux, register_value, and is the only line that
# differs. We cut the combinational cone of register_value out of the control unit on both sides,
# up to registers and the loader and counter instances, and prove the two cones equal.
read_verilog -I @GOLD@ @GOLD@/tjw_ctrl.v
read_verilog -lib -I @GOLD@ @GOLD@/tjw_ctrl_loader.v @GOLD@/tjw_ctrl_counters.v
hierarchy -top tjw_ctrl
proc
opt_clean
select -set cone tjw_ctrl/w:register_value %ci*:-$dff,$sdff,$dffe,$sdffe,$sdffce,$adff,$adffe,tjw_ctrl_loader,tjw_ctrl_counters
submod -name regread @cone
hierarchy -top regread
rename regread gold
design -stash gold

read_verilog -I @GATE@ @GATE@/tjw_ctrl.v
read_verilog -lib -I @GATE@ @GATE@/tjw_ctrl_loader.v @GATE@/tjw_ctrl_counters.v
hierarchy -top tjw_ctrl
proc
opt_clean
select -set cone tjw_ctrl/w:register_value %ci*:-$dff,$sdff,$dffe,$sdffe,$sdffce,$adff,$adffe,tjw_ctrl_loader,tjw_ctrl_counters
submod -name regread @cone
hierarchy -top regread
rename regread gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
sat -verify -prove-asserts miter
