# Verdict order and the credit count through the record FIFO and output path, four flows, four-record FIFO.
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
read_slang tjw_skid.v tjw_decision.v tjw_decision_proof.sv --top tjw_decision_proof
prep -top tjw_decision_proof

[files]
../../rtl/tjw_defs.vh
../../rtl/tjw_skid.v
../../rtl/tjw_decision.v
tjw_decision_proof.sv
