# The fault adds a third pass of the option word loop. Its writes land on bit 2 of the commit
# flags, the third option word and the third vhost mask, none of which exists, so they are
# dropped and the loader is the same circuit: both sides are read, mapped to the same cells,
# and proved equal register by register.
read_verilog -I @GOLD@ @GOLD@/tjw_ctrl_loader.v @GOLD@/tjw_ecc_encode.v
hierarchy -top tjw_ctrl_loader
proc
flatten
memory
opt -full
rename tjw_ctrl_loader gold
design -stash gold

read_verilog -I @GATE@ @GATE@/tjw_ctrl_loader.v @GATE@/tjw_ecc_encode.v
hierarchy -top tjw_ctrl_loader
proc
flatten
memory
opt -full
rename tjw_ctrl_loader gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
