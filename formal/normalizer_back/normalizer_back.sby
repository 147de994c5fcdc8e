# Back-half tail bound and byte conservation at four flows.
# The tail bound is proved unbounded at 40-lane chunks. Conservation (each chunk's
# bytes out, held and removed against its bytes and tail in, and each segment's
# bytes out against the match stage's count) is bounded at 6 cycles from reset
# with 8-lane chunks, because deeper or wider runs take the solver well past
# a few minutes. The file paths are relative, so run sby from this folder.

[tasks]
tail
conserve

[options]
tail: mode prove
conserve: mode bmc
conserve: depth 6

[engines]
tail: abc pdr
conserve: abc bmc3

[script]
tail: read_slang -I. tjw_ram_sp.v tjw_ctx_slice.v tjw_normalizer_match.v tjw_normalizer_repack.v tjw_normalizer_back.v tjw_normalizer_back_proof.sv --top tjw_normalizer_back_proof
conserve: read_slang -I. -D CONSERVATION -D PROOF_LANES=8 tjw_ram_sp.v tjw_ctx_slice.v tjw_normalizer_match.v tjw_normalizer_repack.v tjw_normalizer_back.v tjw_normalizer_back_proof.sv --top tjw_normalizer_back_proof
prep -top tjw_normalizer_back_proof
setundef -anyseq

[files]
../../rtl/tjw_defs.vh
../../rtl/tjw_ram_sp.v
../../rtl/tjw_ctx_slice.v
../../rtl/tjw_normalizer_match.v
../../rtl/tjw_normalizer_repack.v
../../rtl/tjw_normalizer_back.v
tjw_normalizer_back_proof.sv
