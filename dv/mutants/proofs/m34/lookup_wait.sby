# The lookup at the design's sizes (eight lanes, 2048 words per partition), from reset, with
# every input free and the memories' read data free in every cycle: dict_wr_wait is never
# high in two cycles in a row. The mutated loader is not part of it.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. tjw_ram_sp_free.v tjw_ecc_encode.v tjw_ecc_decode.v tjw_dict_log_pick.v tjw_dict_scrub.v tjw_dict_lookup.v lookup_wait.sv --top lookup_wait
prep -top lookup_wait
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
lookup_wait.sv @PROOF@/lookup_wait.sv
