# Front-half held tail at four flows: never more than eight bytes, going into
# the decoder or coming out of it, with every data input and the back half
# free. Bounded at depth 16, which takes a tail through the slice's write
# buffer and memory and back into the decoder; PDR did not finish within 25
# minutes. The file paths are relative, so run sby from this folder.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 12

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
bmc: read_slang -I. tjw_ram_sp.v tjw_ctx_slice.v tjw_ctx_stage.v tjw_skid.v tjw_normalizer_count.v tjw_normalizer_route.v tjw_normalizer_compact.v tjw_normalizer_classes.v tjw_normalizer_escape.v tjw_normalizer_scan.v tjw_normalizer_values.v tjw_normalizer_decode.v tjw_normalizer_merge.v tjw_normalizer.v tjw_normalizer_back_free.v tjw_normalizer_front_proof.sv --top tjw_normalizer_front_proof
cover: read_slang -D COVER -I. tjw_ram_sp.v tjw_ctx_slice.v tjw_ctx_stage.v tjw_skid.v tjw_normalizer_count.v tjw_normalizer_route.v tjw_normalizer_compact.v tjw_normalizer_classes.v tjw_normalizer_escape.v tjw_normalizer_scan.v tjw_normalizer_values.v tjw_normalizer_decode.v tjw_normalizer_merge.v tjw_normalizer.v tjw_normalizer_back_free.v tjw_normalizer_front_proof.sv --top tjw_normalizer_front_proof
prep -top tjw_normalizer_front_proof
techmap t:$shiftx
setundef -undriven -anyseq
opt -full

[files]
../../rtl/tjw_defs.vh
../../rtl/tjw_normalizer.vh
../../rtl/tjw_ram_sp.v
../../rtl/tjw_ctx_slice.v
../../rtl/tjw_ctx_stage.v
../../rtl/tjw_skid.v
../../rtl/tjw_normalizer_count.v
../../rtl/tjw_normalizer_route.v
../../rtl/tjw_normalizer_compact.v
../../rtl/tjw_normalizer_classes.v
../../rtl/tjw_normalizer_escape.v
../../rtl/tjw_normalizer_scan.v
../../rtl/tjw_normalizer_values.v
../../rtl/tjw_normalizer_decode.v
../../rtl/tjw_normalizer_merge.v
../../rtl/tjw_normalizer.v
tjw_normalizer_back_free.v
tjw_normalizer_front_proof.sv
