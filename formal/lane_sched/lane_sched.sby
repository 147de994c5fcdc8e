# Lane scheduler conservation, order, flows, spacing and credits at four flows and two lanes.
# The file paths are relative, so run sby from this folder.

[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -I. tjw_lane_sched.v tjw_lane_sched_formal.sv --top tjw_lane_sched_formal
prep -top tjw_lane_sched_formal

[files]
../../rtl/tjw_defs.vh
../../rtl/tjw_lane_sched.v
tjw_lane_sched_formal.sv
