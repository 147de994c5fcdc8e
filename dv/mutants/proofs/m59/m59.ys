# The fault's line sets the starting value of mark_effective with a three-bit zero in place of a
# five-bit one, and the assignment extends it with zeros. We cut the combinational cone of the
# marker outputs, out_mark, out of the hash engine on both sides, up to registers and
# submodule instances, and prove the two cones equal.
read_verilog -I @GOLD@ @GOLD@/tjw_hash.v
read_verilog -lib -I @GOLD@ @GOLD@/tjw_hash_lookahead.v @GOLD@/tjw_hash_chain.v @GOLD@/tjw_hash_step.v @GOLD@/tjw_hash_advance.v @GOLD@/tjw_hash_pair_terms.v @GOLD@/tjw_hash_pair.v @GOLD@/tjw_ctx_slice.v @GOLD@/tjw_skid.v
hierarchy -top tjw_hash
proc
opt_clean
select -set cone tjw_hash/w:out_mark %ci*:-$dff,$sdff,$dffe,$sdffe,$sdffce,$adff,$adffe,tjw_hash_chain,tjw_hash_step,tjw_hash_advance,tjw_hash_pair,tjw_ctx_slice,tjw_skid
submod -name cone @cone
hierarchy -top cone
rename cone gold
design -stash gold

read_verilog -I @GATE@ @GATE@/tjw_hash.v
read_verilog -lib -I @GATE@ @GATE@/tjw_hash_lookahead.v @GATE@/tjw_hash_chain.v @GATE@/tjw_hash_step.v @GATE@/tjw_hash_advance.v @GATE@/tjw_hash_pair_terms.v @GATE@/tjw_hash_pair.v @GATE@/tjw_ctx_slice.v @GATE@/tjw_skid.v
hierarchy -top tjw_hash
proc
opt_clean
select -set cone tjw_hash/w:out_mark %ci*:-$dff,$sdff,$dffe,$sdffe,$sdffce,$adff,$adffe,tjw_hash_chain,tjw_hash_step,tjw_hash_advance,tjw_hash_pair,tjw_ctx_slice,tjw_skid
submod -name cone @cone
hierarchy -top cone
rename cone gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
sat -verify -prove-asserts miter
