# Repacker residual bound at four flows, with every input free.
# The file paths are relative, so run sby from this folder.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -I. tjw_normalizer_repack.v tjw_normalizer_repack_proof.sv --top tjw_normalizer_repack_proof
cover: read_slang -D COVER -I. tjw_normalizer_repack.v tjw_normalizer_repack_proof.sv --top tjw_normalizer_repack_proof
prep -top tjw_normalizer_repack_proof

[files]
../../rtl/tjw_defs.vh
../../rtl/tjw_normalizer_repack.v
tjw_normalizer_repack_proof.sv
