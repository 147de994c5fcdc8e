# Scrubber memory port use at two lanes and four words per partition, with
# free memory contents. The prove task shows by PDR, unbounded, that no
# memory gets a scrub access together with a lookup read or a loader write,
# that no memory is read and written in one cycle, that no write-back
# reaches an image after a loader write to it within the same visit, and that
# dict_wr_wait is never high in two cycles in a row.
# The file paths are relative, so run sby from this folder.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. tjw_ram_sp_free.v tjw_ecc_encode.v tjw_ecc_decode.v tjw_dict_log_pick.v tjw_dict_scrub.v tjw_dict_lookup.v tjw_dict_scrub_proof.sv --top tjw_dict_scrub_proof
prep -top tjw_dict_scrub_proof
setundef -undriven -anyseq
opt -full

[files]
../../rtl/tjw_defs.vh
../../rtl/tjw_ecc_columns.vh
../../rtl/tjw_ecc_encode.v
../../rtl/tjw_ecc_decode.v
../../rtl/tjw_dict_log_pick.v
../../rtl/tjw_dict_scrub.v
../../rtl/tjw_dict_lookup.v
tjw_ram_sp_free.v
tjw_dict_scrub_proof.sv
