Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and who worked concrete cases through it. A
second reading of the plan added five cases, and one more was found while the
control unit was designed. The dictionary's error-correcting code and
scrubber were planned later and reviewed the same way, which added five
rows, and so was the nested percent, overlong UTF-8 and character-reference
decoding, which added five more. The early verdict added two, term
bigrams five, per-virtual-host dictionaries four, and HTTP/2 with HPACK
decoding eight. The last two rows are faults of the built design under the
first throughput target's load. Each row below is a case that
broke the plan as it stood, with the change that was made and the run that
now covers it. Test names are cocotb tests under ``dv/tests`` (run by
``make test``) unless a proof is named.

.. list-table::
   :header-rows: 1
   :widths: 32 8 32 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A POST whose body ends in a token (``cmd=cat+/etc/passwd``) and no
       further traffic. The token is still open at the request end, so the
       verdict waits for more data or the token is charged to the next
       request.
     - serious
     - A request-end marker always ends the open token first, and the token
       belongs to the ending request. The normalizer flushes partial beats
       when no input follows.
     - ``test_body_ends_in_token`` (also a line cut by MALFORMED_LINE in
       mid-token), verdict latency checked against 48 cycles
   * - Credits counted per lane group while a group makes zero to two score
       records. With the verdict port stalled, two-end groups overflow the
       decision FIFO and groups without ends never return credits.
     - serious
     - Credits are counted in score records, one spent per marker issued and
       one returned per record popped.
     - ``test_verdict_port_stalls``, credit assertions in the lane scheduler
       and decision checkers
   * - After backpressure, one-group segments of flows of one bank reach the
       scoring unit on consecutive cycles. Reads take the bank every cycle,
       write-backs cannot retire, and state is lost. A stalled front stage
       can also starve its own write-back.
     - serious
     - Segment starts are at least two cycles apart (now paced by a store
       count, see the last row). A full write buffer takes the port ahead of
       the read and the stage waits a cycle.
     - ``test_same_bank_burst``, the context-slice proof (``make formal``,
       full buffer included, and the paced case that never waits)
   * - Traffic in the first cycle after reset reads dictionary words that
       were never written, and a reset in the middle of a load leaves a
       half-written image live.
     - serious
     - A valid bit per image, cleared by reset and set by commit. Requests
       that start with no active image do no lookups and are flagged
       NO_DICT. Writes go only to invalid images or to inactive ones without
       references.
     - ``test_first_cycle_after_reset``, ``test_reset_mid_load``
   * - A slow client keeps a request open on image 0 after a commit to image
       1, so image 0 can never be reloaded.
     - serious
     - ``DICT_RELEASE`` sweeps the open flows. A request holding the inactive
       image ends with TRUNCATED and EXPIRED, and its remaining bytes are
       muted so that later requests are classified normally.
     - ``test_commit_with_open_requests``
   * - One-character tokens in 1,460-byte segments fill lane groups only to
       the segment end, which gives 49.6% of line rate.
     - serious
     - A lane group carries one segment switch, so groups fill across segment
       ends.
     - ``test_one_character_tokens``
   * - A chunked form body ``4\r\nq=%2\r\n6\r\n7or1=1\r\n0\r\n\r\n``. Treating
       chunk framing as a section change emits ``%2`` literally and loses the
       SQL token.
     - serious
     - DROP bytes are removed before decoding and tokenizing, and an escape
       cut by a segment end inside chunk framing is held in the slice.
     - ``test_escape_split_by_chunk_framing``
   * - ``GET /s?q=%E9t%E9`` decodes to 3 bytes in hardware and to 7 with a
       UTF-8 decoder, so hashes differ from the dictionary builder.
     - moderate
     - Decoding is bytewise, as ``urllib.parse.unquote_to_bytes``, in the
       block, the model and the builder.
     - ``test_non_utf8_escapes``, model self-tests
   * - A 9,000-byte Cookie line ends request 0 with MALFORMED_LINE, and the
       discard that followed left every later request of the flow without a
       verdict.
     - serious
     - After MALFORMED_LINE the rest of the request is muted but still
       framed, and the next request is classified normally. Only a lost body
       length discards the flow.
     - ``test_long_cookie_then_injection``
   * - A chunked body ending in ``union`` and a trailer ``select: 1``. With
       the chunk framing removed, the two tokens join into ``unionselect``.
     - moderate
     - A change of section always ends a token.
     - ``test_chunk_then_trailer``
   * - A release sweep injects another flow's expire beat inside a segment
       that has a gap in ``tvalid``, so later stages frame the rest of the
       segment with the wrong flow's state.
     - serious
     - Expire beats go only between segments, and the sweep holds off the
       next segment for a cycle to make progress under load.
     - ``test_release_during_tvalid_gap``, ``test_release_under_load``,
       ingress checker assertion on expire placement
   * - ``Transfer-Encoding: gzip`` then ``Transfer-Encoding: chunked``, or two
       differing ``Content-Length`` lines followed by a chunked coding. Judged
       line by line these discard the flow, judged at the end they are valid.
     - moderate
     - The body length is judged once at the blank line, and a final chunked
       coding wins over any Content-Length error.
     - ``test_transfer_encoding_lines``
   * - A token longer than 65,535 bytes has no defined length, so the
       minimum-length check and the hash differ between readings.
     - moderate
     - The length saturates at 65,535, and that value is used for the check
       and the two hashed length bytes.
     - ``test_huge_tokens``, hash unit testbench
   * - The framer samples the active image and its reference arrives later.
       A commit in between lets the loader accept a write to the old image
       while a request that took it is still uncounted. A first fix counted
       the reference in the framer's packing stage and held writes off for
       six cycles after a switch, but the stages after the sample stall
       under backpressure, and a commit under full load saw references of
       the old image arrive six cycles after the switch.
     - serious
     - The framer counts the requests that start in a beat at its state
       step, which samples the image, and reports them one cycle later
       whatever the backpressure. The loader refuses writes to the old
       image for three cycles after a switch, one more than that delay.
     - ``test_commit_under_load``, bound control checker assertions on the
       reference delay and on writes to referenced images, and the framer
       checker's comparison of the step's count with the walk's starts
   * - Lane 5, partition 1, address 0x123 holds a data bit stuck at 1. Every
       scrub read finds the copy correctable and the write-back can't fix
       it, so a scrubber that moves on only after a clean read stays at that
       address. No other word is scrubbed again, the correction count and
       interrupt never stop, and a forced hold every 65 cycles costs about
       1.5% of lane group cycles.
     - serious
     - A visit reads, writes back and reads once more. A copy that is still
       not clean is a persistent fault, counted and logged once, and the
       walk moves on. Every slot after a visit's first waits for the next
       interval.
     - ``test_stuck_bit_under_load`` (the testbench deposits the bad bit
       back into the lane's memory array after every write), scrubber
       checker assertion on hold spacing
   * - The corrected-error interrupt is off. A lookup corrects a word, which
       takes the log, and software never clears it. Later the scrubber finds
       an uncorrectable word in image 1 and ``irq`` rises, but the log still
       shows the corrected word, so software can't tell which image to
       reload. The same happens within one cycle when a lower lane holds the
       corrected word.
     - moderate
     - An uncorrectable error takes the entry over a held corrected or
       persistent one. Within a cycle the most severe kind wins, then the
       lookup, then the lowest lane and partition. A sticky overflow bit
       says an error was lost.
     - ``test_log_priority_and_overflow``, control checker assertions on the
       log rules
   * - Image 1 is valid and inactive and is reloaded at full rate while
       traffic leaves no natural slots. Every forced slot for image 1 meets a
       loader write, which the scrubber must not touch, so holds come every
       65 cycles for the whole load and scrubbing of the active image
       stalls.
     - moderate
     - In a slot that the scrubber uses for image i, a loader write to image
       i waits one cycle, and ``s_axi_dict`` back-pressures for it.
     - ``test_reload_inactive_image_at_full_load``, the scrubber proof of
       port exclusion (``make formal``)
   * - A token reads corrected words in partitions 0 and 2, and a counter
       defined in words counts 1 from a per-lane bit. An address with one
       uncorrectable copy and correctable copies in two other lanes is read
       again until clean, counting and interrupting for the bad copy on
       every read.
     - moderate
     - The hit record carries a corrected and an uncorrectable bit per lane
       and partition, counted by population count. Lanes hold copies, so the
       scrubber repairs any copy from the lowest lane that decodes, and a
       partition is uncorrectable only when no copy decodes. It is counted
       and logged once, on the visit's first read.
     - ``test_errors_in_several_lanes``, ``test_repair_single_and_double_under_load``
   * - The plan quoted a 44-cycle path while its unit budgets add to 39, and
       gave the number of unused macro bits per partition wrongly.
     - moderate
     - The built path is 44 cycles with the worst measured at 46 of 48, and
       a partition is three 39-bit macros with 37 bits unused.
     - ``test_accept_rate_and_latency_default_interval`` and
       ``test_accept_rate_and_latency_short_interval``
   * - A QUERY run ends in ``%25%34`` and the flow closes. One rule of the
       plan emitted a held escape literally (``%25%34``), another decoded it
       as far as the rules allow (``%4``), and likewise ``&#65`` at a run
       end (``&#65`` or ``a``). The model and the RTL could disagree, and
       the token hashes with them.
     - moderate
     - One rule: the steps apply to each run as it ends, whatever ends it
       (a section change, a request end, a close, an abort, a reopen, a
       release or a malformed line), and a cut sequence is decoded as far as
       the rules allow.
     - ``test_tjw_encoded.test_undecided_tails`` (every prefix cut by a
       section change, a request end, a close, an abort, a reopen and a
       beat end), ``test_tjw_encoded.test_sequences_left_literal``,
       unit/normalizer ``test_run_cuts``, unit/normalizer_back
       ``test_tail_flush``
   * - Flow A's QUERY segment ends in ``%2``, held in the slice. A release
       sweep sends A an expire beat, but A's request holds the active image,
       so no request ends. Flushing the tail on the expire beat sends
       ``%2`` literally, and the next segment's ``7`` makes ``%27`` where
       ``'`` was due. The same happens to ``&#6`` then ``5;``.
     - moderate
     - Only a section change or a request-end marker ends a run and flushes
       its tails. An expire beat that ends no request leaves both slices as
       they are.
     - ``test_tjw_encoded.test_release_with_held_tails``, unit/normalizer
       ``test_expire_between_segments``
   * - QUERY in 64-byte segments interleaved with other flows. Segment 1
       ends in ``&#0000065`` (held), segment 2 starts with ``5``, so the
       reference stays literal and the output is 9 + 64 bytes, three beats
       from two. At a segment end the residual and the chunk make three
       beats in one cycle, one more than the repacker can send. The plan's
       "one beat per cycle on any input" was false.
     - moderate
     - A segment may leave with one output beat more than it brought. The
       repacker holds its input while it holds more than it can send, and
       these cycles are a full-rate exception (``SLOW_NORMALIZER``).
     - ``test_tjw_encoded.test_longest_tails_every_segment``, the
       ``test_stall_count`` tests of unit/normalizer and
       unit/normalizer_back, the back half's checker assertions on the
       stall
   * - Latency: 44 + 3 - 2 = 45 cycles, and 48 at the shortest scrub
       interval, with no margin. Two of the four candidates for cycles back
       were inside the normalizer and were already needed to hold its growth
       to 3.
     - moderate
     - The normalizer's growth of at most 3 cycles is counted after its own
       savings, and the cycles back come from the decision and scoring
       units, which had room in full-size synthesis.
     - ``test_tjw_targets.test_accept_rate_and_latency`` and
       ``test_tjw_scrub_targets`` at both intervals, all with ``NORM_CTRL``
       set to 7, and ``make synth``
   * - With ``NORM_CTRL`` reset to all enables on, ``/a%2541`` gives ``aa``
       after reset instead of release 1.1's ``a%41``, and an image built by
       the release 1.1 dictionary builder no longer matches the tokens.
     - moderate
     - ``NORM_CTRL`` resets to 0, the release 1.1 behaviour. The dictionary
       builder takes the same three settings as options, default off, and
       software sets both together.
     - Every release 1.1 test at the reset setting (``make test``), the
       model's ``urllib.parse`` checks, ``test_tjw_encoded.test_random_at_every_setting``
   * - ``EARLY_CTRL`` = 0xFE. Request 7 of flow 0x2A1 is a form body in two
       back-to-back segments, S1 (1,460 bytes with an SQL-injection string)
       and S2 (40 bytes that end the request). The plan put the next segment
       two cycles after the check, but that spacing runs from segment start
       to segment start, so one lane group can hold S1's last tokens, the
       check, a switch to S2, S2's tokens and the end. The end is scored
       before the check's result is known, so request 7 gets a second
       verdict, and if the late result lands after the end cleared the bit,
       request 8 inherits it and gets none. An expire, close, abort, reopen
       or repair beat right after S1 does the same.
     - serious
     - The check's result governs every later marker of its request from
       the same group on. The scoring unit forwards it to a marker behind it
       in the same group, to the next group and to the flow's working state,
       and the flow's slice is written back with the judged bit, which joins
       the store in the cycle it is judged.
     - ``test_tjw_early.test_check_then_end`` (the end in the same group,
       the next and the one after), ``test_tjw_early.test_beats_after_a_check``
       (expire, close, abort, reopen and repair beats),
       ``test_tjw_early.test_one_flow_at_full_rate``,
       ``test_tjw_early.test_every_end_after_an_early_verdict``, unit/score
       ``test_check_cases``, ``formal/early``
   * - A no-verdict record must not enter the verdict FIFO, so a check's
       result must be known before its record leaves the scoring unit.
       Judging it there adds one or two stages to the scoring unit's
       fixed-latency pipeline, so every request end gets later too (path 45
       or 46, worst 48 or 49 at the shortest scrub interval), and the credit
       round trip grows past the FIFO's cover.
     - serious
     - Every record is judged in the scoring unit right after the
       accumulate (``tjw_winner``, one per record slot), and the decision
       unit's threshold and compare stage is gone, so the path stays at 44
       cycles. ``THRESH`` is sampled by the scoring unit. The judge stage's
       result goes straight into the decision unit's FIFO and output
       register, so the credit round trip keeps its length and 64 credits
       still cover it.
     - ``test_tjw_early.test_stalled_port_uses_every_credit``, the targets
       with ``EARLY_CTRL`` = 0xFE at both scrub intervals
       (``test_tjw_targets``, ``test_tjw_scrub_targets``), the decision
       checker's credit assertion, ``formal/decision``
   * - 4,096 flows send 1,460-byte form bodies of 3-byte names and values
       (``usr=abc&pwd=xyz&...``): 8 token ends in every beat, within the
       first throughput target's condition, and every token paired under a
       bigram image. That is 16 lookups a beat, two lane groups, so the
       input runs at half rate, the 1% allowance is gone after a few such
       segments, and verdicts wait longer. The plan had assumed the corpus
       load's 5 lookups a beat.
     - serious
     - No design with 8 lanes avoids this, so it is stated in the
       specification's throughput note and listed against the first target
       for bigram images. The corpus load must still reach 99% and 48
       cycles with bigrams on, and a stress run measures the bound.
     - ``test_tjw_bigram_targets.test_accept_rate_and_latency`` and
       ``test_accept_rate_and_latency_short_interval`` (bigram image in all
       sections, minimum length 2, ``NORM_CTRL`` = 7),
       ``test_tjw_bigram_targets.test_paired_token_stress`` (figures in the
       README's known issues)
   * - The plan allowed a hash stage for the bigram indices if a cycle came
       back elsewhere, but no unit has one left, and with a last beat of
       more than 8 lookups moving its request end to a later group, the
       worst verdict at the shortest scrub interval reaches 48. Any added
       stage makes it 49.
     - serious
     - No stage is added. The bigram's CRCs are fixed XORs of the two
       tokens' hashes, formed per slot in the hash engine's index stage from
       parts made one stage earlier, and then go through a token's adds.
       The path stays at 44 cycles.
     - ``make synth`` (the hash engine's figure before repair beside
       release 1.3's), the path stated in ``doc/microarchitecture.rst``,
       the worst latency of ``test_tjw_bigram_targets`` at both scrub
       intervals, unit/hash
   * - With each token record carrying an optional bigram, the lane
       scheduler's flattening, its failing path before repair, would need
       a 16-way prefix count of one-or-two lookups ahead of its slot
       shifter, which does not close at 384 MHz without a stage.
     - serious
     - The tokenizer gives every lookup its own slot, a bigram in the slot
       right after its token, at most 16 a beat, and places markers by
       slot count. The hash engine fills the bigram slots, and the lane
       scheduler takes slots one to one as before.
     - ``make synth`` (the lane scheduler's figure before repair),
       ``test_tjw_bigram.test_dense_lookup_beats`` (beats of exactly 16 and
       of 17 to 22 lookups, the most a 32-byte beat holds, with request ends
       and checks among them),
       unit/tokenizer ``test_bigram_slot_counts``, unit/lane_sched,
       ``formal/lane_sched`` with the bigram bit
   * - A body ``a b c d ...`` under an image built with a minimum length of 1:
       16 one-character tokens a beat, all paired across beats, is 32
       lookups a beat and four groups, 25% of line rate against the 50%
       one-character target, which has no configuration exception.
     - serious
     - The bigram minimum length counts as 2 for any value below 2, in the
       RTL and the model, and the builder refuses less. One-character
       tokens never pair.
     - ``test_tjw_bigram_targets.test_one_character_tokens`` and
       ``test_one_character_tokens_short_interval`` with a bigram image in
       all sections, ``test_tjw_bigram.test_option_minimum_length``
       (minimum lengths 0, 1 and 2)
   * - Image 1 held a bigram image. Software reloads it with a release 1.3
       file, which ends at 0x18047 and never writes the option word, and
       commits. Only reset cleared the word, so the new image forms
       bigrams whose lookups hit Bloom false positives and change the
       scores, and a model that reads a missing word as 0 disagrees.
     - moderate
     - The option word is cleared by reset and when the first burst to its
       image after that image's last commit is accepted.
     - ``test_tjw_bigram.test_release_13_reload``,
       ``test_tjw_bigram_control.test_option_word_clearing``, the control
       checker's clearing assertions
   * - Connection A on flow 0x2A1 (open, one request, close) is accepted
       while the verdict port is held off, so its first beat waits in the
       framer. Software writes ``FLOW_BIND`` for the next connection B,
       gets the answer and hands over B's open. If the binding were taken
       where the flow's state starts, in the hash engine, A's first beat
       would reach it first and take B's binding, and the model could not
       tell who wins.
     - serious
     - The ingress keeps the pending bits and the binding RAM and consumes
       a binding at the segment it marks ``ctx_init``, in acceptance order.
       The vhost and a bound bit ride on that segment's first beat to the
       hash engine. A binding answered before a segment is accepted goes
       to the flow's next starting segment, and an earlier segment never
       takes it.
     - ``test_tjw_vhost.test_binding_behind_held_verdicts`` (the case as
       written, against the model) and ``test_binding_writes`` (a binding
       written while the flow is open, a cancel, a replacement and an open
       on an open flow), ``formal/ingress_bind``, unit/ingress
       ``test_write_while_in_flight``
   * - With ``SECTION_MASK`` lacking HDR, every Host key is key-only. In
       one beat ``...Host: shop.io\r\n\r\nGET /cart HTTP/1.1`` the request
       end and the key sit at the same lookup count, with no order between
       them. A key placed after the end shows request N without a Host,
       leaves N+1 at the old vhost and gives N+1 a false HOST_DUPLICATE.
       Dropping the key's slot in the lane scheduler instead would close a
       gap at any of 16 positions on its failing path.
     - serious
     - Markers stay placed by slot count, and a key that is not a kept
       token still takes a slot, which goes to a lane as a null lane (no
       lookup, no score, no token). The lane scheduler stays one slot per
       lane, and a key is always ahead of its request's end.
     - ``test_tjw_vhost.test_key_only_slot_pipelined`` (HDR masked, the
       key-only slot, the end and the next request's first token in one
       beat at every alignment) and ``test_key_only_slot_in_full_beats``
       (beats of 16 slots with a key-only slot), ``formal/lane_sched`` with
       the null bit, unit/tokenizer ``test_key_only``
   * - With the feature on, a HOST column that delimits only at SP, HTAB
       and ``:`` makes ``Host: x<script>alert(1)</script>`` one unknown
       token that scores zero, where with the feature off ``script``,
       ``alert`` and their bigram hit the XSS vector. A HOST section outside
       the section and bigram masks would also drop Host tokens from the
       scores without notice.
     - moderate
     - The HOST column's reset value delimits at ``:`` and at every byte
       that cannot appear in a host name, so attack strings still split
       into words, and HOST tokens are kept and paired under the HDR bits.
       The specification says that with the feature on a Host value
       tokenizes under the HOST column, and the builder and the model
       follow it.
     - ``test_tjw_vhost.test_attack_strings_in_host`` (each class's strings
       with the feature on and off), ``test_host_column_reset_and_width``
       (the reset column read back byte by byte against the
       specification's table) and ``test_no_pair_across_field_name``
   * - On an unbound flow, a slow client's request has sent only its request
       line when a release sweep expires it. Its later bytes, the Host line
       among them, are muted, so no key is seen and the connection's next
       request is scored as vhost 0.
     - moderate
     - A stated rule rather than new hardware: a request whose Host bytes
       were muted or discarded teaches nothing, so its flow keeps its
       vhost. Carrying a late key through muted bytes would need a new bit
       on every byte for a rare case.
     - ``test_tjw_vhost.test_expiry_before_host`` (an unbound and a bound
       flow, the next request's vhost and VHOST_MISMATCH against the
       model)
   * - Flow 7 is HTTP/2 and its last segment (a GET and a close) waits in
       the HTTP/2 unit behind another flow's long table expansion. Flow 7
       reopens as HTTP/1.1, goes to the framer, and its start reaches the
       context slices first, so the old segment lands on the new request
       and the verdicts leave out of order. The same happens the other way.
     - serious
     - The mode bit keeps a flow's last mode after its close. A start that
       changes the mode waits in the ingress until the old path has no
       segment in flight (a count per path), counted in SLOW_INGRESS.
     - ``test_tjw_h2_review.test_mode_change_on_reopen`` (both directions,
       verdicts and scores of both lives against the model, in order),
       unit/ingress
   * - A segment ends inside a HEADERS frame's 9-byte header. Sampling the
       image at the frame's first byte takes no reference, because the type
       and stream are not known yet, so a commit and a reload of the old
       image between the segments start the request on an image being
       rewritten.
     - serious
     - The image is sampled and its reference taken together, when the
       request opens at the byte that completes the frame header.
     - ``test_tjw_h2_review.test_frame_header_split_around_a_commit`` (the
       header cut at each of its 9 bytes, a commit and a reload between,
       reference counts back to zero)
   * - An unbound connection's upload on stream 1 starts under vhost 0, and
       a GET on stream 3 names vhost 5 and ends. With the vhost kept only
       per connection, stream 1's body is then scored under vhost 5 and its
       headers under 0, and a stream context's start would reset the
       connection's binding.
     - serious
     - The hash engine keeps the connection's vhost in a slice keyed by the
       flow, copies it into the request's context at its start, and learns
       at request ends. Only the connection's start touches the flow-keyed
       state.
     - ``test_tjw_h2_review.test_concurrent_stream_vhosts`` (unbound and
       bound connections, every verdict's vhost against the model), the
       hash checker's one-vhost-per-request assertion
   * - An upload on stream 1 is request 0 and a GET on stream 3, request 1,
       ends first. Numbered in HEADERS order, the connection's verdicts leave
       1 then 0, which breaks the order rule, the order proof and the early
       verdict's premise, and holding the GET's verdict breaks the latency
       target.
     - serious
     - A connection's request order is its verdict order: the scoring unit
       numbers HTTP/2 verdicts as it makes them from a counter keyed by the
       flow, and the stream ID names the request.
     - ``test_tjw_h2_review.test_numbering_with_early_verdicts`` (numbers
       count up without gaps, each stream once, early verdicts on)
   * - The upload target's load keeps about 4,096 bodies open at once. With
       1,024 stream contexts three quarters of them would be skipped, and
       the acceptance figure would still pass because skipping costs
       nothing.
     - serious
     - A request takes its connection's own context when no other request
       holds it, so one upload per connection needs no pool context. The
       skipped-DATA counter is reported and must be zero.
     - ``test_tjw_h2_review.test_context_pool_and_list_filled``
       (UNINSPECTED verdicts and skipped counts against the model),
       ``test_tjw_h2_limits.test_table_pool_full_and_a_connection_without_slot``
   * - A 64-bit Huffman window gives about 64/L symbols a cycle, so a run of
       ``<`` (15-bit codes) decodes at 4 bytes a cycle and bytes from 0x80
       up at 2 or 3, and "8 decoded bytes a cycle" cannot hold on exactly the
       attack strings.
     - moderate
     - The contract is stated in coded bits: at least 64 a cycle, which is 8
       or more bytes a cycle for ordinary text.
     - ``test_tjw_h2_review.test_huffman_code_lengths`` (5, 8, 15 and 30-bit
       codes), unit/h2_huffman (coded bits a cycle measured)
   * - The latency allowance counted only the last beat's expansion, but an
       earlier beat's expansion (a GET that decodes to 1,000 bytes) is still
       queued ahead, and the HTTP/2 unit was given the framer's planned 6
       cycles rather than its 12 as built.
     - moderate
     - The target counts from the cycle in which a decoder at exactly the
       contract's rates would emit the request's last byte, from a timing
       model in the testbench, and the unit gets the framer's 12 cycles.
     - ``test_tjw_h2_review.test_latency_behind_an_expansion``; the
       browser-like latency run is the next release's target
   * - Trailers of a stream that got no list entry carry a stream ID at or
       below the last, which the plan made a connection error, so every open
       request of a valid connection would end with H2_ERROR.
     - moderate
     - A HEADERS frame with END_STREAM on an unlisted stream at or below
       the last is the trailers of an uninspected stream and is decoded
       without output, to keep the table in step. Without END_STREAM it is a
       connection error.
     - ``test_tjw_h2_review.test_trailers_of_a_fifth_upload`` (more requests
       after it, no H2_ERROR, the copy in step)
   * - 4,096 flows send segments of 64 to 1,460 bytes with encoded values
       under ``NORM_CTRL`` = 7, within the first throughput target's load.
       The units ahead of the lane scheduler shrink short segments and
       queue their records, so segment starts reach it closer together than
       they reached ``s_axis_seg``. Held two cycles apart, they add cycles
       to the 44-cycle path, and a verdict leaves 49 cycles after its
       request's last byte against 48.
     - serious
     - A group still carries at most one segment start, but starts may
       come in consecutive groups. The lane scheduler counts the stores
       that the scoring unit's slices may still hold and holds a start
       while the count is 2, which lets five starts through in a row and
       keeps one per two cycles in the long run. It also holds a start in
       the cycle after another when its flow is the flow that the other
       start left, because that segment's store comes too late for the
       slices to forward it.
     - unit/lane_sched ``test_back_to_back_starts``,
       ``test_start_after_left_flow`` and ``test_short_segment_burst``
       (every group against a reference of both rules),
       ``test_tjw_latency_burst.test_short_segments``, the three cases of
       ``test_tjw_latency_load``, the lane scheduler
       checker's store count and left-flow assertions, the scoring
       checker's assertions on the count and on ``lookup_ready`` at every
       lookup, ``formal/lane_sched`` and the ``paced`` task of the
       context-slice proof
   * - Dense bodies of 8 token ends a beat (``a%2F`` repeated) normalize to
       16 inner ends a beat, followed by short segments of other flows,
       with ``EARLY_CTRL`` = 0xFE. The tokenizer's piece check counts a
       slot for an end at position 0 even when no token is open, so every
       such beat costs a bubble. The bubbles fill the normalizer's FIFO,
       whose hold delays beats already accepted, and a request-end and an
       early verdict leave 49 cycles after their last beat against 48.
     - serious
     - The check counts the slot at position 0 only when the carried token
       is open. Both sums come from stage T's flops and the open bit picks
       one, so the check is exact and adds one mux level.
     - ``test_tjw_latency_burst.test_dense_then_short_early`` and
       ``test_dense_then_short``
