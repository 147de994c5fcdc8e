tjw_skid.v
tjw_ram_sp.v
tjw_ctx_slice.v
tjw_ctx_stage.v
tjw_ecc_encode.v
tjw_ecc_decode.v
tjw_framer_count.v
