# Slice bypass proof at four flows. The file paths are relative, so run sby from this folder.

[tasks]
prove
paced
cover

[options]
prove: mode prove
paced: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
paced: abc pdr
cover: smtbmc yices

[script]
~paced: read_slang tjw_ram_sp.v tjw_ctx_slice.v tjw_ctx_slice_proof.sv --top tjw_ctx_slice_proof
paced: read_slang -D PACED tjw_ram_sp.v tjw_ctx_slice.v tjw_ctx_slice_proof.sv --top tjw_ctx_slice_proof
prep -top tjw_ctx_slice_proof

[files]
../../rtl/tjw_ram_sp.v
../../rtl/tjw_ctx_slice.v
tjw_ctx_slice_proof.sv
