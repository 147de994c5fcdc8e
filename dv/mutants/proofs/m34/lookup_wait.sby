# The lookup at the design's sizes (eight lanes, 2048 words per partition), from reset, with
# the scrubber proof's harness and its loader rules off, so every input that reaches the
# lookup's wait is free, and the memories' read data free in every cycle: dict_wr_wait is
# never high in two cycles in a row. The mutated loader is not part of it.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. -G FLOW_ID_WIDTH=12 -G DICT_ADDR_WIDTH=11 -G LANES=8 -G LOADER_RULES=0 tjw_ram_sp_free.v tjw_ecc_encode.v tjw_ecc_decode.v tjw_dict_log_pick.v tjw_dict_scrub.v tjw_dict_lookup.v tjw_dict_scrub_proof.sv --top tjw_dict_scrub_proof
prep -top tjw_dict_scrub_proof
setundef -undriven -anyseq
opt -full

[files]
tjw_defs.vh @GOLD@/tjw_defs.vh
tjw_ecc_columns.vh @GOLD@/tjw_ecc_columns.vh
tjw_ecc_encode.v @GOLD@/tjw_ecc_encode.v
tjw_ecc_decode.v @GOLD@/tjw_ecc_decode.v
tjw_dict_log_pick.v @GOLD@/tjw_dict_log_pick.v
tjw_dict_scrub.v @GOLD@/tjw_dict_scrub.v
tjw_dict_lookup.v @GOLD@/tjw_dict_lookup.v
tjw_ram_sp_free.v @GOLD@/../formal/dict_scrub/tjw_ram_sp_free.v
tjw_dict_scrub_proof.sv @GOLD@/../formal/dict_scrub/tjw_dict_scrub_proof.sv
