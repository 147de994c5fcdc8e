# Slice bypass proof at four flows. The file paths are relative, so run sby from this folder.

[tasks]
prove
spaced
cover

[options]
prove: mode prove
spaced: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
spaced: abc pdr
cover: smtbmc yices

[script]
~spaced: read_slang tjw_ram_sp.v tjw_ctx_slice.v tjw_ctx_slice_proof.sv --top tjw_ctx_slice_proof
spaced: read_slang -D SPACED tjw_ram_sp.v tjw_ctx_slice.v tjw_ctx_slice_proof.sv --top tjw_ctx_slice_proof
prep -top tjw_ctx_slice_proof

[files]
../../rtl/tjw_ram_sp.v
../../rtl/tjw_ctx_slice.v
tjw_ctx_slice_proof.sv
