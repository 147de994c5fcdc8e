# Back-half tail bound and byte conservation at four flows, bounded at 12 cycles from reset.
# The file paths are relative, so run sby from this folder.

[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I. tjw_ram_sp.v tjw_ctx_slice.v tjw_normalizer_match.v tjw_normalizer_repack.v tjw_normalizer_back.v tjw_normalizer_back_proof.sv --top tjw_normalizer_back_proof
prep -top tjw_normalizer_back_proof

[files]
../../rtl/tjw_defs.vh
../../rtl/tjw_ram_sp.v
../../rtl/tjw_ctx_slice.v
../../rtl/tjw_normalizer_match.v
../../rtl/tjw_normalizer_repack.v
../../rtl/tjw_normalizer_back.v
tjw_normalizer_back_proof.sv
