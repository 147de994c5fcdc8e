# Exactly one verdict per request with checks enabled, and EARLY_SENT across the slice, on the
# scoring and decision units together at four flows and two lanes. The file paths are relative,
# so run sby from this folder. The unbounded proof has not closed every assertion yet, so only
# the bounded run and the covers run by default (sby -f early.sby prove runs it).

[tasks]
prove
bmc default
cover default

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
# The proof takes the slice as the bypass proof leaves it, the bounded run and the covers the
# slice itself
prove: read_slang -D IDEAL_SLICE tjw_skid.v tjw_ctx_slice_ideal.v tjw_winner.v tjw_score.v tjw_decision.v tjw_early_proof.sv --top tjw_early_proof
~prove: read_slang tjw_skid.v tjw_ram_sp.v tjw_ctx_slice.v tjw_winner.v tjw_score.v tjw_decision.v tjw_early_proof.sv --top tjw_early_proof
prep -top tjw_early_proof
# Each record's winner is a free value, which stands for every score and threshold
cutpoint w:u_score.u_winner0.winner w:u_score.u_winner0.winner_class
cutpoint w:u_score.u_winner1.winner w:u_score.u_winner1.winner_class

[files]
../../rtl/tjw_defs.vh
../../rtl/tjw_skid.v
../../rtl/tjw_ram_sp.v
../../rtl/tjw_ctx_slice.v
../../rtl/tjw_winner.v
../../rtl/tjw_score.v
../../rtl/tjw_decision.v
tjw_ctx_slice_ideal.v
tjw_early_proof.sv
