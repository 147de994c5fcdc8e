Tejat-WAF microarchitecture
===========================

The block is one in-order pipeline of ten units, with an eleventh, the
HTTP/2 unit, beside the framer for HTTP/2 flows. Payload beats enter the
ingress, and every later unit works on the same stream in the same order,
so verdicts leave in request-end order without any reordering buffer (the
two framing units meet at an arbiter, so only the order between an
HTTP/1.1 and an HTTP/2 flow is free). The
front units (ingress to hash engine) stall stage by stage on their output
ready. From the lane scheduler on, nothing stalls: the lane scheduler only
issues a lane group when the decision unit has room for the score records
that the group can produce, counted in credits.

.. code-block:: text

   s_axis_seg -> ingress -> framer or HTTP/2 unit -> arbiter -> normalizer -> tokenizer -> hash
              -> lane scheduler -> dictionary lookup -> scoring -> decision -> m_axis_verdict
   s_axil, s_axi_dict <-> control (registers, loader, counters, irq)

All shared widths, codes and record layouts are in ``rtl/tjw_defs.vh``. The
widths named below (``FW`` for ``FLOW_ID_WIDTH``, ``DAW`` for
``DICT_ADDR_WIDTH``, ``TR_W`` for ``3 * DAW + 8``) are the top's parameters.

Units
-----

== =================== ============================================================ ======== =======
#  Module              Job                                                          Slice    Latency
== =================== ============================================================ ======== =======
1  ``tjw_ingress``     Input register, segment framing repair, open bits, implicit  flops    2
                       opens, release sweep, flow bindings, HTTP/2 mode bits
2  ``tjw_framer``      HTTP framing, sections, request ends, request numbers, image 192 bits 12
                       sampling, Host lines
3  ``tjw_normalizer``  DROP removal, plus-to-space, percent-decoding, references,   156 bits 9
                       repacking into dense beats
4  ``tjw_tokenizer``   Delimiters, token starts and ends, lengths, minimum length,  27 bits  4
                       section mask, bigram slots, Host key slots
5  ``tjw_hash``        CRC-32 and CRC-32C per token, three indices per token and    103 bits 6
                       bigram, Host key compare, vhost of every request
6  ``tjw_lane_sched``  Token queue, lane groups, credits                            none     3
7  ``tjw_dict_lookup`` Index salts, dictionary memories, decoders, AND, level       none     3
                       encoders, scrubber
8  ``tjw_score``       Codebooks, multipliers, adder trees, accumulators, judging   275 bits 5
                       (thresholds, arg-max, early verdicts)
9  ``tjw_decision``    Verdict FIFO, verdict record, image releases, credits        none     0
10 ``tjw_ctrl``        Registers, loader, commit, reference counts, counters, irq   none     --
11 ``tjw_h2``          HTTP/2 frames, HPACK decoding, table pool, streams, request  see      see
                       text, beside the framer                                      HTTP/2   HTTP/2
== =================== ============================================================ ======== =======

The latencies add up to 44 cycles against the 48-cycle target, as in
releases 1.1 and 1.2: the normalizer's optional decoding took three cycles
more in release 1.2, and the decision unit gave three back. The early
verdict moved the judging into the scoring unit without adding a cycle. The plan gave the framer 6 cycles, but a
framer that meets 384 MHz needs 12 (see below), and the tokenizer takes one
cycle more than planned to register its context data. The dictionary lookup and the decision unit
give cycles back. The lookup decodes and ANDs the words and encodes the
levels in the cycle after the read (the macros' read data arrives about
0.2 ns after the clock). The scoring unit's last stage applies the
thresholds, compares every pair of classes and picks the winner
(``tjw_winner``, one per record slot) from its record registers, straight
into the decision unit's FIFO and the output register of its skid buffer,
so the judging stage has no register of its own and the decision unit adds
none. A score record that finds the verdict FIFO empty skips it and returns
its credit as if it had been popped, and only a record that waits behind
another spends cycles in the FIFO. The
normalizer sends a beat as soon as it holds a request end and fits one beat,
so a request end never waits behind beats whose bytes were all removed.

The framer works in three parts. Four table stages pack the kept bytes and
judge every line of the beat ahead of time (blank line, header kind,
Content-Length digits in BCD, chunk size, the end of each counted region).
The bytes behind the colon of the first and the last line are shifted into
place in the second stage, so the value scans of the third stage start from
a register. A one-cycle state step then only selects among these precomputed
outcomes for the state carried from the previous beat. Four walk stages
after it give each byte its section and request-end flags from the now known
start state, eight bytes per stage, and a last stage packs the markers,
splitting a beat with more than four request ends.

The step also counts the requests that start in its beat (the ends in the
beat, plus one if a request is open after it, less one if a request was open
before it) and, when an image is active, reports them as acquires of that
image one cycle later. The walk and the packing stage can stall for any
time under backpressure, so a count taken there could reach the control unit
after the image it names had been switched out and rewritten.

The lane scheduler takes its 3 cycles as follows. The first flattens a record
beat into items in stream order (segment start, markers and tokens) in an
input register. The second cuts one lane group from a window register that
holds the head of the item queue, and refills the window from the queue and
the input register in the same cycle. The third registers the group. Every
window place is judged on the places ahead of it alone, so the cut takes a
few levels of logic and not a walk along the window. The queue count, the
beat's item count and the write pointer are kept decoded in registers
(one-hot and thermometer), so that the refill and the queue writes select
with AND-OR logic and no adder sits in front of them. A group takes at most
one segment start, and the cut paces the starts for the scoring unit's
slices (see Segment start pacing). When ``scrub_hold`` is high, the
second cycle cuts nothing, so no group is issued in the next cycle. The
credits and the items stay as they were, and the items go out one cycle
later.

The normalizer is two halves with a flow slice each. The front half removes
DROP bytes and decodes percent escapes, and the back half decodes overlong
UTF-8 forms and character references, folds case and repacks. Between them
runs a chunk of up to 40 bytes per input beat (``tjw_normalizer_back``'s
``s_chunk_*`` ports), dense from lane 0, not yet case-folded, with its
markers counted in chunk bytes. Two more chunk signals, ``s_chunk_hold`` and
``s_chunk_hold_section``, say that the front half still holds bytes of the
flow and of which section, so the back half knows when a run has ended
behind a chunk it has already seen. The whole normalizer takes 9 cycles,
3 more than in release 1.1 (front half 1, back half 2).

The front half finds the surviving bytes of a beat and the number of dead
lanes before each of them ahead of its input skid buffer, and packs the
survivors to the front in five shift steps, three before stage A and two
after it. The moves of the first two steps depend only on the survivor flags
and the low distance bits, so they are also found ahead of the skid buffer.
Stage X finishes the compaction and marks the level-1 and level-2 escapes
that lie wholly inside the beat, and samples ``PCT_NESTED``, which then
travels with the beat. Every level-1 output byte comes from one raw byte or
one 3-byte escape, and ``%`` is never a hex digit, so a level-2 escape at
lane i needs only the next two level-1 bytes, which lie at one of four raw
offsets. Stage H holds each lane's decoded byte and dead flag together with
the raw tail of up to 8 bytes that the flow left unfinished (``%25%3X%3`` is
the longest), right-aligned in eight lanes in front of the beat, so joining
them needs no shift. Stage B decodes across the join, finds the new tail
among the last eight lanes, and packs the beat among itself. Stage P builds
the chunk. The tail is flushed at a section change, ahead of a request-end
marker and at a close, and an empty beat without a marker passes it
untouched. The front slice holds 74 bits per flow: the raw tail, its length,
section, image and no-dictionary bits, and the request's ENCODED bit, which
is ORed into the flags of the request's end marker.

