# Lane scheduler at four flows and two lanes. The counts task proves by
# induction that nothing is created or lost, credits never go negative,
# segment starts follow the spacing rule (a start only while the model of the
# scoring unit's waiting stores counts one or less, never in the cycle after
# a start that left its flow, and the scheduler's count and flow compares
# equal to the model), no group follows a scrub hold, waiting items leave
# within five cycles that are not held, and a group without a start keeps
# the flow. The order task proves by induction that a watched
# item leaves at its own place with its kind and payload (the bigram and
# null bits of a token record included), and a segment with its flow. Both
# check that ev_tokens and ev_bigrams count the token and bigram lanes of
# each group and leave null lanes out. Token records carry free bigram and
# null bits, so bigram lookups and null key slots are conserved and kept in
# order, each ahead of the marker behind it, like any other. The scrub hold is a free input of both, and
# credits come back zero to three a cycle, never more than are owed.
# Markers carry a free check bit, which must leave with them.
# The file paths are relative, so run sby from this folder.

[tasks]
counts
order
cover

[options]
counts: mode prove
counts: depth 4
order: mode prove
order: depth 2
cover: mode cover
cover: depth 12

[engines]
counts: smtbmc yices
order: smtbmc bitwuzla
cover: smtbmc yices

[script]
counts: read_slang -D INDUCTION -I. tjw_lane_sched.v tjw_lane_sched_formal.sv --top tjw_lane_sched_formal
order: read_slang -D ORDER -D INDUCTION -I. tjw_lane_sched.v tjw_lane_sched_formal.sv --top tjw_lane_sched_formal
cover: read_slang -D ORDER -D COVER -I. tjw_lane_sched.v tjw_lane_sched_formal.sv --top tjw_lane_sched_formal
prep -top tjw_lane_sched_formal
memory_map
opt -full

[files]
../../rtl/tjw_defs.vh
../../rtl/tjw_lane_sched.v
tjw_lane_sched_formal.sv