The back half judges each of the chunk's lanes on its own 10-byte window as
the chunk arrives, because a window only looks forward and sequences never
overlap, and registers the decoded bytes in stage K. Stage M puts the flow's
held tail (up to 9 bytes, ``&#`` and seven digits being the longest) in
front of the chunk, judges the tail's lanes, counts the dead lanes ahead of
each survivor, places the markers, ORs its own ENCODED into them, and keeps
the new unfinished sequence. The back slice holds 82 bits per flow. Its
result is used in stage K's next cycle without a register of its own, which
would cost a cycle, and a store of the same flow in that cycle is forwarded.
Case folding is the last step.

The repacker drops the dead lanes on the way in, in six steps ahead of its
append shift, appends the chunk to a residual of fewer than 32 bytes and
cuts up to two dense beats a cycle into a FIFO. It keeps the room that the
residual leaves in each of the two beats in registers, so a marker's beat is
found by a compare rather than an add and a compare. A tail carried into a
segment can make it leave with one beat more than it brought, and then, at
the segment end, the pool holds a third beat. The repacker holds its input
for that cycle, and also while its FIFO is full and still holds beats that
segments made beyond their chunks. ``ev_norm_stall`` marks these cycles
(``SLOW_NORMALIZER``).

The tokenizer classifies every byte against ``DELIM_CLASS`` and finds the
token ends inside the beat in stage D, where the end of the beat is found
from the keep flags so that no end waits for a select by the byte count, counts the listed ends and measures
the token spans in stage T, and fills the end slots from the open token in
its output register. A beat whose ends and reserved bigram slots need more
than 16 slots leaves in pieces, one per cycle (see Term bigrams), and so
does a beat with more than two possible Host keys (see Virtual hosts).

The hash engine runs the byte chains of both CRCs in four stages of eight
bytes, each stage a flat xor tree per position rather than a byte-by-byte
chain. The masks that drop the bytes before a token start are computed one
stage early from the start bits, and so are the start bits that those masks
would gate, so no gate behind a start bit's fan-out sits in front of the xor
trees. The stage enable is computed from the output buffer's registered
ready as it is before the ``rst_n`` gate (``s_ready_ungated`` of
``tjw_skid``), not from the gated ``s_ready``. ``rst_n`` arrives late, and
the enable fans out to every stage register. The stages may therefore move
during reset, which does no harm because every valid and control register is
reset in that cycle. The framer's pack stage takes its output buffer's ready
in the same way.

Streams
-------

Every stream up to the hash engine's output is a valid/ready stream whose
ready is driven from a register, so no ready path crosses a unit. Each unit
ends in a skid buffer or FIFO. A beat carries the segment flags of its
segment: ``first`` on the segment's first beat, ``last`` on its last,
``init`` with ``first`` when the flow starts fresh, and ``close`` with
``last`` when the flow ends (close or abort). Every unit emits exactly one
beat with ``first`` and one with ``last`` per segment, in order, and never
mixes two segments in one beat. A unit may split a beat (a slow-path case)
or, in the normalizer, merge beats of one segment.

From the byte beat to the lane group every beat also carries its context
``ctx`` (``TJW_CTX_W`` bits) beside ``flow``, and ``conn`` with ``init``
when the segment starts its connection (see HTTP/2). A segment is one
context run. Per-request state is kept by ``ctx``, and the request's
``init`` starts it. The framer's segments run on the flows' own contexts
(``ctx`` = {0, ``flow``}) and set ``conn`` with every ``init``, so for
HTTP/1.1 the two keys and the two flags agree.

Segment beat (ingress to framer)
    ``data``, ``keep`` (any pattern), ``flow``, ``first``, ``last``,
    ``init``, ``close``, ``abort`` and ``expire``. An expire beat is an empty
    beat with ``first``, ``last`` and ``expire``, sent for an open flow
    between its segments. A repair closes a segment with an empty beat with
    ``last`` (flow not closed). A reopen sends an empty beat with ``first``,
    ``last`` and ``close`` before the new segment, which then has ``init``.
    ``vhost`` and ``bound`` hold a consumed binding on the first beat of an
    ``init`` segment and are 0 on every other beat. Every unit up to the
    hash engine passes them on that beat, which from the byte beat on is
    the beat with ``conn``.

Byte beat (framer and ``tjw_h2`` through the arbiter to normalizer)
    ``ctx``, ``conn`` and, per byte: ``keep`` (the byte belongs to a request, including DROP
    bytes), a 3-bit section (``TJW_SEC_*``), ``plus`` (plus-to-space applies),
    ``image`` and ``no_dict`` (the request's image). Up to four markers,
    valid bits dense from 0, sorted. A marker is a request end, or, with
    ``TJW_MK_CHECK`` set, a check of the request that a segment end leaves
    open (see Early verdict). A marker's ``TJW_MK_POS`` p
    means "after the first p byte positions" (0 to 32, counting every
    position of the beat, kept or not), and it carries the request number,
    image and flags (TRUNCATED, ABORTED, EXPIRED, the three MALFORMED and
    NO_DICT) and HOST_DUPLICATE. Its vhost fields are 0 until the hash
    engine fills them in. Markers sit between bytes, so an end on a dropped
    byte keeps its place.

Normalized beat (normalizer to tokenizer)
    As the byte beat without ``plus``, with DROP bytes removed and bytes
    contiguous from lane 0 (``keep`` is a thermometer). Marker positions
    count output bytes. A partial beat is sent at a segment end and in any
    cycle with no following input beat, so a request's last bytes never
    wait for later traffic.

Token beat (tokenizer to hash engine)
    ``data`` and ``keep`` as in the normalized beat. ``member[i]``: byte i
    belongs to a token of a masked-in section. ``start[i]``: byte i is a
    token's first byte. Up to 16 lookup slots, valid bits dense from slot 0.
    A token slot has ``TJW_TE_POS`` p ("after the first p bytes", 0 when the
    token lies wholly in earlier beats), the saturated length, ``KEEP``
    (masked-in and long enough), image, no-dictionary and ``KEY`` (the
    request's first HOST token). Ends of tokens that are not kept may be
    listed with ``KEEP`` clear or left out, but a ``KEY`` slot is always
    listed. ``member`` and ``start`` also cover every HOST token. A slot
    with ``TJW_TE_BIGRAM`` is the bigram of the token in the slot before it,
    or of the token in slot 15 of the previous piece when it is slot 0. It
    has its token's position, image and no-dictionary, and ``KEEP`` when the
    pair formed. Marker position p is the number of slots before the
    marker, and a marker never separates a token from its bigram slot.

Token records (hash engine to lane scheduler)
    One output beat per input beat. Slot k is valid when slot k was kept
    or is key-only, and holds ``idx0``, ``idx1``, ``idx2`` (DAW bits each,
    ``idx0`` lowest, not yet salted), image, no-dictionary, the bigram bit,
    the request's vhost and the null bit of a key-only slot (``TJW_TR_*``).
    Markers leave with the vhost fields filled in (see Virtual hosts). All
    slots of a request carry one vhost.

Lane group (lane scheduler to lookup to scoring)
    No ready. ``lane_valid`` is dense from lane 0 and lanes are in stream
    order. ``start`` says lane 0 begins a new segment of ``flow`` and
    ``ctx`` (with ``init`` and ``conn``); without it the group continues
    the current segment, and ``flow`` and ``ctx`` repeat its own.
    ``switch`` says a new segment of ``switch_flow`` and ``switch_ctx``
    (with ``switch_init`` and ``switch_conn``) begins after the first
    ``switch_pos`` lanes. Up to two markers, valid bits dense, each after
    the first ``TJW_MK_POS[3:0]`` lanes; ``TJW_MK_AFTER_SWITCH`` says it
    belongs to the switched-to segment. At one position, the first
    segment's markers come before the switch and the second's after it. A
    request-end marker ends the open request of its segment's context, and
    every token of that context since the context's previous request-end
    marker belongs to it. A check marker judges that request on the tokens before
    it and ends nothing. A group carries at most one segment start (a
    ``start`` or a ``switch``). A segment start in the cycle after another
    is never of the flow that the earlier start left, and the backlog count
    (see Segment start pacing) is at most 1 in every group with a segment
    start. Every segment appears, even with no tokens.

Lookup result (lookup to scoring)
    The lane group delayed by the lookup latency, and per lane a 45-bit hit
    record: bits 4v+3 (hit) and 4v+2:4v (level) for vector v = 0 to 8,
    then bit 36 + p (``TJW_HIT_CORRECTED``) when partition p's word had a
    corrected error and bit 39 + p (``TJW_HIT_UNCORRECTABLE``) when it was
    uncorrectable, ``TJW_HIT_IMAGE`` in bit 42 and ``TJW_HIT_BIGRAM`` in
    bit 43, which keeps the lane out of the token count, and
    ``TJW_HIT_NULL`` in bit 44. An uncorrectable word takes part in the
    AND as zero. A NO_DICT lane is all zero, and a null lane has bit 44
    alone. Scoring sets DICT_ERROR on a request with an uncorrectable bit
    in any of its counted lanes, and the corrected bits change nothing in
    the scores.

Score records (scoring to decision)
    Up to two per cycle, ``sr_valid`` dense (a register), ``sr0`` before
    ``sr1`` (judged in the same cycle from the scoring unit's record
    registers). Layout ``TJW_SR_*``: flow, request number, eight scores,
    token count, image, flags (framer flags plus ENCODED, DICT_ERROR,
    SATURATED, EARLY, the three vhost flags and the three HTTP/2 flags),
    the winning class, ``SKIP`` (the record sends no verdict), ``END`` (the
    record ended its request), the marker's vhost report ``TJW_SR_VH``, the
    HTTP/2 bit and the stream ID on top, FW + 353 bits in all. The request
    number of an HTTP/2 marker is the count of verdicts that its connection
    has sent since ``conn``, and any other marker keeps the framer's.

Per-flow context
----------------

Each stateful stage keeps its slice of a flow's state in ``tjw_ctx_slice``.
Downstream of the framer the slices are keyed by the context instead (see
HTTP/2), and the module is the same at one more key bit.
The stage holds the state of the segment it is working on in its working
registers, reads the next segment's state one cycle ahead, and writes its
working state back after the segment's last beat. The framer, the
normalizer's front half, the tokenizer and the hash engine register
``ctx_data`` before they use it, and take their own working registers
instead when the segment just before was of the same flow, so the slice's
forwarding path never feeds their logic directly. The normalizer's back half
is the exception (see above). The front half and the tokenizer share this
handling in ``tjw_ctx_stage``, which
holds the slice, the working state and its write-back, and picks a segment's
starting state (zero on ``init``, the stage's own working state after a
segment of the same flow, else ``ctx_data``) as its first beat enters the
stage.

``tjw_ctx_slice`` (``FLOW_ID_WIDTH``, ``DATA_WIDTH``) ports:

================ === ==========================================================
Port             Dir Meaning
================ === ==========================================================
``lookup_valid`` in  Read the state of ``lookup_flow``
``lookup_flow``  in
``lookup_ready`` out Low while the write buffer is full; the stage waits
``ctx_data``     out State of the looked-up flow, see below
``store_valid``  in  Write back ``store_data`` for ``store_flow``; always taken
``store_flow``   in
``store_data``   in
``wait_event``   out ``lookup_valid`` and not ``lookup_ready``
================ === ==========================================================

``ctx_data`` is valid from the cycle after an accepted lookup until the next
accepted lookup. It is the last value stored for the flow by any store
presented up to and including the cycle after the lookup, which covers a
back-to-back segment of one flow: the stage stores its working registers in
the cycle after it processes a segment's last beat, which is never later
than the cycle after the next segment's lookup, and the slice forwards them. The
stage replaces ``ctx_data`` with its own initial value when the segment has
``init``, so no RAM is ever read before it was written.

Inside, the RAM is two banks of ``tjw_ram_sp`` chosen by the flow ID's low
bit, with a write buffer of two entries. Reads have priority. A buffered
write retires in a cycle in which its bank is not read. When the buffer is
full, ``lookup_ready`` is low, so the oldest entry takes the port and the
stage waits one cycle. A stalled stage therefore never starves its own
write-back. The scoring unit cannot wait, so the lane scheduler paces its
segment starts instead (see below).

The lookup reaches the macro pins in the same cycle, so we keep that path
short. Each bank has its own register copies of the buffer's full flag and
of "entry 0 waits for this bank", so the bank's read select is one gate
from the stage's lookup inputs and these flops. Every macro then gets its
own address mux and enable gates (``COPY_PINS`` of ``tjw_ram_sp``), and no
net drives all the macros of a bank. The copies reach back only to the kept
``lookup_valid`` and ``lookup_flow`` wires, so the stage's own lookup logic
is built once. The registers that hold the lookup's flow and forwarded
store load in every cycle, because they are read only in the cycle after
an accepted lookup.

Segment start pacing
~~~~~~~~~~~~~~~~~~~~

The scoring unit keeps two slices, the context slice and the flow-keyed
slice of HTTP/2 request numbers (see HTTP/2). For a segment start that
reaches the unit in cycle T, it looks up the context slice in cycle T+1
unless the start has ``init``, and the number slice unless it has ``conn``.
In cycle T+4 it stores the segment that the start leaves into both. No
lookup may find a write buffer full, because the unit cannot wait, and no
lookup may miss a store of its own flow. The lane scheduler holds a
segment start at the cut where either could happen, by two rules.

The first is a count of the stores that may still wait in the buffers
(``backlog_reg``, 0 to 2). We count as if every start read and stored and
both banks were one, with the cut standing in for the lookup. A start cut
in cycle t adds one to the count from cycle t+4 on, and every cycle without
a start takes one off while the count is nonzero, as a retire would. A
start is held while the count is 2. The real buffers see no more stores
and no fewer free cycles on their banks, so they never hold more than the
count, and no lookup finds a buffer full (``lookup_ready`` is high at every
lookup, though it can drop in a cycle without one). With a start waiting in every cycle
and the count at zero, starts are cut in cycles 0 to 4, the count reaches
2 in cycle 5, and the next start waits until cycle 9. From then on four go
in every eight cycles. That is one start per two cycles, the rate at which
the buffers can retire.

The second covers the forwarding. A slice's result takes in the stores
presented up to and including the cycle after the lookup, which is T+2,
but when the previous start came in cycle T-1, the segment it left is
stored in cycle T+3. A segment start is therefore held in the cycle after
another start when its flow is the flow that the other start left. For
example, with a segment of flow A open, a start of B cut in cycle t leaves
A. A start of A is held in cycle t+1 and can go in t+2, while a start of C
could go in t+1. The rule need not look at the segment that the new start
itself leaves, because the unit takes its own working registers for a
start of that segment's flow. A context belongs to one flow, so the flow
compare serves both slices. The compare is made against ``flow_reg`` as the
window is refilled and registered per window place (``window_left_reg``),
so the rule adds only two flops (that register and ``segment_recent_reg``)
to the hold of each place.

Flow control and credits
------------------------

The lane scheduler holds ``TJW_CREDITS`` credits, one per score record that
the decision unit's input FIFO can hold. A group with m markers needs m
credits, and a group without markers needs none. The decision unit returns
one credit for each record it pops and one for each record that sends no
verdict, which never enters the FIFO, so ``credit_return`` is a count of up
to three a cycle. The round trip is 10 cycles (the cut at t, the group
register, the lookup, scoring's five stages with the judge closing in the
decision unit's registers at t + 8, the returned count at t + 9 and the
credit spendable at t + 10), the same as in release 1.2, so at two records a
cycle it needs 20 credits and the 64 of ``TJW_CREDITS`` cover it. When ``m_axis_verdict``
backs up, the FIFO fills, credits run out, the lane scheduler's token queue
fills, and the stall walks back through the registered readies to
``s_axis_seg_tready``.

Control signals
---------------

================================ ============ ==================================================
Signal                           From, to     Meaning
================================ ============ ==================================================
``cfg_delim``                    ctrl, tok    ``DELIM_CLASS[b]`` in bits 6b+5:6b
``cfg_section_mask``             ctrl, tok    ``SECTION_MASK``
``cfg_min_len``                  ctrl, tok    ``MIN_TOKEN_LEN``
``cfg_bigram``                   ctrl, tok    Option word of image i in bits 16i+15:16i
``cfg_thresh``                   ctrl, score  ``THRESH[c]`` in bits 32c+31:32c, registered in
                                              scoring ahead of the judge
``cfg_early``                    ctrl, framer ``EARLY_CTRL`` (bit 0 always 0); the framer makes
                                 and score    checks while it is nonzero, scoring judges by it
``dict_active_valid/image``      ctrl, framer Active image, sampled at each request's first byte
``img_acquire[5:0]``, ``_image`` framer, ctrl Requests that took a reference this cycle
``img_release[2:0]``, ``_image`` dec, ctrl    Slots 0 and 1: a skipped end of ``sr0``, ``sr1``
                                              releases its image; slot 2: a verdict holding
                                              an image left (not an early one)
``credit_return[1:0]``           dec, lanes   Credits returned this cycle, 0 to 3
``release_start``, ``_busy``     ctrl, ingr   Start of a release sweep, sweep running
``dict_wr_*``                    ctrl, lookup See Dictionary ECC and scrubbing
``cb_wr_*``                      ctrl, score  One codebook vector (eight levels, level l in
                                              bits 8l+7:8l) of ``image``
``norm_ctrl``                    ctrl, norm   ``NORM_CTRL``, sampled once per beat by each
                                              half of the normalizer
``ev_*``                         units, ctrl  Counter events, one cycle each (``ev_norm_stall``
                                              from the normalizer for ``SLOW_NORMALIZER``)
================================ ============ ==================================================

The loader writes an image only when it is not valid, or when it is neither
active nor referenced, so a lookup memory is never read and written in the
same cycle and single-port macros suffice. A request that sampled the old
image in the cycle of a commit reaches the reference count two cycles later,
so the control unit holds new bursts off for three cycles after the switch.

Early verdict
-------------

A check rides the marker path. The framer makes it, every unit up to the
scoring unit passes it like a request-end marker but lets it end nothing,
and the scoring unit judges the request at it.

Framer. The state step decides the check from the state after the step:
the beat is the segment's last, ``cfg_early`` is nonzero, and a request is
open and neither muted nor in a discarded flow. A close or an abort leaves
the state idle or discarding, so a beat with a close never has a check.
The decision travels as one bit beside the walk, and the packing stage
puts the check in the close marker's slot at position 32, behind every
request end of the beat, with the open request's number, image, NO_DICT
and HOST_DUPLICATE. It counts toward the beat's four markers, so a fifth marker takes
the packing stage's extra cycle as before. The framer keeps its 12 cycles.

Normalizer. Only request-end markers break runs, flush tails and start a
new ENCODED count. In the front half, a check's position is limited to the
chunk's byte count, so the bytes held in the tail come after it in the
flow's next segment, and the request's held ENCODED bit is ORed into every
marker up to the first request end without being cleared. In the back half
a check behind a pending tail moves to position 0 behind the stage M
register. The normalizer keeps its 9 cycles.

Tokenizer, hash engine and lane scheduler. Only a request-end marker ends
the open token, so a token open at a check stays in the flow's slice and
is charged later. The hash engine fills in a check's vhost fields as it
does a request end's, with the Host result so far. The lane
scheduler counts a check as one of a group's two marker places and one
credit. Its credit counter adds the returned count of up to three, and the
three possible next values (no, one or two markers spent) are formed beside
the cut, so only a select follows it.

Scoring. A marker splits a segment's lanes into pieces, and each piece is
now a mask of the group's regions built from the marker kinds, because a
check ends no piece: the piece after a check still belongs to the check's
request. Stage 4 forms five sums (the two heads, the piece after a segment's
second marker, and the piece each segment leaves open) and makes the
records. Each record carries the EARLY_SENT bit known in stage 4 and which
record slots of the group in the judge stage it still depends on. The
judge stage runs two ``tjw_winner`` instances on the record registers with
registered copies of ``THRESH`` and ``EARLY_CTRL``. A check fires when its
winner is enabled and its request had no early verdict, and the record of
a marker behind a check of its own request in the same group sees that
fire in the same stage. Each fire is also ORed into the working state and
into a store on its way to the slice, so the result reaches every later
marker of the request:

==================================================== ===========================================
Where the request's next marker is                   Where it sees the check's result
==================================================== ===========================================
Same group, behind the check (a merged switch)       The judge stage, from the first record
Next group, same segment or the flow's next segment  Stage 4, from the working state's pending
                                                     slots and the judge stage's fires
The group after                                      The working state, which took the fire
Behind another flow's segment, at the shortest       The store, which took the fire on its way
spacing                                              into the slice, and the slice's forwarding
Later                                                The slice's write buffer or memory
==================================================== ===========================================

A request-end marker clears EARLY_SENT for the flow's next request, and so
does ``init``. The slice holds 275 bits per flow, EARLY_SENT on top of the
274 of release 1.2.

Decision. The unit formats the judged record. A record with ``SKIP``
never enters the FIFO and returns its credit at once. When it also has
``END`` and holds an image, it releases that image in its own slot of
``img_release`` and counts in ``EARLY_ENDED``. A verdict that leaves
releases its image unless it is an early verdict, so up to three releases
reach the control unit in one cycle. The judge stage's outputs feed the
FIFO's write enables and the output register directly (see Timing).

Control. ``EARLY_CTRL`` keeps bits 7:1, ``cfg_early`` is the register with a
zero below it, and the reference counts add up to three releases a cycle
per image. Counter 41 counts verdicts with EARLY and counter 42 the
``ev_early_ended`` count.

Term bigrams
------------

A bigram is one more lookup slot behind its second token, so it rides the
token path from the tokenizer on and no stream gets a new kind of item.
The tokenizer decides which ends pair and gives every lookup its slot, the
hash engine turns a bigram slot into three indices, and the units after it
see one more bit per lane.

Tokenizer. Stage D reserves a bigram slot after every listed end whose
token can pair under its image's option word: the end is kept, its section
is in the bigram mask, the request has an image, and the token is at least
the bigram minimum long. The length test uses windows of too-short lengths
per image, built ahead of the input register and tested against the link
flags, which is shallower than comparing spans. The token of the beat's
first run can still grow from the carried token, so it is reserved whenever
its section is in the mask and byte 0 can continue the carried token. The
carried token that ends at position 0 takes 0, 1 or 2 slots, which the last
stage knows from the registered carry. So the slot count of every inner end
is 1 or 2 and known in stage D, and the prefix count and piece cut keep
their structure, counting slots instead of ends. A reserved slot whose pair
does not form goes out with ``KEEP`` clear, and a bigram whose token lands
in slot 15 goes to slot 0 of the next piece.

Whether a pair forms is a scan over the ends of the beat. Each kept end sets
the chain to "can pair" or "cannot pair", a break (a SEP byte, a section
change or a request end between two bytes) clears it, and any other end
passes it on. Stage D computes for each end the pair (A, B) of the scan up
to it, so the chain before the end is A | (B & c), where c is the chain
after the first run's end. The last stage only applies the carried chain
bit, the first run's kept and can-pair flags from the carried length, and
the end at position 0. The context slice grows from 22 to 26 bits: a chain
bit and the section of the flow's last byte, both cleared by ``init``.
Once either image has a mask bit set, a beat with 15 or 16 (or 31 or 32)
inner slots costs one bubble when a token is open before it, and so does a
beat with 16 (or 32) without bigrams, because the piece check was moved a
stage earlier. The check reads the carried token's open bit, so a beat with
no token open before it costs nothing. ``MIN_TOKEN_LEN`` is now sampled
with the beat as it enters stage D.

Hash engine. A bigram's CRCs are affine in the two tokens' hashes, so each
is the XOR of a part from A, a part from B and a constant, and only the low
``DICT_ADDR_WIDTH`` bits of each are needed. ``tjw_hash_pair_terms`` forms
every slot's A part and B part in one XOR step from the slot's final CRC
state and length. Its coefficient rows come from constant functions that
run the bitwise CRCs at elaboration, so there is no table. In stage 5
``tjw_hash_pair`` registers one-hot selects: for each bigram slot, the
nearest kept token two or more slots back, or else the working register. In
stage 6 a bigram slot ORs in its selected A part, XORs it with the B part
of the slot before and goes through the adds that form a token's indices,
so no stage is added. Slot 0 takes A and B from the working registers (the
last kept token and the A part of the one before it). The A part of a
flow's last kept token is kept in a second context slice of 22 bits, looked
up in stage 4, because it exists only in stage 6, after the carry slice is
written. Widening the carry slice instead would put a second bypass level
in the carry loop. A lookup waits for both slices, and ``ev_slice_wait``
counts the cycles in which either holds the beat.

Lane scheduler, lookup and scoring. The bigram bit rides in the token
record through the flattening, window and cut with nothing added.
``ev_tokens`` counts the issued lanes without it and ``ev_bigrams`` those
with it, both picked by the cut's one-hot select from counts made from
flops. The lookup stages the bit beside the image bit into hit bit 43, and
scoring leaves bigram lanes out of the per-piece token counts while their
scores, DICT_ERROR and SATURATED count like a token's.

Control. The loader keeps the two option words (``cfg_bigram``). A beat at
offset 0x18048 of an image writes its word instead of a codebook vector.
Per image, a bit set by a commit of that image marks that the next accepted
burst to it clears its word, as the burst's address is taken and ahead of
every beat of it. A commit and an accepted address never meet in one cycle,
because addresses are held while a commit is pending. Counter 43 adds
``ev_bigrams``.

Latency. The path stays at 44 cycles. A request end behind a last beat with
more than 8 lookups moves to a later lane group, which the latency targets
measure.

Virtual hosts
-------------

An image holds up to 16 dictionaries, one per virtual host, and every
request is scored with the dictionary of the vhost that its flow holds when
the request starts. The dictionary lookup XORs a salt of the lane's vhost
into each index, so the vhosts of an image share its partitions, and vhost 0
reads exactly what release 1.4 read. A flow's vhost comes from a binding
that the ingress holds until the flow's next ``ctx_init``, or is learned
from the Host header of the flow's previous request. The framer tags the
Host value bytes HOST, the tokenizer marks each request's first HOST token
as its key, and the hash engine matches the key against the alias table,
keeps each flow's vhost state and tags every lookup slot and marker. No
stage is added and every unit keeps its latency, so the path stays at 44
cycles.

Ingress. A flow's pending binding is one bit in flops beside its open bit,
cleared by reset, and its vhost and HTTP2 bit are one word of a 4,096 x 5
binding RAM (``tjw_ram_sp``). A beat accepted on ``s_axis_seg`` is looked up in the
next cycle from registers. The flow ID comes from the register that keeps
the flow of the last accepted beat, and it selects that flow's pending bit.
Only a beat that can start a segment is looked up (no segment is open at
the input, or it has ``first`` or ``open``, or its flow differs from the
beat before it), and when its pending bit is set the RAM is read in the
lookup cycle. The RAM is therefore read only under a set pending bit and
never before it was written. Each of the two input buffer entries keeps a
snapshot of the binding with its beat, which is the pending bit at the
lookup and the vhost that the RAM gives in the next cycle. The head beat
consumes its snapshot when it leaves with ``init``. It then carries the
bound bit and the vhost (``seg_bound``, ``seg_vhost``), the pending bit is
cleared and ``ev_binding`` counts it. A beat that leaves without ``init``
drops its snapshot, and the binding stays pending. Bindings are thus
consumed in acceptance order, however long the head waits for a repair, an
expire beat or a full output.

A beat that goes straight into entry 0 (the buffer was empty, or its only
beat was leaving) is the head in its own lookup cycle and can leave in that
cycle, before the RAM gives its vhost. It enters the output buffer with the
bound bit and a late mark, and the vhost joins it at the output, so the
ingress keeps its two cycles. The RAM gives that vhost in the cycle after
the beat entered the output buffer. If the beat is at the output then, the
vhost goes from the RAM output straight to ``seg_vhost``. Otherwise it
waits in a two-entry queue, and a late beat at the output takes the oldest.
Two entries are enough because the output buffer holds two beats. For
example, two one-beat opens of bound flows accepted in consecutive cycles
while the framer is not ready both wait in the output buffer, with their
vhosts in the queue.

Two marks keep the snapshots exact. A write to a flow marks the buffered
beats of that flow stale, because they were looked up before it, and a
stale snapshot that is consumed leaves the pending bit to the later write.
A beat looked up in entry 1 behind a beat of the same flow shares that
beat's snapshot and loses it when the one ahead consumes it, also when the
consumption is in the lookup cycle. A beat looked up after a consumption
sees the cleared bit. The input port's flow ID reaches only flops: the
input buffer, the flow register and the lookup flag, which a comparison
with the flow of the beat before decides.

The control unit holds a ``FLOW_BIND`` write on ``bind_valid``,
``bind_flow``, ``bind_vhost`` and ``bind_set`` until ``bind_done``. The
ingress writes the RAM (for a bind) and the pending bit on one clock edge
and raises ``bind_done`` for one cycle before that edge, in the cycle of
the write. A beat accepted in that cycle is therefore looked up after the
write, and every beat accepted earlier before it. A read has the RAM port
first. A bind that meets a read waits, and ``s_axis_seg_tready`` is low in
the next cycle. No beat is then looked up in the cycle after, so the write
takes the port then at the latest, and ``SLOW_INGRESS`` counts the cycle
with the input held. A request is thus answered in its first cycle or
after one or two cycles of waiting. A request in the cycle after an answer
waits a cycle, so a request that is still held there is not written twice.
The control unit drops ``bind_valid`` in that cycle, so in the block this
never delays a request. A cancel writes only the pending bit and never waits
for a read. When a consumption and a write to the same flow meet in one
cycle, the write is applied after the consumption, so its binding stays
pending. A later register write waits in the control unit's holding
registers until the binding is answered, because B responses leave in write
order, and reads go on meanwhile.

Framer. ``host`` is a fourth interpreted name. For every line that starts
after a line feed of the beat, the line tables find whether its name is
``host``, where its colon is, and which value bytes follow the colon up to
the line ending. The line carried in from earlier beats is matched by the
partial line's name state, which gains a Host hit bit, so the step knows
whether that line is already in a Host value or becomes a Host line at a
colon in this beat. The walk tags a byte of a header line HOST when it is
such a value byte, ``cfg_vhost_enable`` is set and the request is not
muted. Trailer lines are never tagged, and a discarded flow's bytes never
reach a header line.

For HOST_DUPLICATE the framer counts the Host lines of the open request to
two, as a seen bit and a duplicate bit. A table stage counts the Host
colons of the beat's header block with a pairwise tree, and the end records
carry the count of a request that is still open at the end of the beat. The
state step adds these to the carried count. The walk keeps the count byte
by byte and clears it at each request start, so each end marker takes the
duplicate bit as it stands at its end. The packing stage sets
``TJW_MK_HOST_DUPLICATE`` on end markers and on expire, close and check
markers from the same count. ``cfg_vhost_enable`` is sampled once per beat,
in the cycle of the state step, and the walk takes that sample with the
beat, so the tags and the count of one beat follow one setting. A Host line
counts only in a beat that samples the enable set. The slice grows from
189 to 192 bits, the two count bits and the partial line's Host hit bit.
The binding rides with the beat and leaves on the segment's first byte beat
(``byte_vhost``, ``byte_bound``), in the first piece when the packing stage
splits a beat.

Normalizer. Neither half has a rule for HDR that HOST would need, because
both treat every section but SEP and DROP alike, and a run ends at any
section change. The binding rides with ``init`` through the front half's
stages and the back half's stages K and M. The repacker keeps it with the
pool's first flag and puts it on the segment's first output beat only
(``norm_vhost``, ``norm_bound``), which holds ``init``.

Tokenizer. The HOST column is bit 5 of each ``DELIM_CLASS`` entry. One
function picks a byte's bit by its section for the delimiters,
``SECTION_MASK`` and the bigram masks, and HOST takes the HDR bit of the two
masks. As the beat enters stage D, the tokenizer lists its key candidates,
which are the first HOST end after each request end of the beat and the
first HOST end before the beat's first request end, with segmented prefix
scans over the ends. A candidate takes a slot whether it is kept or not, so
the prefix count, the piece cut and the marker positions count it, and a
key's slot is always ahead of its request's end marker. The last stage sets
``KEY`` on a candidate unless it lies before the beat's first request end
and the flow's key bit says that the request has its key already. The
carried token that ends at position 0 is a candidate when it is a HOST
token. A candidate that is neither kept nor the key leaves with ``KEEP``
and ``KEY`` clear, and the hash engine drops it.

A piece carries two keys at most, which is what the hash engine resolves.
Every candidate after a request end is its request's key, and the request
that is open at the beat's start counts as keyed whether or not its key
lies in the beat, so the cut needs no carried state. A thermometer count of
those candidates, beside the key scans, marks the second and the fourth,
and the beat is cut before each of them. A beat has four request ends at
most, so two cuts are enough. A key cut costs one more tokenizer cycle
(``SLOW_TOKENIZER``), and it needs two request ends and a third request's
Host value in 32 normalized bytes. The next piece starts at the key
token's last byte, and its slot numbers and marker positions count from
the key's slot. The numbers after a full piece and after a key cut are
both formed ahead of the late cut flag, which only picks one.

The key bit is the 27th bit of the tokenizer's slice. It is set once the
open request has had a HOST end and cleared at every request end and on
``init``. HOST bytes get ``member`` and ``start`` whatever ``SECTION_MASK``
says, so the hash engine runs its chains over every HOST token and can form
a key that is not kept. The binding leaves on the beat's first piece.

Hash engine. A flow's vhost state is kept in the second context slice, next
to the bigram share, because both are complete only in stage 6. It grows
that slice from 22 to 2 * DAW + 17 bits (39 at full size):

========== ==== ==========================================================
Field      Bits Meaning
========== ==== ==========================================================
flow vhost 4    Vhost that the flow's next request starts from
bound      1    The flow took a binding at its last ``init`` and learns
                nothing
started    1    The open request has had a slot or marker, so its vhost is
                fixed
used       4    Vhost used by the open request
absent     1    The open request is VHOST_ABSENT
seen       1    The open request has had its key
match      1    That key matched an alias
named      4    Vhost that the key named
========== ==== ==========================================================

On ``init`` the state starts from the binding on the segment's first beat
(``tok_vhost`` as the flow vhost and ``tok_bound`` as the bound bit) with
every other field clear. Otherwise it comes from the slice, or from the
working register when the segment follows one of the same flow, as the
bigram share does.

A beat can hold the end of one request, whole requests and the start of
another, and the engine gives each of them its vhost within the beat rather
than walking the slots. Stage 5 gives every slot and marker a one-hot
request index. Request r of the beat is the one after its r-th request-end
marker, so a beat has up to five requests. Markers are placed by slot count,
so slot k belongs to request r when exactly r end markers have a position of
at most k. A check marker ends nothing and moves no index. Stage 5 also
takes each request's image and NO_DICT from its first slot or marker, and
picks the beat's key slots (``TJW_TE_KEY`` without ``TJW_TE_BIGRAM``) in
slot order. For each key it notes its request, the markers of that request
that follow it, the later requests of the beat, and whether its request ends
in the beat. It also forms the key's whole 32-bit h1 from the slot's CRC-32
state (with the carry's advance XORed in when the key continues the carried
token, as for the slot itself), two byte steps for the length and the final
inversion. A slot's own length steps run in stage 6 and give only the index
bits, so each key has byte steps of its own in stage 5 and its h1 is in a
register when stage 6 begins.

Stage 6 compares each key's h1 with the 32 alias keys (valid and equal) and
picks the lowest hit with a priority mask. The winner's vhost and that
vhost's bits in both images' masks come out of the same AND-OR pick, so the
mask test of a learned vhost does not wait for a second select. Then every
request of the beat gets its vhost:

- Request 0 was open when the beat began. When it has started, it keeps its
  used vhost, and otherwise it starts from the flow vhost.
- A later request starts from the vhost named by the last key of the
  requests before it, or without one, from the vhost that request 0 named
  in an earlier beat, or else from the flow vhost. On a bound flow every
  request starts from the flow vhost.
- A request that starts from vhost v asks for v when ``cfg_vhost_enable``
  is set and for 0 when it is clear. It uses the vhost it asks for when it
  is NO_DICT or when its image's mask has that bit, and vhost 0 otherwise.
  It is VHOST_ABSENT when it falls back from a vhost other than 0.

Every slot takes its request's used vhost into ``TJW_TR_VHOST``, and a
key-only slot (``KEY`` without ``KEEP``) leaves valid, with ``TJW_TR_NULL``
set. Every marker takes its request's used vhost and absent bit and the Host
result so far, which is the state's when request 0 had its key in an earlier
beat, else that of a key ahead of the marker in its own request, else empty.
``TJW_MK_VHOST_MISMATCH`` is set when a key was seen and named another vhost
than the one used. The state written back holds, on an unbound flow, the
vhost named by the last key of a request that ended in the beat (request 0's
key from an earlier beat counts when request 0 ended), and the open
request's started bit, used vhost, absent bit and Host result.

As an example, take the 30-byte beat ``Host: a.io\r\n\r\nGET /v1
HTTP/1.1`` on an unbound flow whose previous request named vhost 1, with an
alias entry that names vhost 2 for ``a.io``, an image whose mask has vhosts
1 and 2, and no bigrams. Slot 0 holds the HDR token ``host`` and slot 1 the
key ``a.io``, both in request 0. The end marker has position 2, and slots 2
to 4 (``get``, ``v1`` and ``http``) belong to request 1, while ``1.1``
stays open into the next beat. Request 0 had started in an earlier beat with
vhost 1, so its marker leaves with vhost 1, the key's result (seen, match,
named 2) and VHOST_MISMATCH. The beat's only key belongs to request 0,
which ends in the beat, so request 1 starts from vhost 2 and its three slots carry vhost 2.
The state written back holds flow vhost 2, and request 1 as started with
vhost 2 and no key yet.

Stage 5 picks two keys per beat, and the tokenizer never puts a third into
one piece (see Tokenizer). A further key would be ignored, which would leave
its request without a Host result and its flow without learning, and the
hash engine's checker reports one.

The state update in stage 6 is a one-cycle loop, like the carry. The
working register feeds the start select, the flow vhost picks its mask bits,
and the used vhost of the open request goes back into the register. The
alias table, the masks and ``cfg_vhost_enable`` enter stage 6 straight from
the control unit's registers, and a request samples them once, in the beat
in which it starts.

Lane scheduler. The vhost and the null bit ride in the lane record through
the flattening, the window and the cut. A null lane takes a lane like any
slot, so the flattening and the cut still put one slot in one lane. The
counts of tokens and bigrams ahead of every window place leave null lanes
out, so ``ev_tokens`` and ``ev_bigrams`` count neither, and the counts are
still made from flops.

Dictionary lookup. In stage 1, each lane XORs ``salt(vhost, i)`` into
index i ahead of the address register. The salt is a constant case function
of the partition and the lane's four vhost bits, which returns the 11-bit
value of the specification's table, and the lane keeps its low DAW bits. So
each address bit gains one XOR with a function of four bits. A null lane
enables no memory read. Its flag is staged beside the read flag, and its hit
record leaves with ``TJW_HIT_NULL`` alone, so it raises no ECC event.

Scoring. A null lane gives no idf value and no count, so its products are
zero whatever its class bits say. DICT_ERROR is taken from counted lanes
only, so a null lane cannot set it either. Each record takes the marker's
vhost report into ``TJW_SR_VH`` and the marker's three vhost bits into
flags 11 to 13. The report comes whole with every marker, so the slice keeps
its 275 bits.

Decision. The verdict takes the record's report into bits 46:37.
``ev_verdict_vh`` is registered from the leaving verdict beside
``ev_verdict_flags``, which is now 14 bits wide.

Control. ``VHOST_CTRL`` drives ``cfg_vhost_enable``. The 32 alias entries
are flops (a 32-bit key, a valid bit and a vhost each), written word by
word and read back through a registered select of their own beside the
delimiter and counter selects, so a register read still takes three
cycles. ``DELIM_CLASS`` widens to six bits per byte, and reset fills the
HOST column from a function of the byte value. The loader keeps bits 15:1
of each image's second option word beside the first and clears them under
the same rule, and ``cfg_vhost_mask`` adds the constant bit 0. Counters 44
to 49 take one-bit steps, HOST_MATCHED and HOST_UNMATCHED from the seen and
match bits of ``ev_verdict_vh``, BINDINGS from ``ev_binding`` and the flag
counters from ``ev_verdict_flags``.

The records grow as follows.

================================== ============ ==============================================
Record                             Width        New fields
================================== ============ ==============================================
Marker (``TJW_MK_*``)              47           34 HOST_DUPLICATE (framer), 44:35 vhost report,
                                                45 VHOST_ABSENT, 46 VHOST_MISMATCH (hash engine)
Token record and lane (``TJW_TR``) 3 * DAW + 8  3 DAW + 6 : 3 DAW + 3 vhost, 3 DAW + 7 null
Hit record (``TJW_HIT_*``)         45           44 null
Score record (``TJW_SR_*``)        FW + 318     FW + 317 : FW + 308 vhost report, flags 11 to 13
Verdict                            384          46:37 vhost report, flags 11 to 13
================================== ============ ==============================================

The vhost report is ``{named, match, seen, used}`` (``TJW_VH_*``, 10 bits)
in every record that holds it.

New signals between the units:

===================================== ============ ==============================================
Signal                                From, to     Meaning
===================================== ============ ==============================================
``seg_vhost[3:0]``, ``seg_bound``     ingr, framer Binding consumed by an ``init`` segment, on its
                                                   first beat, and 0 elsewhere
``byte_vhost``, ``byte_bound``        framer, norm The same, on the first beat with ``init``
``norm_vhost``, ``norm_bound``        norm, tok    The same
``tok_vhost``, ``tok_bound``          tok, hash    The same, the flow's starting vhost state
``bind_valid``, ``bind_set``,         ctrl, ingr   A ``FLOW_BIND`` write (``bind_set`` 1 binds,
``bind_flow[FW-1:0]``,                             0 cancels), held until ``bind_done``
``bind_vhost[3:0]``
``bind_done``                         ingr, ctrl   One-cycle pulse in the cycle of the RAM write
                                                   and the pending bit's update
``ev_binding``                        ingr, ctrl   A binding consumed this cycle (``BINDINGS``)
``cfg_vhost_enable``                  ctrl, framer ``VHOST_CTRL`` bit 0
                                      and hash
``cfg_alias_key[1023:0]``,            ctrl, hash   Entry n: key in bits 32n+31:32n, valid in bit
``cfg_alias_valid[31:0]``,                         n, vhost in bits 4n+3:4n
``cfg_alias_vhost[127:0]``
``cfg_vhost_mask[31:0]``              ctrl, hash   Vhost mask of image i in bits 16i+15:16i, bit
                                                   0 of each set
``ev_verdict_vh[9:0]``                dec, ctrl    Vhost report of the verdict that left, for
                                                   counters 44 and 45
===================================== ============ ==============================================

Dictionary ECC and scrubbing
----------------------------

The loader encodes each partition word once into an 80-bit codeword and
sends it with a flip pattern and a lane mask, so every lane stores the same
codeword except where ``ECC_INJECT`` asks for errors. In the lookup, each
lane decodes its three words in stage 3, in the cycle after the read, ahead
of the AND and the level encoders, so the lookup keeps its three cycles.
The scrubber, ``tjw_dict_scrub``, sits inside the lookup. It claims a slot
when the lane scheduler issues no group, and it reads, writes and re-reads
through the lanes' own memory ports and decoders.

=================================== ============== ==================================================
Signal                              From, to       Meaning
=================================== ============== ==================================================
``dict_wr_valid``, ``_image``,      ctrl, lookup   One 80-bit codeword to partition ``part`` at
``_part``, ``_addr``, ``_data``                    ``addr`` of ``image`` in every lane
``dict_wr_flip[79:0]``,             ctrl, lookup   Lanes in ``flip_lanes`` store ``data ^ flip``
``dict_wr_flip_lanes[LANES-1:0]``
``dict_wr_wait``                    lookup, ctrl   Registered. While high, the loader presents no
                                                   write; every write presented while it is low is
                                                   taken
``dict_wr_idle``                    lookup, ctrl   No loader write is held inside the lookup; a
                                                   commit waits for it
``dict_valid[1:0]``                 ctrl, lookup   Image valid bits, for the scrubber's walk
``cfg_scrub_enable``,               ctrl, lookup   ``SCRUB_CTRL`` fields
``cfg_scrub_interval[15:0]``
``scrub_hold``                      lookup, lanes  Registered. The lane scheduler issues no group in
                                                   the cycle after it is high
``scrub_status_addr``, ``_image``,  lookup, ctrl   ``SCRUB_STATUS`` fields
``_visit``
``ev_ecc_corrected[3*LANES-1:0]``   lookup, ctrl   Lookup words corrected this cycle, bit
                                                   3 * lane + partition
``ev_ecc_uncorr[3*LANES-1:0]``      lookup, ctrl   Lookup words uncorrectable this cycle
``ev_scrub_corrected[3*LANES-1:0]`` lookup, ctrl   Copies logged as corrected by a first read
``ev_scrub_written[3*LANES-1:0]``   lookup, ctrl   Copies written back this cycle
``ev_scrub_persist[3*LANES-1:0]``   lookup, ctrl   Persistent faults found this cycle
``ev_scrub_uncorr[2:0]``            lookup, ctrl   Partitions that no lane could decode
``ev_scrub_pass``, ``_hold``        lookup, ctrl   A pass completed, a hold cycle
``ev_log_valid``, ``_multiple``,    lookup, ctrl   The cycle's log candidate (``TJW_LOG_*`` layout)
``ev_log_entry[27:0]``                             and whether the cycle had more than one error
=================================== ============== ==================================================

Every ``ev_`` signal is registered at its source and describes one cycle's
events. The control unit counts the bit vectors by population count, sets
the interrupt causes from them, and applies the log rules to the candidate.

Inside the lookup, each lane reads its memories in the cycle after a group
arrives and decodes the three words of the group's image in the next cycle,
with three ``tjw_ecc_decode`` instances behind the image select. The same
decoders serve the scrubber, so a scrub read needs no decoder of its own.
The scrubber decides on a slot in a cycle in which ``s_grp_valid`` is low,
and every lane registers the slot (read, write enable per partition, image
and address) next to its loader write register, so both reach the memories
in the following cycle. The log candidate is picked from the decoder
outputs in the decode cycle and registered with the events. The lookup and
the scrubber each pick theirs with a ``tjw_dict_log_pick``, which takes the
lowest copy of the more severe of two copy masks and packs the entry.

When a loader write is presented in the cycle in which the scrubber claims
a slot on the same image, the write goes into a one-entry holding register
instead of the lanes' write registers, and ``dict_wr_wait`` is high in the
next cycle, in which the held write goes out. The scrubber claims no slot on
the held write's image in that cycle, so no write is held twice. One entry
is enough because the loader presents nothing while ``dict_wr_wait`` is
high.

A visit moves through five phases: idle, first read in flight, waiting for
the write slot, waiting for the re-read slot, and re-read in flight. Read
results return two cycles after the slot. At the first read's results the
scrubber keeps, per partition, the corrected codeword of the lowest lane
that decodes in a reference register, and the copies that were not clean as
write enables. The write slot drives the reference register to the
memories' write data. A loader write to the visit's image that goes to the
lanes after the first read's slot marks the visit as dropped, or ends it at
once when it is waiting for a slot. The due timer is loaded with one less
than INTERVAL at every slot and when ``ENABLE`` rises. A counter of due
cycles without a slot raises ``scrub_hold`` in the 63rd, so the lane
scheduler leaves out the group of the 65th and the scrubber takes that
cycle.

The loader encodes a partition word when its high half leaves the beat
queue, and registers the codeword with its flip pattern and lane mask. A
word that meets ``dict_wr_wait`` stays in that output register and the queue
behind it stops. The queue has two entries and keeps its room in a register,
so ``s_axi_dict_wready`` stays a flop output and drops one cycle after the
queue fills. Codebook beats wait in the same queue, so nothing is reordered.
A commit takes effect once the loader is empty and ``dict_wr_idle`` is high,
and ``STATUS.LOADER_BUSY`` reads 1 until both hold. The error log applies a
clear before the cycle's candidate, so an error in the cycle of the clear
lands in the emptied entry. Its valid bit, overflow bit and entry change on
one clock edge, and a register read samples them in one cycle, so a read
sees the old or the new entry whole.

HTTP/2
------

An HTTP/2 flow leaves the ingress for ``tjw_h2`` instead of the framer, and
``tjw_h2`` sends the framer's byte beat, so everything from the normalizer on
sees requests in sections as before. Two things change downstream: the
per-request state is kept per context instead of per flow, and the
per-connection state of the hash engine and the scoring unit stays keyed by
the flow.

Contexts downstream
~~~~~~~~~~~~~~~~~~~

Every beat from the byte beat to the lane group carries a context
(``ctx``, ``TJW_CTX_W`` bits) beside its flow. Contexts 0 to 2^FW - 1 are the
flows' own, the stream contexts follow, and the last one
(2^FW + ``STREAM_CONTEXTS``) is the spare. An HTTP/1.1 segment has
``ctx`` = ``flow``. The normalizer's front and back slices, the tokenizer's
slice, the hash engine's two context slices and the scoring unit's slice are
keyed by ``ctx`` at 2^(FW+1) words. Two start flags travel with a segment's first
beat:

- ``init`` starts the context (every slice keyed by ``ctx`` starts from its
  initial value), as today;
- ``conn`` starts the connection (the state keyed by ``flow`` starts: the
  hash engine's connection vhost from the binding, and the scoring unit's
  HTTP/2 verdict counter at 0). ``vhost`` and ``bound`` ride with it.

An HTTP/1.1 segment sets both together, as its ``init`` did. ``tjw_h2`` sets
``conn`` once per connection, on an empty run of the connection's own
context with ``init`` as well, and ``init`` alone for every request that
starts on a context. A segment is one context run, so every unit's rule
"one context per segment" holds. The lane scheduler's pacing of segment
starts covers the scoring unit's number slice as well as its context slice,
because both are read and written in the same cycles and the pacing
compares flows (see Segment start pacing).

Hash engine. The vhost state of release 1.5 splits in two. A flow-keyed
slice holds the connection's vhost and bound bit, started by ``conn`` from
the binding and changed by learning at request ends. The context slice
holds the request's vhost, Host result and duplicate bit. At ``init`` the
request's vhost is copied from the connection's state. For HTTP/1.1 the
context is the flow's own, so the request's vhost also follows the
connection's after every request end, exactly as release 1.5 did.

Scoring. A marker with ``TJW_MK_H2`` takes its request number from a
flow-keyed slice of 16-bit counters, reset by ``conn``, and increments it
for every record that sends a verdict. Other markers keep the framer's
number. The stream ID and the three HTTP/2 flags go into the score record
(``TJW_SR_H2``, ``TJW_SR_STREAM``, flags 14 to 16). Whether a record sends
a verdict is known only in the judge stage, so the counter is kept like
EARLY_SENT: the working count and a store carry the record slots of the
group being judged whose sends they still have to add, and record 1 adds
record 0's send of its own group in the judge stage. That puts one
multiplexer level behind the fire on record 1's request number. A start
on the flow just left takes the working count, whatever its context.

Arbiter. ``tjw_byte_arbiter`` joins the framer's and ``tjw_h2``'s byte beats
in front of the normalizer. It switches only at a segment's end, so a
segment's beats are never interleaved with another's, and it alternates
between the two sources when both wait. Its output is a multiplexer on the
two skid buffers' registers, so the framer's path gains no cycle. The
multiplexer sits in front of the normalizer's entry logic, which finds the
surviving bytes ahead of its skid buffer, so that path gains one gate level.

Ingress. Each flow has a mode bit in flops beside its open and pending
bits, 1 for HTTP/2 and cleared by reset. A start decides it as its first
beat leaves the input buffer with ``init``: 0 while ``cfg_h2_enable`` is
low, otherwise the binding's HTTP2 bit when the start takes a binding, and
otherwise the preface check of the beat's first four valid bytes. Every beat
leaves with ``seg_h2``, and the top sends it to ``tjw_h2`` when it is set
and to the framer otherwise. A start's own segment carries the new mode, a
reopen's empty close beat the old one, and expire beats and a repair's
closing beat the flow's current mode. After a close the bit keeps the mode
of the life that ended.

Everything is decided from registers. The preface check reads the head
beat's data register. It matches each group of four bytes for every count of
valid bytes before the group and lets a parallel prefix of the groups'
counts pick the match, so ``tkeep`` may have any pattern and no count runs
through all 32 bytes. A late binding's HTTP2 bit joins its beat at the
output with the vhost, through the same queue. For that reason we write the
mode bit in the cycle after the start leaves, and reads of the bit in that
cycle take the value being written. The reads select with kept copies of the
head's and the sweep's flow IDs, so they put no load on the open bits'
select.

Two 8-bit counts hold the segments in flight on the two paths. A beat with
``first`` that leaves adds one on its path, and a done pulse from the path
takes one off. A start whose new mode differs from its flow's last mode
waits in the output register, with ``seg_valid`` low, until the old mode's
count is zero, and each cycle it waits counts in ``SLOW_INGRESS``. It waits
at the output rather than at the head because only there is a late binding's
bit known. Only such a start waits, but the ingress is in order, so the
beats behind it and the input port wait with it. For example, when an open
with the preface arrives on an HTTP/1.1 flow that has two segments in the
framer, the reopen's close beat goes to the framer as a third, and the new
start leaves for ``tjw_h2`` in the cycle after the third
``framer_seg_done``. The framer path is 12 cycles deep, so an 8-bit count
leaves a wide margin, and the ingress checker asserts that the counts never
wrap. The ingress keeps its two cycles.

=================== ============ ==============================================
Signal              From, to     Meaning
=================== ============ ==============================================
``seg_h2``          ingr, top    Mode of the beat's flow, 1 for HTTP/2
``cfg_h2_enable``   ctrl, ingr   ``H2_CTRL`` bit 0
``bind_http2``      ctrl, ingr   ``FLOW_BIND`` bit 30, beside ``bind_vhost``
``framer_seg_done`` arb, ingr    A framer segment's last beat left the arbiter
``h2_seg_done``     h2, ingr     ``tjw_h2`` has sent all of one input segment
=================== ============ ==============================================

Until ``tjw_h2`` and the arbiter's segment ends are in the block, every beat
goes to the framer, and the top reports each segment that the ingress sends
as done in the same cycle, so the counts stay zero and no start waits.

``tjw_h2``
~~~~~~~~~~

The unit is a pipeline of three stages joined by an item stream
(``rtl/tjw_h2.vh``): the frame layer ``tjw_h2_frame``, the HPACK decoder
``tjw_h2_hpack`` with its table pool ``tjw_h2_pool`` and Huffman decoder
``tjw_h2_huffman``, and the request builder ``tjw_h2_build``. Each keeps its
own connection slice keyed by the flow, loaded at an input segment's first
item and stored after its last, so a header block, a frame header or an
HPACK string can stop at any byte and go on in the flow's next segment.

Items. One item per cycle, valid/ready, in input order, each with the flow
ID beside it: ``START`` (the flow starts, with its binding), ``PREFACE``
(the preface completed), ``BLOCK`` (header block bytes, with the HEADERS
frame's stream and END_STREAM on its first bytes and END_HEADERS on its
last), ``DATA`` (payload bytes of one stream, END_STREAM after them),
``RST``, ``CLOSE`` (close, abort or reopen), ``EXPIRE`` and ``FRAME_ERR``.
The HPACK decoder turns each header block into ``BLOCK_START``, ``FIELD``
items (name or value bytes, up to 32 a cycle) and ``BLOCK_END``, or an
``HPACK_ERR``, and passes every other item on in order. Every input segment
makes at least one item, and its first and last carry ``SEG_FIRST`` and
``SEG_LAST``.

Frame layer. Checks the preface, finds frame headers, strips padding and
priority bytes, and checks what the frame alone decides (lengths, the
frame limit, PUSH_PROMISE, stream 0 rules, CONTINUATION placement, padding).
After a frame error it discards the flow's bytes until the next start. A
HEADERS frame opens its block at its header's last byte, so a bad pad
length sends the block's first item before the error. A beat passes five
stages:

============ ==================================================================
Stage        Work
============ ==================================================================
Input        Registered ready with a spare entry, as in the framer
Rank         Each kept byte's place in the packed beat (``tjw_framer_count``)
Pack         Kept bytes packed to the front. A segment's first beat reads its
             flow's state here or in the rank stage, and keeps the result
Work         One step per cycle over the beat, each making at most one item
Hold, output The newest item waits until the next item or the segment's end
             shows whether it carries ``SEG_LAST``
============ ==================================================================

As a beat enters the work stage we compute, for each of 32 places where a
frame header can start and complete (the eight bytes before the beat and
its first 24), what that header decides: its errors, whether the frame
ends in the beat, the next header's place, the bounds of its block or DATA
bytes and the lengths left for the next beat. A step picks the entry at its
cursor, so the loop from one header to the next is a 32-way select and a
few gates. The eight places before the beat come from a window of the
flow's last eight bytes, which the state carries, so a header cut at a beat
or segment end is read whole in the next beat.

The slice holds 198 bits: the cursor, the preface position, the window, the
open frame's class, flags, stream and remaining lengths, the open block's
stream and the error state. A first beat does not read while a beat of its
flow is ahead of it, and takes that beat's state as it loads instead. A
beat whose state was read in the cycle before it loads gets its window too
late for the entries, and if it starts inside a header it spends one step
finding those eight places again.

A beat of DATA payload alone takes one cycle. A beat takes one step for
each frame it holds a part of, so a beat with several frames is below the
specification's contract. These further steps are the frame layer's share
of ``SLOW_H2``, and so are the ``START`` step, a ``CLOSE`` after other
items, a pad length byte that begins a beat and the late window above. An item
leaves six cycles after its beat was taken at the earliest. A close on an empty
one-beat segment is marked ``REOPEN``, because the ingress's close before a
reopen is that beat and nothing else tells them apart.

HPACK decoder. ``tjw_h2_hpack`` has three stages. The walker
(``tjw_h2_hpack_parse``) cuts each header block into ops, one per cycle: a
block start or end, a field start with its index, a size update, the bytes
of one string within one item, or another item passed on. A literal with a
new name starts its field in the step that takes its name's first bytes.
The stage before the walker (``tjw_h2_hpack_scan``) decodes an integer and a
string header at each of the item's 32 positions, so a step only selects at
its position. An integer cut by the item's end is carried as a partial value
and finished in the first step of the flow's next item.

The table stage (``tjw_h2_hpack_table``) keeps each connection's copy and
turns ops into uops, one per cycle: an item with bytes from the op or the
static table, a read of a dynamic entry's name or value in 32-byte chunks, or
a write of an inserted entry's bytes at the ring's head, which for a name
taken from a dynamic entry is a copy. The descriptor of a dynamic reference
is read while its op waits in the stage before, so indexed fields leave at
one item per cycle. The pool stage (``tjw_h2_hpack_emit``) makes each uop's
access and sends the items. A copy writes two cycles after its read, and
that write takes the port ahead of the next uop's access, which waits a
cycle counted in ``SLOW_H2``.

An insertion writes its bytes as they come and evicts when its value ends,
in one cycle plus one per evicted entry, then writes its descriptor. It
never needs to evict for its name first, because the entries that stay and
the new entry together fit the limit, which is at most the slot, so the new
bytes only reach entries that the commit evicts. No reference comes between
a field's name and its value, and a name copied from an entry that the
insertion evicts is read before any byte is written, since reads lead
writes.

Huffman strings go through ``tjw_h2_huffman``. The table stage feeds a
string's coded bytes as its ops come and turns the decoded bytes back into
uops, and it takes the next op only after the string's last decoded bytes,
so each Huffman string costs the decoder's latency of about nine cycles,
counted in ``SLOW_H2``. At a segment end inside a string, the table stage
pauses it. The decoder sends what it can decode and hands back the up to
four bytes that hold the unfinished code with the bit where the code starts.
The slice keeps them, and the string's next bytes resume behind them.

The table pool ``tjw_h2_pool`` keeps entry bytes in 32 banks of one byte, byte
b of a slot's ring in bank b mod 32, so any 32 bytes of a ring, wrapping at
its end, are read or written in one cycle with an address per bank. It keeps
one descriptor (offset, name length and value length) per 32 bytes of pool,
so a slot's descriptor ring has a place for every entry it can hold. Free
slots are those not used since the slot size was set, counted, and those
returned, in a FIFO, so nothing is walked after reset. A slot from the FIFO
is answered one cycle later than a fresh one.

=========================== ============================ =======================
Memory                      Words x bits (full size)     Holds
=========================== ============================ =======================
Walker slice                2 banks of 2,048 x 47        parse phase, partial
                                                         integer or string
                                                         length, dead bit
Table slice                 2 banks of 2,048 x 164       the copy's pointers,
                                                         count, size, limits, an
                                                         insertion, a paused
                                                         Huffman string
Entry bytes                 32 banks of 16,384 x 8       slots' rings
Descriptors                 16,384 x 36                  slots' descriptor rings
Returned slots              2,048 x 11                   the slot FIFO
=========================== ============================ =======================

The unit bench measures, with no backpressure, one item per cycle for
indexed fields (static or dynamic), raw literals and 1,000-byte values from
the copy, 0.68 items per cycle for literals with incremental indexing (the
commit's cycle) and 0.15 for short Huffman literals. The first item leaves
11 cycles after its block item enters.

Request builder. Owns the connection's requests: the stream list, the
last stream, which request holds the connection's context, the open header
block's request, the context free list (``tjw_h2_ctx_pool``, a count of
contexts never used and a FIFO of returned ones, so nothing is walked after
reset), image sampling and references, request ends, connection ends and
errors found from the stream rules, the UNINSPECTED verdicts in the spare
context, and the request text of the specification, packed into byte beats
of one context run each, with the end and check markers.

The builder has three stages behind its input buffer. The scan stage looks
the connection up and classes the item's bytes: the first faulty name and
value bytes, the first ``?``, whether the bytes go on with or end each of
twelve names (the five pseudo-fields, the five connection-specific names,
``host`` and ``content-type``) at every offset 0 to 17, and the place of each
media type byte of a content-type value once blanks are dropped. The state
step then takes one item per cycle against the connection's 342-bit state
(four list records, the open block's request and the field in progress) and
only picks among those results with the offsets it carries. A close, an
expire or a connection error ends one request per cycle, list first, and
holds its item meanwhile. Each step hands at most one op to the pack stage: a
piece of one request's text (up to 32 data bytes, the ``: `` or ``host: ``
that follows a name, the SP or LF that follows a value, and the ``: `` in
front of the value of a field whose name was not resolved), perhaps with the
request's end marker. The pack stage lays an op out from lane 0, in two beats
when it passes 32 bytes, and keeps the last beat in a hold register until
the next op shows whether the run goes on, folding empty beats of the same
run into their neighbour. A run that ends with its request open gets its
check marker there, unless the op that ends it is one of a close, an expire
or a connection error. Both kinds of extra cycle
count in ``SLOW_H2``. The release sweep is judged on the active image of the
cycle before, and the list limit is registered, which keeps both ports off
the step's longest path.

Control. The five HTTP/2 registers are flops in the control unit and leave
it as the ``cfg_*`` signals below. An ``HPACK_SLOT`` write is refused like
an unmapped one (SLVERR, ``REG_ERRORS``, ``IRQ_REG_ERROR``) while
``slots_held`` is high or when the value is not a power of two from 256 to
4,096, so the slot size never changes under a held slot. The write is judged
in one cycle and takes effect at its end, so the pool must raise
``slots_held`` in the cycle in which it takes a slot, not a cycle later.
The builder's image references are added to the reference counts beside
the framer's, and both can acquire in one cycle. Like the framer's, the
builder's acquire must reach the control unit in the cycle after the one
that sampled the active image, because the three-cycle guard after a commit
relies on it. Counters 50 to 62 count the ``ev_h2_*`` events and 63 to 65
flags 14 to 16 of the leaving verdict. The unit's slice waits add to
``SLICE_WAITS``. Bytes that the unit drops after a connection error are not
counted, as the specification states.

Segment ends. The ingress holds a start that changes its flow's mode until
the old path has no segment in flight. On the framer's path a segment is
done when its last beat passes the arbiter. The HTTP/2 unit's segments do
not map one to one onto its output, so the builder counts the input
segments whose last item its step has taken and releases them one a cycle
as ``seg_done`` whenever its pack stage and output buffer are empty. That is
late but never early, and while the ingress holds its input the unit drains,
so a held start always goes.

Latency. The HTTP/2 path is longer than the framer's 12 cycles: an item
leaves the frame layer at least 6 cycles after its beat is taken, a block
item's first field leaves the HPACK decoder 11 cycles after it enters, and
the builder adds its input buffer, scan, step and pack stages. Each stage
also takes one item a cycle and a field is two items, so decoding queues
behind long header blocks. ``test_tjw_h2_review.test_latency_behind_an_expansion``
measured a verdict 74 cycles after a decoder at the contract's rates would
send the request's last byte, against 48, and it is a known failure. The
HTTP/1.1 path is unchanged at 44 cycles (``make test``, targets: worst
verdict 46 under the first target's load, as in release 1.5).

===================================== ============ ==============================================
Signal                                From, to     Meaning
===================================== ============ ==============================================
``cfg_h2_enable``                     ctrl, ingr   ``H2_CTRL`` bit 0
``cfg_hpack_slot[12:0]``              ctrl, h2     ``HPACK_SLOT``
``cfg_table_limit[31:0]``             ctrl, h2     ``H2_TABLE_LIMIT``
``cfg_max_frame[23:0]``               ctrl, h2     ``H2_MAX_FRAME``
``cfg_list_limit[31:0]``              ctrl, h2     ``H2_LIST_LIMIT``
``slots_held``                        h2, ctrl     A table slot is held, or taken this cycle
``bind_http2``                        ctrl, ingr   ``FLOW_BIND`` bit 30, beside ``bind_vhost``
``h2_img_acquire``, ``_image``        h2, ctrl     A request took a reference this cycle
``ev_h2_*``, ``ev_slow_h2[1:0]``      h2, ctrl     Counters 50 to 62, summed over the unit's
                                                   stages
``seg_done``                          h2, ingr     The HTTP/2 unit has sent all of one input
                                                   segment (released when its output has drained)
``ev_h2_slice_wait``                  h2, ctrl     A stage of the unit waited for its slice
                                                   (``SLICE_WAITS``)
===================================== ============ ==============================================

Timing
------

The layout estimate of ``make synth`` has met 2.604 ns at every release:
2 ps to spare at release 1.0, 11 ps at 1.1, 9 ps at 1.2, 40 ps at 1.3,
34 ps at 1.4 and 30 ps at 1.5. Full-size synthesis now bars the cells that
the layout flow bars (``*x1p*``, ``*xp*``, ``SDF*`` and ``ICG*``), as the
layout-size synthesis always did, so its netlist is one that the layout
could take. With that bar and the HTTP/2 unit in the block the estimate
meets the clock with 8 ps to spare (1,065,501 cells, 152,455 of them
registers, 1,947,474 um2 with 537 fakeram7_2048x39 and 4 fakeram7_256x32
macros). Before any repair, with ideal clocks and wire loads estimated from
the whole chip, four units show negative slack. These figures move by a few
hundred picoseconds from run to run for logic that did not change, so only
large moves mean much. A run on the RTL just before the tokenizer's last
change (one mux level in its piece check) met the clock with 1 ps to spare
and gave the HTTP/2 unit -3 ps and the lane scheduler -134 ps.

================= ========== ======== ==========================================
Unit              Slack (ps) 1.5 (ps) Worst path
================= ========== ======== ==========================================
framer            -460       -788     Walk side registers into the next walk's
                                      state
normalizer        -312       -592     Back slice's stored flow into stage M's
                                      distances
HTTP/2            -140                Request builder state into itself
tokenizer         -109       -112     Key cut register into a prefix register
lane scheduler    +52        -433     Hash engine's output register into the
                                      input register
ingress           +122       +102     Input segment flow into a pending bit
hash engine       +276       -38      Key h1 register into the output buffer
scoring           +342       +109     Stage 3 switch flag into the working
                                      state
decision          +345       +50      Scoring unit's record register into the
                                      FIFO
dictionary lookup +434       +157     A lane's image read flag into the error
                                      log
control           +595       -184     ``s_axi_dict_awaddr`` into the loader's
                                      vhost masks
================= ========== ======== ==========================================

The 1.5 column is from the release 1.5 run, which had no cell bar, except
the ingress's, from a run after its binding lookup moved to a register. The
byte arbiter's own endpoints all have more than 1,100 ps to spare, and its
worst paths end in the normalizer's input buffer (+367 ps in the run before).

The ingress takes the flow ID for the binding lookup from a register in the
cycle after acceptance, the RAM is read in that cycle, and a vhost that
comes after its beat left the input buffer joins it at the output (see
Virtual hosts). The port's flow ID reaches only flops, and the ingress keeps
its two cycles, so the path stays at 44 cycles. The mode bit adds about
4,200 registers to the ingress at full size (the 4,096 bits, the counts and
the copies of the flow IDs). Its worst paths are the 4,096-way writes of the
pending and open bits, which would want a register stage in front if the
figure before repair had to rise.

The judge stage of the early verdict has no register of its own: the two
``tjw_winner`` instances work from the scoring unit's record registers
straight into the decision unit's FIFO write enables and output register,
which keeps the request-end path at 44 cycles. It stays unregistered while
the layout estimate and the layout at layout size meet the clock, because
timing is judged after repair. If a whole-chip layout misses there, the
judged records can be registered in the scoring unit (path 45 cycles), or
only the FIFO writes can go through a register.

The normalizer's back half is the worst path of its unit: from stage M's
registers and the back slice's result, which stage M uses without a
register of its own, through the joined tail's survivor count into the
distances and the repacker's dead-lane drop. Restructurings of stage M
reached -266 ps in the back half's own synthesis without helping the
repacker path. Closing it needs a parallel survivor count that synthesis
keeps or one more cycle.

The hash engine and the framer's pack stage take their output buffer's
ready before its ``rst_n`` gate (``s_ready_ungated`` of ``tjw_skid``). The
dictionary lookup's error log selection across 24 decoded copies is its
worst path, and it could move one cycle later, since the log is not on the
verdict path. ``rst_n`` has the same 800 ps input budget as every other
input and gates the valid and ready of every skid buffer, so it starts
some handshake and enable paths.

The context slice keeps copies of its port registers per macro through a
synthesis keep attribute, so each macro gets its own address mux and enable
gates.

Layout at layout size, from ``make pnr`` (slacks in ps at the slow corner
WC and the fast corner BC). Each unit gets its own 800 ps budget at every
port, so the judge path between the scoring and the decision unit is
checked in two halves. The sum of the two routed arrivals at release 1.3
was 2,653 ps against 2,807 ps required, about +154 ps, an estimate and not
a sign-off figure.

================= ======= ====== ====== === ======== ======= ======== ======= ======
Unit              Cells   Macros Routed DRC Setup WC Hold WC Setup BC Hold BC Proved
================= ======= ====== ====== === ======== ======= ======== ======= ======
ingress           15,318  0      yes    0   772      33      889      29      yes
framer            168,996 6      yes    0   222      52      668      16      yes
HTTP/2            179,884 160    yes    0   260      1       690      12      yes
byte arbiter      861     0      yes    0   887      68      948      54      yes
normalizer        99,295  4      yes    0   177      66      673      15      yes
tokenizer         70,672  2      yes    0   292      58      780      13      yes
hash engine       151,269 4      yes    0   528      53      808      10      yes
lane scheduler    135,981 0      yes    0   149      72      891      33      yes
dictionary lookup 30,181  96     yes    0   125      52      1,083    23      yes
scoring           67,315  4      yes    0   191      50      995      20      yes
decision          87,154  0      yes    0   784      69      930      31      yes
control           37,920  0      yes    0   828      49      915      30      yes
================= ======= ====== ====== === ======== ======= ======== ======= ======

Every unit that the top instantiates was laid out from the RTL of this
change, and each routed netlist is proved equal to its RTL. The byte
arbiter is 861 cells behind 2,525 pins, so its outline (70 um square) is
set by its pins and not by the utilization. The HTTP/2 unit's hold slack at
WC is 1 ps, above zero but below the 10 ps that hold repair aims for. The
hash engine's second context slice has 128 x 35 bits per bank at layout
size, past the 4,096 bits at which the RAM wrapper uses a macro, so it takes
two macros.

RAMs
----

All memories are instances of ``tjw_ram_sp`` (one port, no write mask,
one-cycle read). Its simulation model is ours. For synthesis, arrays over
4,096 bits are tiled onto the PDK's fakeram macros and smaller arrays become
flops.

==================== ======================== ========= =========================
RAM                  Words x bits (full size) Instances Macros at full size
==================== ======================== ========= =========================
Dictionary partition 2,048 x 80               48        3 x fakeram7_2048x39 each
Framer slice         2 banks of 2,048 x 192   1         2 x 5
Score slice          2 banks of 4,096 x 275   1         2 x 16
Request numbers      2 banks of 2,048 x 16    1         2 x 1
Hash context slices  2 banks of 4,096 x 64    1 each    2 x 4 and 2 x 2
                     and 38
Connection vhosts    2 banks of 2,048 x 5     1         2 x 1
Tokenizer slice      2 banks of 4,096 x 27    1         2 x 2
Normalizer front and 2 banks of 4,096 x 74    1 each    2 x 4 and 2 x 6
back slices          and 82
Flow bindings        4,096 x 5                1         2 x 1
==================== ======================== ========= =========================

The slices from the normalizer to the scoring unit are keyed by the
context, at twice the words of the flow-keyed ones. The stream contexts use
513 words of each bank's upper 2,048, but the wrapper tiles whole rows of
one macro shape, so that row is full size. A trim to 256-word macros is
left for later.

The binding RAM is tiled like any other array over 4,096 bits, so at full
size it takes two fakeram7_2048x39 and uses 5 bits of each, and at layout
size its 1,280 bits are flops. The pending and mode bits are flops at both
sizes.

The request's vhost state fills the hash engine's second slice to 38 of the
39 bits of a fakeram7_2048x39 at full size. At layout size that slice is
256 words of 34 bits per bank, which takes one fakeram7_256x34, and the
connection vhosts, 128 words of 5 bits per bank, are flops.

With ``COPY_PINS`` set, each macro gets its own copy of the gates ahead of
its address, enable and write-enable pins. The context slices set it, and
the dictionary partitions, with three macros each (144 in all), do not.

Counters
--------

The 66 event counters are 64 bits wide, held as a low and a high 32-bit
register. Each counter adds in four 16-bit pieces. A piece's carry reaches
the next piece one cycle later through a carry register, so no carry chain
is longer than 16 bits. The value of a counter is therefore its two words
plus up to three pending carries (into bits 16, 32 and 48). The largest
step is 64 per cycle (``DISCARDED_BYTES`` when the framer and the HTTP/2
unit each discard a full beat), so the lowest piece never carries in two
cycles running, but the read path doesn't rely on that.

Every counter adds a registered step. The four word counters
(``ECC_CORRECTED``, ``ECC_UNCORR``, ``SCRUB_WRITTEN`` and ``SCRUB_PERSIST``)
count the set bits of a ``3 * LANES`` bit event vector, up to 24 per cycle.
A first register holds a 2-bit count per lane, and the sum of the lane
counts is the step, so these events reach their counters one cycle later
than others and the population count stays off the counter's add path.

A counter read captures both words and the pending carries of the counter
in one cycle. The counter is picked by a one-hot register that is set when
the read address is taken, so the 66-way select is plain AND-OR logic with
no address decode in front of it. Counters 64 and 65 lie past byte address
0x9FF, so the counter page is decoded from address bits 11:10 and the pick
from bits 9:3. The low word is returned with the carry
into bit 16 added. A low word read also loads the high word latch, with the
other carries and the low word's wrap added. The latch finishes its upper half one cycle
later, which is early enough because the next read is answered at least
three cycles after that. Software sees the same values at the same times
as with a plain 64-bit counter.
