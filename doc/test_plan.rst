Tejat-WAF test plan
===================

We check the block against the Python reference model (``dv/model``). The
cocotb tests in ``dv/tests`` drive the top level, compare every verdict and
register read with the model, and run on the simulator (``make test``) and
on Verilator for coverage (``make coverage``). The ingress, framer,
normalizer and its back half, tokenizer, hash engine, lane scheduler, dictionary lookup,
scoring unit and control unit also have unit testbenches in ``dv/unit``. Bound
checkers in ``dv/checkers`` hold the assertions on the streams between units
and the cover points of this plan. Several properties are proved with SymbiYosys
(``make formal``), and planted faults (``make mutants``) show that the tests
notice a broken line.

Each row below names a feature or case, the test written for it and the
cover point that shows it happened in a run. A test is ``module.test`` of
``dv/tests``, a unit test is marked with its folder (unit/framer), and a
proof is named as such. A cover point is ``checker.name``, the checker being
a file of ``dv/checkers`` without ``.sv``, and a covergroup bin is
``checker.group.coverpoint.bin``. The tests were matched to the rows by their names and
descriptions, and checked against the test modules that hit each cover point
in the last coverage run (coverage is counted per module, not per test).
The term bigram and virtual host rows, and the cover points of the segment
start pacing, were matched by name and description only. The pacing cover
points are all hit in ``make coverage``, but which module hits each was not
looked up. Whether a test really
reaches its case is shown by the cover point in ``make coverage``, which
fails when any cover point or bin was never hit.

Cover points
------------

The cover checkers (``tjw_<unit>_cover.sv``) mostly read the ports of the
unit they are bound to, so they stay valid however the unit's insides change.
The tokenizer's cover also reads the carry and the pair flags of its last
stage, and the scoring unit's reads the stage 2 lane masks, because the
place of a bigram's first token and the piece a bigram lane is summed into
never show at the ports. The lane scheduler's cover also reads its store
count and the segment and left-flow bits of its queue head, and the scoring
unit's reads the write buffers of its two slices, because a held segment
start and a waiting store never show at the ports either. Those points must
follow any change to the registers named in their binds. Most points are cover properties. Where a
value range matters, a covergroup gives one bin per value. Verilator counts plain bins and crosses but ignores
``binsof`` and returns 0 from ``get_coverage()``, so ``summary.py`` reads the
bins from the coverage data and fails on any bin left at zero.

The control unit's cover module takes the same ports as its checker
(``tjw_ctrl_ports.svh``) and is placed inside it, so one bind by name serves
both.

A split beat cannot be seen in one output beat, because a beat leaves with
at most four markers (framer) or sixteen token ends (tokenizer). Both cover
checkers count the beats of each segment on the way in and out with
``tjw_split_beats``, and a segment that leaves in more beats than it came
in, with a full beat among them, samples the ``over_four`` or
``over_sixteen`` bin one cycle after its last beat.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Point
     - Hit when
   * - ``tjw_framer_cover.cg_request_ends.cp_ends.ends[0]`` to ``ends[4]``
     - A byte beat leaves the framer with 0 to 4 request-end markers
   * - ``tjw_framer_cover.cg_request_ends.cp_ends.over_four``
     - A segment leaves the framer in more beats than it came in, with a beat of four markers (a beat split because it held more than four ends)
   * - ``tjw_framer_cover.cg_section_change.cp_change.*``
     - Neighbouring kept bytes of one request change section, one bin for each of the 17 changes listed below, within a beat or across beat and segment ends
   * - ``tjw_framer_cover.c_request_end_at_beat_end``
     - A request ends right after a kept byte in lane 31 (marker position 32)
   * - ``tjw_framer_cover.c_request_number_wrap``
     - A request numbered 65,535 ends, so the next one of its flow is numbered 0
   * - ``tjw_framer_cover.c_two_and_a_half_requests``
     - One byte beat holds the end of a request, a whole second one and the start of a third
   * - ``tjw_framer_cover.c_chunk_size_line_split``
     - A flow's segment ends on a hex digit in DROP and its next segment goes on in DROP
   * - ``tjw_framer_cover.c_token_on_beat_end``
     - A segment ends with a letter or digit in lane 31, and the flow's next segment opens with a delimiter of the same request
   * - ``tjw_framer_cover.c_close_mid_token``
     - A close cuts a request whose last byte is a letter or digit
   * - ``tjw_framer_cover.c_abort_mid_token``
     - An abort does the same
   * - ``tjw_normalizer_cover.cg_escape_cut.cp_cut.beat_after_percent``
     - An escape completes after a beat end cut it after the ``%``
   * - ``tjw_normalizer_cover.cg_escape_cut.cp_cut.beat_after_digit``
     - The same, cut after the first hex digit
   * - ``tjw_normalizer_cover.cg_escape_cut.cp_cut.segment_after_percent``
     - An escape completes after a segment end cut it after the ``%``
   * - ``tjw_normalizer_cover.cg_escape_cut.cp_cut.segment_after_digit``
     - The same, cut after the first hex digit
   * - ``tjw_normalizer_cover.c_escape_in_one_beat``
     - An escape lies wholly in one beat
   * - ``tjw_normalizer_cover.c_escape_across_other_flows``
     - An escape cut by a segment end completes after segments of other flows
   * - ``tjw_normalizer_cover.c_escape_across_drop``
     - DROP bytes lie inside an escape
   * - ``tjw_normalizer_cover.c_escape_gives_upper_case``
     - An escape decodes to an upper-case letter, which must then be folded
   * - ``tjw_normalizer_cover.c_escape_cut_by_request_end``
     - A request ends inside an escape
   * - ``tjw_normalizer_cover.c_escape_cut_by_section``
     - A change of section cuts an escape, which stays literal
   * - ``tjw_normalizer_cover.c_plus_in_query``, ``c_plus_in_form_body``
     - A ``+`` marked for plus-to-space enters in QUERY or in BODY
   * - ``tjw_normalizer_cover.c_level_two_in_beat``, ``c_level_two_from_tail``
     - A second-level escape decodes inside one beat, or completes a held tail
   * - ``tjw_normalizer_cover.c_encoded_marker``
     - A request end leaves the front half with ENCODED set
   * - ``tjw_normalizer_cover.cg_tail_flush.x_length_end``
     - A front tail of each length 1 to 8 is flushed by a section change, a request end, and a close or abort (24 bins)
   * - ``tjw_normalizer_cover.c_nested_set_with_tail``, ``c_nested_cleared_with_tail``
     - PCT_NESTED is set, or cleared, while a flow holds a front tail
   * - ``tjw_normalizer_back_cover.g_kind[k].c_decoded``, ``g_kind[k].c_decoded_from_tail``
     - Each of the ten sequence kinds (the five named references, decimal, hex, and the two-, three- and four-byte overlong forms) decodes inside a chunk, and completes a held back tail
   * - ``tjw_normalizer_back_cover.g_length[n].g_cause[c].c_tail_flushed``
     - A back tail of each length 1 to 9 is flushed by a request end, a close or abort, and a section change (27 points)
   * - ``tjw_normalizer_back_cover.c_stall``
     - The repacker holds its input (``ev_norm_stall``)
   * - ``tjw_normalizer_back_cover.c_overlong_toggled_with_tail``, ``c_entity_toggled_with_tail``
     - UTF8_OVERLONG or HTML_ENTITY changes while a flow holds a back tail
   * - ``tjw_tokenizer_cover.cg_token_ends.cp_ends.ends[0]`` to ``ends[16]``
     - A token beat leaves with 0 to 16 token ends
   * - ``tjw_tokenizer_cover.cg_token_ends.cp_ends.over_sixteen``
     - A segment leaves the tokenizer in more beats than it came in, with a beat of 16 ends (a beat with more than 16 ends)
   * - ``tjw_tokenizer_cover.c_request_end_at_beat_end``
     - A normalized beat enters with a request end at position 32
   * - ``tjw_tokenizer_cover.c_token_length_saturated``
     - A token end carries the saturated length 65,535
   * - ``tjw_lane_sched_cover.c_switch_inside_group``
     - A lane group switches segment with lanes on both sides of the switch
   * - ``tjw_lane_sched_cover.c_switch_with_markers_both_sides``
     - A group holds a marker before its switch and one after it
   * - ``tjw_lane_sched_cover.c_marker_after_switch``
     - A group marker belongs to the switched-to segment
   * - ``tjw_lane_sched_cover.c_credits_exhausted``
     - The credits, counted from the markers issued and the credits returned, reach zero
   * - ``tjw_lane_sched_cover.c_credits_exhausted_with_input``
     - Fewer than two credits are left while the scheduler holds its input off
   * - ``tjw_lane_sched_cover.c_segment_starts_back_to_back``, ``c_five_segment_starts_in_a_row``
     - Segment starts leave in two groups running, and in five
   * - ``tjw_lane_sched_cover.c_start_held_by_backlog``
     - A segment at the queue head is held outside a scrub hold because the store count (``backlog_reg``) is 2
   * - ``tjw_lane_sched_cover.c_start_held_by_left_flow``
     - A segment at the queue head is held in the cycle after a start that left its flow, with the store count below 2
   * - ``tjw_score_cover.c_two_score_records``
     - Two score records leave in one cycle
   * - ``tjw_score_cover.c_two_records_two_flows``
     - The same, for two flows
   * - ``tjw_score_cover.c_record_saturated``
     - A score record carries SATURATED
   * - ``tjw_score_cover.c_consecutive_starts``, ``c_five_starts``
     - Segment starts reach scoring in two groups running, and in five
   * - ``tjw_score_cover.c_start_then_switch``
     - A group with a start, then one with a switch
   * - ``tjw_score_cover.c_lookup_store_waiting``, ``c_number_lookup_store_waiting``
     - A lookup of the context slice, or of the request number slice, while a store waits in its write buffer
   * - ``tjw_score_cover.c_lookup_store_waiting_same_bank``, ``c_number_lookup_store_waiting_same_bank``
     - The same with the waiting store on the lookup's bank
   * - ``tjw_score_cover.c_late_store_forwarded``
     - A context slice result takes a store of its flow presented in the cycle after the lookup
   * - ``tjw_ctx_slice_cover.c_write_buffer_full``
     - A context slice holds a lookup off because its write buffer is full (any stage)
   * - ``tjw_ctx_slice_cover.c_store_forwarded``
     - A stage stores the flow it looked up in the cycle before (back-to-back segments of one flow)
   * - ``tjw_ctx_slice_cover.c_same_bank_reads``
     - Lookups on one bank in two cycles running, with a store waiting
   * - ``tjw_waf_cover.c_flag_truncated``, ``c_flag_aborted``, ``c_flag_expired``, ``c_flag_malformed_line``, ``c_flag_malformed_chunk``, ``c_flag_malformed_length``, ``c_flag_dict_error``, ``c_flag_saturated``, ``c_flag_no_dict``
     - A verdict leaves on ``m_axis_verdict`` with that flag
   * - ``tjw_dict_lookup_checker.c_lookup_clean``
     - Lane 0 of a lane group reads three clean words
   * - ``tjw_dict_lookup_checker.c_lookup_corrected``, ``c_lookup_uncorrectable``
     - A lookup reads a corrected word, or an uncorrectable one
   * - ``tjw_ctrl_cover.c_inject_single``, ``c_inject_double``
     - A loader write reaches the memories with one or two codeword bits flipped in some lanes
   * - ``tjw_ctrl_cover.c_count_ecc_corrected_several``
     - ``ECC_CORRECTED`` steps by more than one in a cycle
   * - ``tjw_ctrl_cover.c_log_first_error``
     - An error is written into an empty ``ECC_LOG``
   * - ``tjw_ctrl_cover.c_log_takeover``
     - An uncorrectable candidate replaces a held corrected or persistent entry
   * - ``tjw_ctrl_cover.c_log_overflow_full``, ``c_log_overflow_multiple``
     - An error meets a held entry, or an empty entry takes one of several errors of a cycle
   * - ``tjw_waf_cover.cg_attack_class.cp_class.xss``, ``sql_injection``, ``ldap_injection``, ``xpath_injection``, ``path_traversal``, ``command_execution``, ``ssi``
     - A verdict with ATTACK leaves, one bin for each class 1 to 7
   * - ``tjw_waf_cover.c_verdict_valid_class``
     - A verdict of class 0 without ATTACK leaves
   * - ``tjw_waf_cover.c_verdict_backpressure``
     - ``m_axis_verdict_tvalid`` is high and its ready low
   * - ``tjw_waf_cover.c_backpressure_reaches_input``
     - The verdict port and the payload port stall in the same cycle
   * - ``tjw_waf_cover.c_beat_after_reset``
     - A payload beat is taken in the first cycle after reset
   * - ``tjw_ingress_cover.c_expire_beat``
     - The ingress sends an expire beat
   * - ``tjw_ingress_cover.c_expire_under_load``
     - The same while a payload beat waits
   * - ``tjw_ingress_cover.c_framing_repair``
     - A segment framing error is repaired
   * - ``tjw_ingress_cover.c_implicit_open``
     - A segment opens a flow without ``open``
   * - ``tjw_ingress_cover.c_reopen``
     - A segment with ``open`` arrives for a flow that is already open
   * - ``tjw_ingress_cover.c_close_and_abort``
     - A last beat carries both ``close`` and ``abort``
   * - ``tjw_ingress_cover.c_abort_beat``
     - An abort leaves the ingress
   * - ``tjw_ingress_cover.c_empty_close``
     - A one-beat segment with ``close`` and without ``open`` arrives
   * - ``tjw_ingress_cover.c_segment_gap_during_sweep``
     - ``tvalid`` drops inside a segment while a release sweep runs
   * - ``tjw_ctrl_cover.c_commit_first_image``
     - A commit makes an image active when none was
   * - ``tjw_ctrl_cover.c_commit_switches_image``
     - A commit moves the active image to the other one
   * - ``tjw_ctrl_cover.c_commit_with_open_requests``
     - The same while requests hold the old image
   * - ``tjw_ctrl_cover.c_commit_with_every_flow_open``
     - The same while at least one request per flow (4,096 at full size) holds the old image
   * - ``tjw_ctrl_cover.c_commit_while_pending``
     - A ``DICT_COMMIT`` write arrives while a commit is pending
   * - ``tjw_ctrl_cover.c_commit_active_image``
     - A commit names the image that is already active
   * - ``tjw_ctrl_cover.c_release_sweep_done``
     - A release sweep finishes
   * - ``tjw_ctrl_cover.c_release_during_sweep``
     - A ``DICT_RELEASE`` write arrives during a sweep
   * - ``tjw_ctrl_cover.c_reset_mid_sweep``
     - Reset is asserted while a sweep runs
   * - ``tjw_ctrl_cover.c_reset_mid_commit``
     - Reset is asserted while a commit is pending
   * - ``tjw_ctrl_cover.c_counter_high_word``
     - A counter's high word reads non-zero
   * - ``tjw_ctrl_cover.c_dict_burst_refused``
     - A dictionary burst is answered with SLVERR
   * - ``tjw_framer_cover.c_check_marker``
     - A byte beat leaves the framer with a check marker
   * - ``tjw_framer_cover.c_check_on_empty_segment``
     - A check on an empty segment (a repair or expire beat)
   * - ``tjw_framer_cover.c_check_fifth_marker``
     - Four request ends and a check in one beat, so the check takes the extra cycle
   * - ``tjw_normalizer_back_cover.c_check_front_tail``
     - A check leaves the normalizer while the front half holds a tail of its flow
   * - ``tjw_normalizer_back_cover.c_check_back_tail``
     - A check leaves while the back half holds a tail of its flow
   * - ``tjw_normalizer_back_cover.c_check_both_tails``
     - A check leaves while both halves hold tails of its flow
   * - ``tjw_tokenizer_cover.c_check_at_zero``
     - A check at position 0 of a beat (an empty segment end)
   * - ``tjw_tokenizer_cover.c_check_at_beat_end``
     - A check at the end of a full beat
   * - ``tjw_tokenizer_cover.c_token_open_across_check``
     - A token is open across a check
   * - ``tjw_tokenizer_cover.c_token_ends_at_next_segment_start``
     - A token open across a check ends at position 0 of the flow's next segment
   * - ``tjw_lane_sched_cover.c_check_in_group``
     - A lane group carries a check
   * - ``tjw_lane_sched_cover.c_check_and_request_end_in_group``
     - A lane group carries a check and a request end
   * - ``tjw_lane_sched_cover.c_check_then_request_end_across_switch``
     - A check, a switch and a request end in one group
   * - ``tjw_lane_sched_cover.c_two_credits_returned``, ``c_three_credits_returned``
     - Two and three credits come back in one cycle
   * - ``tjw_score_cover.c_check_fires``, ``c_check_held``
     - A check fires, and a check sends nothing
   * - ``tjw_score_cover.c_check_end_same_group``, ``c_check_end_next_group``, ``c_check_end_group_after``
     - A fired check and its request's end in one group, in the next group and in the group after
   * - ``tjw_score_cover.c_skipped_end_after_fire_same_group``
     - A skipped end right behind its fired check in one group
   * - ``tjw_score_cover.c_two_checks_one_group``
     - Two checks in one lane group
   * - ``tjw_decision_cover.c_skipped_end_truncated``, ``_aborted``, ``_expired``, ``_malformed_line``, ``_plain``
     - A skipped end with each end kind (close, abort, sweep, line cut, last byte)
   * - ``tjw_decision_cover.c_two_skipped``, ``c_skip_then_fall_through``
     - Two skipped records in one cycle, and a skipped record beside a verdict that falls through
   * - ``tjw_decision_cover.c_three_credits``, ``c_three_releases``, ``c_two_early_ended``
     - Three credits, three image releases and two early ends in one cycle
   * - ``tjw_ctrl_cover.c_release_three``, ``c_release_both_images``, ``c_release_skipped_end``
     - Three releases in one cycle, releases of both images in one cycle, a release by a skipped end
   * - ``tjw_ctrl_cover.c_early_verdict``, ``c_early_ended_two``, ``c_irq_saturated_early``
     - An early verdict counted, two early ends in one cycle, IRQ_SATURATED from an early verdict
   * - ``tjw_ctrl_cover.c_early_write_class0``, ``c_early_disabled``
     - ``EARLY_CTRL`` written with bit 0 set, and turned off
   * - ``tjw_ctrl_cover.c_early_check_at_framer``, ``c_early_check_at_scoring``
     - A check at the framer's output and at the scoring input
   * - ``tjw_ctrl_cover.c_early_change_checks_in_flight``, ``c_early_change_check_at_framer``
     - ``EARLY_CTRL`` changes while checks are between the framer and the judge, and in the cycle a check leaves the framer
   * - ``tjw_waf_cover.c_flag_early``, ``c_flag_early_saturated``
     - An early verdict, and one with SATURATED, at the port
   * - ``tjw_tokenizer_cover.c_pair_at_position_zero``
     - The carried token ends at position 0 of a beat and forms a pair with the token before it
   * - ``tjw_tokenizer_cover.c_pair_continued_first_run``
     - The beat's first run continues the carried token, ends in the beat and forms a pair
   * - ``tjw_tokenizer_cover.c_pair_in_beat``
     - A pair whose first token ends earlier in the same beat
   * - ``tjw_tokenizer_cover.c_pair_from_carry``
     - A pair whose first token ended before the beat, with the chain carried into it
   * - ``tjw_tokenizer_cover.c_pair_across_segment``
     - A pair at the first beat of a segment, its first token in the flow's previous segment
   * - ``tjw_tokenizer_cover.c_pair_across_check``
     - A chain left open at a check at a segment end forms a pair in the flow's next segment
   * - ``tjw_tokenizer_cover.c_reserved_slot_unpaired``
     - The token ending at position 0 had a bigram slot reserved, but no pair formed, so the slot leaves with KEEP clear
   * - ``tjw_tokenizer_cover.c_chain_cut_by_request_end``
     - A request end cuts an open chain
   * - ``tjw_tokenizer_cover.c_bigram_in_slot_zero``
     - A kept bigram opens a piece, its token in slot 15 of the piece before
   * - ``tjw_lane_sched_cover.c_group_with_bigram``
     - A lane group holds token and bigram lanes
   * - ``tjw_lane_sched_cover.c_bigram_first_lane``
     - A bigram leaves in lane 0, its token in the group before
   * - ``tjw_dict_lookup_checker.c_bigram_hit``
     - A bigram lookup in lane 0 hits the idf vector
   * - ``tjw_score_cover.c_bigram_in_piece``, ``c_bigram_and_token_in_piece``
     - Bigram lanes are summed into a piece, and bigram and token lanes into one piece
   * - ``tjw_score_cover.c_bigram_in_both_heads``
     - Both head pieces of a group (pieces 0 and 2) hold bigram lanes
   * - ``tjw_ctrl_cover.g_option[i].c_option_written_nonzero``
     - An option beat writes a nonzero word into image i
   * - ``tjw_ctrl_cover.g_option[i].c_option_cleared_by_burst``
     - Image i's option word drops to zero without an option beat, which only the first accepted burst after a commit does
   * - ``tjw_ctrl_cover.g_option[i].c_option_legacy_load_after_bigrams``
     - Image i is committed with its option word at zero, after a commit with bigrams on and no option beat since (a release 1.3 file loaded over a bigram image)
   * - ``tjw_ingress_cover.c_bind_open_flow``, ``c_bind_replace``, ``c_bind_cancel``
     - A binding is stored for an open flow, over a pending binding, or a pending binding is cancelled
   * - ``tjw_ingress_cover.c_binding_implicit_open``, ``c_binding_reopen``
     - A binding is consumed by an implicit open, or by an open on an open flow
   * - ``tjw_ingress_cover.c_bind_waits_for_read``
     - A binding write that lost the RAM port to a read holds the input while a payload beat is offered
   * - ``tjw_ingress_cover.c_binding_stale_beat``
     - A buffered beat accepted before a later write to its flow starts the flow, so the pending binding stays for the later write
   * - ``tjw_ingress_cover.c_binding_link_cleared``
     - Two buffered beats of one flow share a binding, and the first takes it
   * - ``tjw_ingress_cover.c_h2_start``, ``c_h2_late_start``
     - An HTTP/2 start leaves the ingress, or one whose HTTP2 bit joined it at the output
   * - ``tjw_ingress_cover.c_h2_expire``, ``c_h2_reopen_close``
     - An expire beat, or a reopen's close beat, leaves on the HTTP/2 path
   * - ``tjw_ingress_cover.c_mode_hold``, ``c_mode_hold_late``
     - A start that changes its flow's mode waits at the output, or one whose HTTP2 bit joined it there
   * - ``tjw_framer_cover.c_bound_start``
     - A starting segment leaves the framer bound to a nonzero vhost
   * - ``tjw_framer_cover.c_host_value_across_segments``
     - A Host value continues across a segment end
   * - ``tjw_framer_cover.c_host_duplicate_end``, ``c_host_duplicate_check``
     - A request end, or a check, leaves with HOST_DUPLICATE
   * - ``tjw_tokenizer_cover.c_key_only_slot``, ``c_key_only_in_full_piece``
     - A token beat leaves with a key-only slot (KEY without KEEP), also in a piece of 16 slots
   * - ``tjw_tokenizer_cover.c_key_at_position_zero``, ``c_key_candidate_already_taken``, ``c_key_taken_across_segment``
     - A key ends at position 0 of a beat, a HOST token follows a key already taken in its request, and a key was taken in the flow's previous segment
   * - ``tjw_tokenizer_cover.c_key_cut``, ``c_key_cut_after_full_piece``
     - A piece is cut before a key, also after a full piece. A second key cut in one beat, and a full piece after a key cut, cannot be made from the ports (they need 38 bytes, or more than 16 slots after byte 18, in one beat), and only unit/tokenizer ``test_five_keys_in_beat`` makes the first of them
   * - ``tjw_lane_sched_cover.c_group_with_null``
     - A lane group holds null, token and bigram lanes
   * - ``tjw_lane_sched_cover.c_null_before_marker``
     - A null lane sits ahead of the group's first marker
   * - ``tjw_dict_lookup_checker.c_null_lane``, ``tjw_score_checker.c_null_lane``
     - A null lane reaches the lookup's output and the scoring unit
   * - ``tjw_waf_cover.c_flag_vhost_mismatch``, ``c_flag_host_duplicate``, ``c_flag_vhost_absent``
     - A verdict leaves with that flag
   * - ``tjw_waf_cover.c_flag_early_host_seen``
     - An early verdict reports a key
   * - ``tjw_waf_cover.c_host_matched``, ``c_host_unmatched``
     - A verdict's key matched an alias, or matched none
   * - ``tjw_waf_cover.c_vhost_fifteen``
     - A verdict used vhost 15
   * - ``tjw_ctrl_cover.c_vhost_mask0_written``, ``c_vhost_mask1_written``, ``c_vhost_mask0_cleared_by_burst``, ``c_vhost_mask1_cleared_by_burst``, ``c_vhost_mask_full``
     - A vhost mask beat sets a mask other than vhost 0 alone, the first burst after a commit clears a mask, and image 0 holds all 16 vhosts
   * - ``tjw_ctrl_cover.c_bind_set``, ``c_bind_cancel``, ``c_bind_ignored_bits``
     - A ``FLOW_BIND`` write binds, cancels, or has unused or ignored bits set
   * - ``tjw_ctrl_cover.c_bind_done_at_once``, ``c_bind_done_after_read``
     - A binding is answered in the cycle it is presented, or later because its write waited for a binding read (two cycles at the most)
   * - ``tjw_ctrl_cover.c_bind_write_queued_behind``, ``c_bind_read_while_waiting``, ``c_bind_back_to_back``
     - A register write is accepted, or a read answered, while a binding waits, and a second ``FLOW_BIND`` write follows within eight cycles of an answer
   * - ``tjw_ctrl_cover.c_bind_consumed``, ``c_bind_consumed_while_writing``, ``c_reset_mid_bind``
     - A binding is consumed, also while another is being stored, and reset is asserted while a binding waits
   * - ``tjw_ctrl_cover.c_count_host_matched``, ``c_count_host_unmatched``, ``c_count_vhost_flags_together``, ``c_count_vhost_absent``
     - ``HOST_MATCHED``, ``HOST_UNMATCHED`` and ``FLAG_VHOST_ABSENT`` step, and ``FLAG_VHOST_MISMATCH`` and ``FLAG_HOST_DUPLICATE`` step in one cycle
   * - ``tjw_ctrl_cover.c_bind_http2``
     - A ``FLOW_BIND`` write binds with ``HTTP2`` set
   * - ``tjw_ctrl_cover.c_hpack_slot_changed``, ``c_hpack_slot_refused_size``, ``c_hpack_slot_refused_held``
     - An ``HPACK_SLOT`` write changes the slot size, is refused for its value, or is refused because a slot is held
   * - ``tjw_ctrl_cover.c_h2_acquire_with_framer``
     - The framer and the HTTP/2 unit take an image reference in the same cycle

The first 14 section changes are LINE to SEP and back, SEP to URI and back, SEP to
QUERY and back, SEP to HDR and back, SEP to BODY, SEP to DROP (a chunk-size
line after the blank line), DROP to BODY, BODY to DROP, DROP to HDR (a
trailer) and DROP to SEP (the blank line after the last chunk). With
``VHOST_CTRL.ENABLE`` set there are three more: HDR to HOST after a Host
line's colon, HOST to SEP at its line ending, and SEP to HOST after a CR
inside the value. No other change can happen between two bytes of one
request.

Letters and digits stand for token bytes in the framer's points, and SEP and
the reset ``DELIM_CLASS`` delimiters for delimiters, because the framer's
ports carry no delimiter table. A test that changes ``DELIM_CLASS`` can
therefore hit or miss these points by accident.

The older checkers keep cover properties of their own: the decision FIFO
full and the verdict port stalled (``tjw_decision_checker``), a lookup
against a full write buffer (``tjw_ctx_slice_checker``), a hit with an
uncorrectable word (``tjw_dict_lookup_checker``), two records in a cycle and a saturated
score (``tjw_score_checker``), a segment end followed at once by the next
segment (``tjw_normalizer_checker``) and two beats of one segment back to
back (``tjw_tokenizer_checker``). Two checkers added with the early verdict keep
theirs too: a check marker through the hash engine
(``tjw_hash_checker.c_check_marker_passes``), and three credits returned in
one cycle and none held (``tjw_decision_credit_checker.c_three_returned``,
``c_none_held``).

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Feature
     - Test
     - Cover point
   * - Reset values, readies and valids low in reset (Clock and reset)
     - ``test_tjw_control.test_first_cycle_after_reset``, ``test_tjw_control.test_reset_mid_traffic``
     - ``tjw_waf_cover.c_beat_after_reset``
   * - Segments of interleaved flows
     - ``test_tjw_flows.test_interleaved_flows``, ``test_tjw_flows.test_all_flows``
     - ``tjw_ctx_slice_cover.c_same_bank_reads``
   * - Bytes with a clear ``tkeep`` bit, empty beats, empty closes
     - ``test_tjw_flows.test_random_mix``
     - ``tjw_ingress_cover.c_empty_close``
   * - Explicit and implicit opens, reopen of an open flow
     - ``test_tjw_flows.test_random_mix``, ``test_tjw_control.test_counters_and_interrupts``
     - ``tjw_ingress_cover.c_implicit_open``, ``tjw_ingress_cover.c_reopen``
   * - Close and abort
     - ``test_tjw_flows.test_random_mix``
     - ``tjw_ingress_cover.c_empty_close``, ``tjw_ingress_cover.c_abort_beat``
   * - Close and abort both set on one beat
     - ``test_tjw_corners.test_close_and_abort``
     - ``tjw_ingress_cover.c_close_and_abort``
   * - Segment framing repairs, ``FRAMING_REPAIRS``, ``IRQ_FRAMING``
     - ``test_tjw_flows.test_random_mix``
     - ``tjw_ingress_cover.c_framing_repair``
   * - Request line: method, URI, QUERY, version, SEP
     - ``test_tjw_smoke.test_get``, unit/framer ``test_directed``
     - ``tjw_framer_cover.cg_section_change`` (LINE, URI, QUERY bins)
   * - Header lines, Content-Length body
     - ``test_tjw_smoke.test_post_length``, ``test_tjw_coverage.test_length_and_type_values``
     - ``tjw_framer_cover.cg_section_change.cp_change.sep_to_body``
   * - Transfer-Encoding, the last coding decides
     - ``test_tjw_review.test_transfer_encoding_lines``
     - ``tjw_waf_cover.c_flag_malformed_length``
   * - Content-Type and form bodies
     - ``test_tjw_coverage.test_length_and_type_values``
     - ``tjw_normalizer_cover.c_plus_in_form_body``
   * - Chunked body and trailers
     - ``test_tjw_smoke.test_post_chunked``, ``test_tjw_review.test_chunk_then_trailer``
     - ``tjw_framer_cover.cg_section_change.cp_change.drop_to_body``, ``drop_to_hdr``, ``drop_to_sep``
   * - Bare LF endings, CR as SEP anywhere on a line
     - ``test_tjw_coverage.test_length_and_type_values``, unit/framer ``test_errors``
     - ``tjw_framer_cover.cg_section_change`` (to and from SEP)
   * - Pipelined requests, several ends in one beat
     - ``test_tjw_smoke.test_pipelined``, ``test_tjw_coverage.test_many_ends_in_one_beat``, unit/framer ``test_pipelined_small``
     - ``tjw_framer_cover.cg_request_ends``
   * - Request numbers modulo 2^16
     - ``test_tjw_corners.test_request_number_wrap``
     - ``tjw_framer_cover.c_request_number_wrap``
   * - Image valid bits, NO_DICT
     - ``test_tjw_control.test_first_cycle_after_reset``, unit/framer ``test_no_dict``
     - ``tjw_waf_cover.c_flag_no_dict``
   * - Dictionary address map, a word written with its high half, codebook
     - ``test_tjw_smoke.test_trained_dictionary``
     - none
   * - Burst rules, strobes, acceptance, SLVERR, ``DICT_REFUSED``
     - ``test_tjw_control.test_refused_dictionary_writes``
     - ``tjw_ctrl_cover.c_dict_burst_refused``
   * - Bursts queued ahead of their data
     - ``test_tjw_coverage.test_queued_dictionary_bursts``
     - none
   * - Commit, image switch, ``IRQ_COMMIT_DONE``
     - ``test_tjw_flows.test_load_with_traffic``, ``test_tjw_control.test_first_cycle_after_reset``
     - ``tjw_ctrl_cover.c_commit_first_image``, ``tjw_ctrl_cover.c_commit_switches_image``
   * - A second commit ignored while one is pending
     - ``test_tjw_corners.test_commit_while_pending``
     - ``tjw_ctrl_cover.c_commit_while_pending``
   * - Commit of the image already active
     - ``test_tjw_corners.test_commit_active_image``
     - ``tjw_ctrl_cover.c_commit_active_image``
   * - Release sweep, ``RELEASE_BUSY``, ``IRQ_RELEASE_DONE``, ``SLOW_INGRESS``
     - ``test_tjw_targets.test_release_under_load``, ``test_tjw_flows.test_commit_with_open_requests``
     - ``tjw_ctrl_cover.c_release_sweep_done``, ``tjw_ingress_cover.c_expire_under_load``
   * - A release write during a sweep ignored
     - ``test_tjw_corners.test_release_during_sweep``
     - ``tjw_ctrl_cover.c_release_during_sweep``
   * - Plus to space in QUERY and form BODY
     - ``test_tjw_flows.test_random_mix``
     - ``tjw_normalizer_cover.c_plus_in_query``, ``c_plus_in_form_body``
   * - Bytewise percent-decoding
     - ``test_tjw_dense.test_dense_escapes``, ``test_tjw_review.test_non_utf8_escapes``, unit/normalizer ``test_random_beats``
     - ``tjw_normalizer_cover.c_escape_in_one_beat``
   * - Escapes across beats and segments
     - ``test_tjw_flows.test_split_escape``, ``test_tjw_coverage.test_held_escape_fills_two_beats``, unit/normalizer ``test_eleven_escapes``
     - ``tjw_normalizer_cover.cg_escape_cut``
   * - An escape cut by a run end stays literal
     - ``test_tjw_flows.test_random_mix``
     - ``tjw_normalizer_cover.c_escape_cut_by_section``, ``c_escape_cut_by_request_end``
   * - Second-level percent-decoding (``NORM_CTRL.PCT_NESTED``)
     - ``test_tjw_encoded.test_undecided_tails``, ``test_tjw_encoded.test_random_at_every_setting``, unit/normalizer ``test_split_level2_escapes``
     - ``tjw_normalizer_cover.c_level_two_in_beat``, ``c_level_two_from_tail``
   * - Overlong UTF-8 and character references (``UTF8_OVERLONG``, ``HTML_ENTITY``)
     - ``test_tjw_encoded.test_undecided_tails``, ``test_tjw_encoded.test_sequence_only_beats_full_rate``, unit/normalizer_back ``test_split_prefixes``
     - ``tjw_normalizer_back_cover.g_kind[k].c_decoded``, ``g_kind[k].c_decoded_from_tail``
   * - Sequences that stay literal (long digit runs, values of 256 and more, ``&#;``, upper-case names, bad continuation bytes, triple encoding)
     - ``test_tjw_encoded.test_sequences_left_literal``
     - (none, a negative case)
   * - Cut sequences decoded at every kind of run end
     - ``test_tjw_encoded.test_undecided_tails``, unit/normalizer ``test_run_cuts``, unit/normalizer_back ``test_tail_flush``
     - ``tjw_normalizer_cover.cg_tail_flush``, ``tjw_normalizer_back_cover.g_length[n].g_cause[c].c_tail_flushed``
   * - ENCODED flag and ``FLAG_ENCODED``
     - ``test_tjw_control.test_encoded_counter``, every test of ``test_tjw_encoded``
     - ``tjw_normalizer_cover.c_encoded_marker``
   * - Repacker stall and ``SLOW_NORMALIZER``
     - ``test_tjw_encoded.test_longest_tails_every_segment``, unit/normalizer and unit/normalizer_back ``test_stall_count``
     - ``tjw_normalizer_back_cover.c_stall``
   * - ``NORM_CTRL`` reset value, write and read back
     - ``test_tjw_control.test_norm_ctrl_id_and_new_counters``
     - (register test)
   * - ``NORM_CTRL`` changed with sequences held or in flight
     - ``test_tjw_encoded.test_norm_ctrl_changes``, unit/normalizer ``test_ctrl_change_with_tails``, ``test_ctrl_change_in_traffic``
     - ``tjw_normalizer_cover.c_nested_set_with_tail``, ``c_nested_cleared_with_tail``, ``tjw_normalizer_back_cover.c_overlong_toggled_with_tail``, ``c_entity_toggled_with_tail``
   * - Case folding, also of decoded bytes
     - ``test_tjw_smoke.test_get``, ``test_tjw_dense.test_dense_escapes``
     - ``tjw_normalizer_cover.c_escape_gives_upper_case``
   * - Delimiter classes, section mask, minimum length
     - ``test_tjw_control.test_register_changes_between_requests``, unit/tokenizer ``test_configurations``
     - none
   * - Token ends per beat, split token beats
     - ``test_tjw_dense.test_token_dense_beats``, ``test_tjw_dense.test_ends_on_beat_boundaries``, unit/tokenizer ``test_thirty_two_ends``
     - ``tjw_tokenizer_cover.cg_token_ends``
   * - Token length saturated at 65,535
     - ``test_tjw_review.test_huge_tokens``, unit/hash ``test_saturated_lengths``, unit/tokenizer ``test_saturated_lengths``
     - ``tjw_tokenizer_cover.c_token_length_saturated``
   * - CRC-32, CRC-32C and partition indices
     - unit/hash ``test_random_tokens``, ``test_tjw_smoke.test_trained_dictionary``
     - none
   * - Check bits on write, ``ECC_INJECT`` double errors in every lane, DICT_ERROR
     - ``test_tjw_control.test_ecc_double_injection``
     - ``tjw_waf_cover.c_flag_dict_error``, ``tjw_ctrl_cover.c_inject_double``
   * - A single error at each of the 80 codeword positions, in every partition, in lane 0 or other lanes only: corrected verdict, ``ECC_CORRECTED``, log entry and syndrome
     - ``test_tjw_ecc.test_single_error_positions``
     - ``tjw_dict_lookup_checker.c_lookup_corrected``, ``c_lookup_clean``, ``tjw_ctrl_cover.c_inject_single``
   * - Double errors, check-bit pairs, equal positions and a position of 80 or more: DICT_ERROR, zero word, ``ECC_UNCORR``, log entry
     - ``test_tjw_ecc.test_double_errors``
     - ``tjw_dict_lookup_checker.c_lookup_uncorrectable``, ``tjw_waf_cover.c_flag_dict_error``
   * - Error log: a corrected entry held, taken over by an uncorrectable one, ``OVERFLOW``, clear, both kinds in one lookup and in one request
     - ``test_tjw_ecc.test_log_priority_and_overflow``
     - ``tjw_ctrl_cover.c_log_first_error``, ``c_log_takeover``, ``c_log_overflow_full``, ``c_log_overflow_multiple``
   * - Bloom-filter AND, levels, codebook products
     - ``test_tjw_smoke.test_trained_dictionary``, ``test_tjw_targets.test_accuracy``
     - ``tjw_waf_cover.cg_attack_class``
   * - Score and token count saturation, SATURATED
     - ``test_tjw_control.test_saturation``
     - ``tjw_waf_cover.c_flag_saturated``, ``tjw_score_cover.c_record_saturated``
   * - Thresholds, the lowest class wins a tie
     - ``test_tjw_control.test_thresholds_and_ties``
     - ``tjw_waf_cover.cg_attack_class``, ``tjw_waf_cover.c_verdict_valid_class``
   * - Verdict order and the 48-cycle latency
     - ``test_tjw_targets.test_accept_rate_and_latency``, decision proof
     - ``tjw_score_cover.c_two_score_records``
   * - Register map, unmapped addresses, ``REG_ERRORS``
     - ``test_tjw_control.test_register_map``
     - none
   * - Counters, ``COUNTER_CLEAR``, interrupts
     - ``test_tjw_control.test_counters_and_interrupts``
     - ``tjw_ctrl_cover.c_counter_high_word``
   * - Throughput targets
     - ``test_tjw_targets.test_accept_rate_and_latency``, ``test_tjw_targets.test_one_character_tokens``
     - ``tjw_score_cover.c_consecutive_starts``, ``tjw_lane_sched_cover.c_switch_inside_group``
   * - Early verdict: checks at segment ends, per-class enables, EARLY, ``EARLY_ENDED``, the reference kept to the end
     - ``test_tjw_early`` (every test), ``test_tjw_early_covers``, ``test_tjw_early_targets``
     - ``tjw_score_cover.c_check_fires``, ``tjw_waf_cover.c_flag_early``, ``tjw_decision_cover.c_skipped_end_plain``
   * - Term bigrams: the pairing rule, bigram hashes, scoring and DICT_ERROR like a token, ``BIGRAMS``, none for NO_DICT
     - ``test_tjw_bigram`` (every test), ``test_tjw_bigram_targets``, unit/tokenizer ``test_bigram_pairs``, unit/hash ``test_bigrams_random``, unit/score ``test_bigram_groups``
     - ``tjw_tokenizer_cover.c_pair_in_beat``, ``tjw_lane_sched_cover.c_group_with_bigram``, ``tjw_dict_lookup_checker.c_bigram_hit``, ``tjw_score_cover.c_bigram_in_piece``
   * - Image option word: its range, bits 63:16 ignored, minimum length below 2, clearing by the first burst after a commit, reset, the ID
     - ``test_tjw_bigram_control.test_id_range_and_counter``, ``test_tjw_bigram_control.test_option_word_clearing``, ``test_tjw_bigram.test_option_minimum_length``
     - ``tjw_ctrl_cover.g_option[i].c_option_written_nonzero``, ``c_option_cleared_by_burst``
   * - Virtual hosts: salted indices, the vhost mask word, VHOST_ABSENT, a request's vhost fixed at its start
     - ``test_tjw_vhost.test_absent_vhost``, ``test_tjw_vhost_control.test_ecc_on_salted_words``, ``test_tjw_vhost_control.test_release_14_reload``, unit/dict_lookup ``test_salted_indices``
     - ``tjw_waf_cover.c_flag_vhost_absent``, ``c_vhost_fifteen``, ``tjw_ctrl_cover.c_vhost_mask0_written``, ``c_vhost_mask_full``
   * - HOST section and its column of ``DELIM_CLASS``, HOST tokens kept, counted and paired under the HDR bits
     - ``test_tjw_vhost.test_attack_strings_in_host``, ``test_host_column_reset_and_width``, ``test_no_pair_across_field_name``, unit/framer ``test_host_lines``, unit/normalizer ``test_host_runs``, unit/tokenizer ``test_host_column_reset``
     - ``tjw_framer_cover.cg_section_change.cp_change.hdr_to_host``, ``host_to_sep``, ``sep_to_host``
   * - Host key, HOST_DUPLICATE, the alias table and learning
     - ``test_tjw_vhost.test_keep_alive_learning``, ``test_host_lines``, ``test_host_split``, unit/hash ``test_vhost_random``
     - ``tjw_waf_cover.c_host_matched``, ``c_host_unmatched``, ``c_flag_host_duplicate``, ``tjw_framer_cover.c_host_duplicate_end``
   * - Flow bindings, ``FLOW_BIND`` answered once stored, ``BINDINGS``
     - ``test_tjw_vhost.test_binding_writes``, ``test_bound_flows``, ``test_tjw_vhost_covers.test_bindings_at_full_rate``, unit/ingress (every test)
     - ``tjw_ctrl_cover.c_bind_set``, ``c_bind_cancel``, ``c_bind_consumed``, ``tjw_framer_cover.c_bound_start``
   * - ``VHOST_CTRL`` and the alias registers, the ID, counters 44 to 49, ``ENABLE`` clear as release 1.4
     - ``test_tjw_vhost_control.test_registers``, ``test_enable_between_requests``, ``test_tjw_vhost.test_attack_strings_in_host``
     - ``tjw_ctrl_cover.c_count_host_matched``, ``c_count_host_unmatched``, ``c_count_vhost_flags_together``, ``c_count_vhost_absent``
   * - Verdict report in bits 46:37 and VHOST_MISMATCH, also on early verdicts
     - ``test_tjw_vhost.test_keep_alive_learning``, ``test_bound_flows``, ``test_tjw_vhost_control.test_early_verdicts_and_host``, unit/score ``test_vhost_fields``
     - ``tjw_waf_cover.c_flag_vhost_mismatch``, ``c_flag_early_host_seen``

Error table
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Case
     - Test
     - Cover point
   * - A line over 8,192 bytes: MALFORMED_LINE
     - ``test_tjw_review.test_long_cookie_then_injection``, unit/framer ``test_long_lines``
     - ``tjw_waf_cover.c_flag_malformed_line``
   * - A bad chunk-size line: MALFORMED_CHUNK
     - ``test_tjw_coverage.test_bad_chunk_sizes``
     - ``tjw_waf_cover.c_flag_malformed_chunk``
   * - A bad byte after chunk data: MALFORMED_CHUNK
     - unit/framer ``test_errors`` (no top-level test is named for it)
     - ``tjw_waf_cover.c_flag_malformed_chunk``
   * - A bad length: MALFORMED_LENGTH
     - ``test_tjw_coverage.test_length_and_type_values``, ``test_tjw_review.test_transfer_encoding_lines``
     - ``tjw_waf_cover.c_flag_malformed_length``
   * - Close in mid-request: TRUNCATED
     - ``test_tjw_flows.test_close_mid_token``
     - ``tjw_waf_cover.c_flag_truncated``, ``tjw_framer_cover.c_close_mid_token``
   * - Abort in mid-request: TRUNCATED and ABORTED
     - ``test_tjw_flows.test_random_mix``, unit/framer ``test_close_abort``
     - ``tjw_waf_cover.c_flag_aborted``, ``tjw_framer_cover.c_abort_mid_token``
   * - Release sweep on a request holding the inactive image: TRUNCATED and EXPIRED
     - ``test_tjw_flows.test_commit_with_open_requests``, unit/framer ``test_expire``
     - ``tjw_waf_cover.c_flag_expired``

Where operations meet
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Case
     - Test
     - Cover point
   * - Commit while requests are open
     - ``test_tjw_flows.test_commit_with_open_requests``
     - ``tjw_ctrl_cover.c_commit_with_open_requests``
   * - Release sweep and a new segment of the same flow
     - ``test_tjw_review.test_release_during_tvalid_gap``
     - ``tjw_ingress_cover.c_segment_gap_during_sweep``
   * - Dictionary write to an image in use
     - ``test_tjw_control.test_refused_dictionary_writes``
     - ``tjw_ctrl_cover.c_dict_burst_refused``
   * - Dictionary write and commit
     - ``test_tjw_flows.test_load_with_traffic``
     - ``tjw_ctrl_cover.c_commit_switches_image``
   * - Configuration write and traffic
     - ``test_tjw_control.test_register_changes_between_requests``
     - none
   * - Two commits
     - ``test_tjw_corners.test_commit_while_pending``
     - ``tjw_ctrl_cover.c_commit_while_pending``
   * - Counter read and increment in one cycle
     - ``test_tjw_load.test_counter_high_words`` (reads during traffic, near a carry)
     - ``tjw_ctrl_cover.c_counter_high_word``
   * - Several requests ending in one beat
     - ``test_tjw_coverage.test_many_ends_in_one_beat``
     - ``tjw_framer_cover.cg_request_ends``
   * - Verdict port stalled
     - ``test_tjw_review.test_verdict_port_stalls``
     - ``tjw_waf_cover.c_verdict_backpressure``, ``tjw_waf_cover.c_backpressure_reaches_input``
   * - Errors in several lanes and all three partitions of one address, read by one request's eight lookups of one token
     - ``test_tjw_ecc.test_errors_in_several_lanes``
     - ``tjw_ctrl_cover.c_count_ecc_corrected_several``, ``tjw_dict_lookup_checker.c_log_multiple``
   * - A check that fires and the request's end in the flow's next segment, back to back at full rate
     - ``test_tjw_early.test_check_then_end``, ``test_tjw_early.test_one_flow_at_full_rate``
     - ``tjw_score_cover.c_check_end_same_group``, ``c_check_end_next_group``, ``c_check_end_group_after``
   * - An expire, close, abort, reopen or repair right after a segment whose check fires
     - ``test_tjw_early.test_beats_after_a_check``, ``test_tjw_early.test_expire_right_after_a_check``, ``test_tjw_early_covers.test_ends_after_a_check_with_both_tails``
     - ``tjw_decision_cover.c_skipped_end_truncated``, ``_aborted``, ``_expired``, ``_malformed_line``
   * - Two checks of one request in a row
     - ``test_tjw_early_covers.test_two_checks_of_one_request_in_one_group``, unit/score ``test_check_cases``
     - ``tjw_score_cover.c_two_checks_one_group``
   * - ``EARLY_CTRL`` or ``THRESH`` written with checks and ends in flight
     - ``test_tjw_early.test_settings_written_under_traffic``, ``test_tjw_early_covers.test_early_ctrl_written_among_checks``
     - ``tjw_ctrl_cover.c_early_change_checks_in_flight``, ``c_early_change_check_at_framer``
   * - Commit and release sweep with early-verdicted requests holding the inactive image
     - ``test_tjw_early.test_commit_and_sweep_with_every_flow_open``
     - ``tjw_decision_cover.c_skipped_end_expired``
   * - A check with both normalizer tails held and a token open across the segment end
     - ``test_tjw_early.test_check_with_held_tails``, ``test_tjw_early_covers.test_ends_after_a_check_with_both_tails``
     - ``tjw_normalizer_back_cover.c_check_both_tails``, ``tjw_tokenizer_cover.c_token_open_across_check``
   * - Two skipped ends and a verdict releasing images in one cycle
     - ``test_tjw_early_covers.test_two_skipped_ends_beside_a_verdict``
     - ``tjw_ctrl_cover.c_release_three``, ``tjw_decision_cover.c_three_releases``
   * - Two skipped ends in one lane group while the FIFO drains at one verdict a cycle, so three credits come back and three references are released in one cycle (by construction, counted by the test)
     - ``test_tjw_early_covers.test_three_credits_and_releases_in_one_cycle``
     - ``tjw_decision_cover.c_three_credits``, ``c_three_releases``, ``tjw_lane_sched_cover.c_three_credits_returned``, ``tjw_ctrl_cover.c_release_three``
   * - A request with an early verdict ended by an open of its flow on an empty beat, which starts a life with no request
     - ``test_tjw_early_covers.test_empty_reopen_after_an_early_verdict``
     - ``tjw_decision_cover.c_skipped_end_truncated``
   * - A commit between two requests of one flow, switching between an image with bigrams and one without, while every flow is in the middle of a chain
     - ``test_tjw_bigram.test_commit_all_flows``
     - ``tjw_ctrl_cover.c_commit_with_open_requests``
   * - A release 1.3 file loaded into an image that held a bigram image, then committed
     - ``test_tjw_bigram.test_release_13_reload``, ``test_tjw_bigram_control.test_option_word_clearing``
     - ``tjw_ctrl_cover.g_option[i].c_option_legacy_load_after_bigrams``, ``c_option_cleared_by_burst``
   * - A check between A and B of a bigram, one that fires and one that sends nothing
     - ``test_tjw_bigram.test_pairs_across_boundaries``, unit/tokenizer ``test_bigram_pairs``
     - ``tjw_tokenizer_cover.c_pair_across_check``
   * - A close or abort with B open, on the segment's last beat or on an empty beat after it, with checks off and on
     - ``test_tjw_bigram.test_chain_breaks``
     - ``tjw_framer_cover.c_close_mid_token``, ``c_abort_mid_token``
   * - A release sweep that ends a request in the middle of its chain
     - ``test_tjw_bigram.test_chain_breaks``
     - ``tjw_waf_cover.c_flag_expired``
   * - An option word write while a request holds its image
     - ``test_tjw_bigram.test_chain_breaks``, ``test_tjw_bigram_control.test_option_word_clearing``
     - ``tjw_ctrl_cover.c_dict_burst_refused``
   * - ``FLOW_BIND`` answered while an earlier segment of the flow is still in the pipeline
     - ``test_tjw_vhost.test_binding_behind_held_verdicts``, unit/ingress ``test_write_while_in_flight``, ``formal/ingress_bind``
     - ``tjw_ingress_cover.c_binding_stale_beat``
   * - ``FLOW_BIND`` for a flow that is open, taken by an open, an implicit open after a close or an open on the open flow
     - ``test_tjw_vhost.test_binding_writes``, unit/ingress ``test_open_flow_and_reopen``
     - ``tjw_ingress_cover.c_bind_open_flow``, ``c_binding_implicit_open``, ``c_binding_reopen``
   * - Two ``FLOW_BIND`` writes for one flow, a replacement and a cancel
     - ``test_tjw_vhost.test_binding_writes``, unit/ingress ``test_bind_cancel_replace``
     - ``tjw_ingress_cover.c_bind_replace``, ``c_bind_cancel``
   * - A ``FLOW_BIND`` write and the segment that starts the flow accepted between the write and its answer (either binding accepted)
     - ``test_tjw_vhost_covers.test_binding_write_against_its_open``, ``test_binding_write_against_a_waiting_open``
     - ``tjw_ingress_cover.c_binding_stale_beat``, ``c_binding_link_cleared``
   * - A close, an abort or a framing repair with a binding pending
     - ``test_tjw_vhost.test_binding_writes``, ``test_tjw_vhost_control.test_bindings_against_repair_and_reset``
     - none
   * - Reset with bindings pending, and with a ``FLOW_BIND`` write waiting for its answer
     - ``test_tjw_vhost_control.test_bindings_against_repair_and_reset``, ``test_tjw_vhost_covers.test_reset_with_binding_in_flight``, unit/ingress ``test_reset_removes_bindings``
     - ``tjw_ctrl_cover.c_reset_mid_bind``
   * - A commit between two requests of one flow, switching between images with different vhost masks
     - ``test_tjw_vhost_control.test_commit_between_masks_with_all_flows_open``
     - ``tjw_ctrl_cover.c_commit_with_every_flow_open``, ``tjw_waf_cover.c_flag_vhost_absent``
   * - A release 1.4 file loaded into an image that held vhosts, then committed
     - ``test_tjw_vhost_control.test_release_14_reload``
     - ``tjw_ctrl_cover.c_vhost_mask0_cleared_by_burst``
   * - ``ALIAS_KEY``, ``ALIAS_VHOST`` or ``VHOST_CTRL`` written while requests are in flight (checked loosely, see Virtual hosts at the top level)
     - ``test_tjw_vhost_control.test_alias_writes_mid_traffic``, ``test_enable_mid_request``
     - none
   * - A key, its request's end and the next request's first token in one beat (unbound flow)
     - ``test_tjw_vhost.test_key_only_slot_pipelined``, ``test_tjw_vhost_covers.test_keys_in_one_beat``, unit/hash ``test_vhost_learning_in_beat``, unit/tokenizer ``test_key_between_requests``, unit/lane_sched ``test_null_slot_at_request_end``
     - ``tjw_lane_sched_cover.c_null_before_marker``
   * - A release sweep that expires a request before its Host line
     - ``test_tjw_vhost.test_expiry_before_host``, unit/framer ``test_host_muted``
     - ``tjw_waf_cover.c_flag_expired``
   * - A check before the request's Host line
     - ``test_tjw_vhost_control.test_early_verdicts_and_host``
     - ``tjw_waf_cover.c_flag_early``
   * - A flow's new start changes its mode while its previous life's segments are in flight
     - unit/ingress ``test_reopen_across_modes``, ``test_bound_start_waits``, ``test_reset_modes``
     - ``tjw_ingress_cover.c_mode_hold``, ``c_mode_hold_late``
   * - ``H2_CTRL`` cleared while HTTP/2 connections are open
     - unit/ingress ``test_h2_disabled``
     - none

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Case
     - Test
     - Cover point
   * - An escape split across two segments of one flow, with other flows in between
     - ``test_tjw_flows.test_split_escape``
     - ``tjw_normalizer_cover.c_escape_across_other_flows``, ``tjw_normalizer_cover.cg_escape_cut.cp_cut.segment_after_percent``, ``segment_after_digit``
   * - A token ending on a beat's last byte, its delimiter opening the flow's next segment
     - ``test_tjw_flows.test_token_on_beat_end``
     - ``tjw_framer_cover.c_token_on_beat_end``
   * - Two pipelined requests and the start of a third in one beat
     - ``test_tjw_flows.test_two_and_a_half_requests``, unit/framer ``test_corner_cases``
     - ``tjw_framer_cover.c_two_and_a_half_requests``
   * - A chunk-size line split across segments, and a flow closed mid-token
     - ``test_tjw_flows.test_chunk_size_line_split``, ``test_tjw_flows.test_close_mid_token``
     - ``tjw_framer_cover.c_chunk_size_line_split``, ``tjw_framer_cover.c_close_mid_token``
   * - A dictionary commit while 4,096 flows hold open requests
     - ``test_tjw_flows.test_commit_with_open_requests``, ``test_tjw_load.test_commit_under_load``
     - ``tjw_ctrl_cover.c_commit_with_every_flow_open``

Design review
-------------

Every row of the design review names its test there. This table adds the
cover point.

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Case
     - Test
     - Cover point
   * - A body ending in a token with no further traffic
     - ``test_tjw_review.test_body_ends_in_token``
     - ``tjw_normalizer_checker.c_two_segments_back_to_back``
   * - Credits per lane group overflow the decision FIFO
     - ``test_tjw_review.test_verdict_port_stalls``
     - ``tjw_lane_sched_cover.c_credits_exhausted``, ``tjw_decision_checker.c_full``
   * - One-group segments of one bank back to back
     - ``test_tjw_review.test_same_bank_burst``, context-slice proof
     - ``tjw_ctx_slice_cover.c_write_buffer_full``, ``tjw_score_cover.c_lookup_store_waiting_same_bank``
   * - Traffic in the first cycle after reset, reset in mid-load
     - ``test_tjw_control.test_first_cycle_after_reset``, ``test_tjw_control.test_reset_mid_load``
     - ``tjw_waf_cover.c_beat_after_reset``, ``tjw_waf_cover.c_flag_no_dict``
   * - A slow client holds the old image after a commit
     - ``test_tjw_flows.test_commit_with_open_requests``
     - ``tjw_waf_cover.c_flag_expired``, ``tjw_ctrl_cover.c_commit_with_open_requests``
   * - One-character tokens fill groups only to the segment end
     - ``test_tjw_targets.test_one_character_tokens``
     - ``tjw_lane_sched_cover.c_switch_inside_group``
   * - An escape cut by chunk framing
     - ``test_tjw_review.test_escape_split_by_chunk_framing``
     - ``tjw_normalizer_cover.c_escape_across_drop``
   * - Escapes that are not UTF-8
     - ``test_tjw_review.test_non_utf8_escapes``
     - ``tjw_normalizer_cover.c_escape_in_one_beat``
   * - A 9,000-byte Cookie line, then an injection
     - ``test_tjw_review.test_long_cookie_then_injection``
     - ``tjw_waf_cover.c_flag_malformed_line``
   * - A chunked body ending in a token, then a trailer
     - ``test_tjw_review.test_chunk_then_trailer``
     - ``tjw_framer_cover.cg_section_change.cp_change.drop_to_hdr``
   * - An expire beat inside a segment with a gap in ``tvalid``
     - ``test_tjw_review.test_release_during_tvalid_gap``, ``test_tjw_targets.test_release_under_load``
     - ``tjw_ingress_cover.c_segment_gap_during_sweep``, ``tjw_ingress_cover.c_expire_under_load``
   * - Transfer-Encoding and Content-Length lines judged line by line
     - ``test_tjw_review.test_transfer_encoding_lines``
     - ``tjw_waf_cover.c_flag_malformed_length``
   * - Tokens longer than 65,535 bytes
     - ``test_tjw_review.test_huge_tokens``, unit/hash ``test_saturated_lengths``
     - ``tjw_tokenizer_cover.c_token_length_saturated``
   * - A commit between image sampling and its reference
     - ``test_tjw_load.test_commit_under_load``, ``tjw_ctrl_checker`` assertions ``a_acquire_of_recent_active``, ``a_word_write_free_image``
     - ``tjw_ctrl_cover.c_commit_switches_image``
   * - A sequence cut by a run end of every kind (one rule: decoded as far as the rules allow)
     - ``test_tjw_encoded.test_undecided_tails``, unit/normalizer ``test_run_cuts``, unit/normalizer_back ``test_tail_flush``
     - ``tjw_normalizer_cover.cg_tail_flush``, ``tjw_normalizer_back_cover.g_length[n].g_cause[c].c_tail_flushed``
   * - A release sweep between segments of flows that hold tails, ending some requests and not others
     - ``test_tjw_encoded.test_release_with_held_tails``, unit/normalizer ``test_expire_between_segments``
     - ``tjw_waf_cover.c_flag_expired``
   * - Longest tails carried into every segment, three beats from two
     - ``test_tjw_encoded.test_longest_tails_every_segment``
     - ``tjw_normalizer_back_cover.c_stall``
   * - Latency with the normalizer three cycles longer, at both scrub intervals
     - ``test_tjw_targets.test_accept_rate_and_latency``, ``test_tjw_scrub_targets``
     - ``tjw_decision_checker.c_fall_through``
   * - ``NORM_CTRL`` resets to the release 1.1 behaviour
     - every release 1.1 test, unchanged, ``test_tjw_control.test_norm_ctrl_id_and_new_counters``
     - (register test)
   * - A check and its request's end in one lane group, the next or the one after, and an expire, close, abort, reopen or repair right after a check that fires
     - ``test_tjw_early.test_check_then_end``, ``test_beats_after_a_check``, ``test_one_flow_at_full_rate``, ``test_every_end_after_an_early_verdict``, unit/score ``test_check_cases``, ``formal/early``
     - ``tjw_score_cover`` check-then-end points, ``tjw_decision_cover.c_skipped_end_*``
   * - No-verdict records, the judge moved into the scoring unit, credits under a stalled port with two records a cycle
     - ``test_tjw_early.test_stalled_port_uses_every_credit``, ``test_tjw_early_targets``, ``formal/decision``, ``tjw_decision_checker.a_skip_not_written0/1``, ``tjw_decision_credit_checker.a_credits_conserved``
     - ``tjw_decision_cover.c_three_credits``, ``c_two_skipped``
   * - Bodies of 3-byte names and values on 4,096 flows, 8 paired token ends a beat, so 16 lookups and two lane groups a beat
     - ``test_tjw_bigram_targets.test_accept_rate_and_latency``, ``test_accept_rate_and_latency_short_interval``, ``test_paired_token_stress``
     - ``tjw_lane_sched_cover.c_group_with_bigram``
   * - No hash stage for the bigram indices, and the worst latency at 48 cycles with request ends moved to a later group
     - ``test_tjw_bigram_targets`` latency at both scrub intervals, unit/hash ``test_bigrams_random``, ``test_bigrams_short_tokens``, ``test_bigrams_back_to_back``, ``test_bigrams_one_flow``
     - ``tjw_dict_lookup_checker.c_bigram_hit``
   * - Every lookup in its own slot of the token beat, at most 16 a piece, so the lane scheduler takes slots one to one
     - ``test_tjw_bigram.test_dense_lookup_beats`` (beats of 16 and of 17 to 22 lookups), unit/tokenizer ``test_bigram_slot_counts``, unit/lane_sched ``test_bigram_full_beats``, ``formal/lane_sched``
     - ``tjw_tokenizer_cover.c_bigram_in_slot_zero``, ``tjw_lane_sched_cover.c_bigram_first_lane``
   * - A bigram minimum length below 2 counts as 2, so one-character tokens never pair
     - ``test_tjw_bigram_targets.test_one_character_tokens``, ``test_one_character_tokens_short_interval``, ``test_tjw_bigram.test_option_minimum_length``
     - ``tjw_lane_sched_cover.c_switch_inside_group``
   * - A release 1.3 file reloaded over a bigram image clears the option word
     - ``test_tjw_bigram.test_release_13_reload``, ``test_tjw_bigram_control.test_option_word_clearing``, ``tjw_ctrl_checker`` assertions ``a_option_cleared_after_commit``, ``a_option_changed_by_loader``
     - ``tjw_ctrl_cover.g_option[i].c_option_legacy_load_after_bigrams``
   * - A binding for the next connection written and answered while the previous connection waits in the pipeline behind held verdicts, so bindings are taken in acceptance order at the ingress
     - ``test_tjw_vhost.test_binding_behind_held_verdicts``, ``test_binding_writes``, ``formal/ingress_bind``, unit/ingress ``test_write_while_in_flight``
     - ``tjw_ingress_cover.c_binding_stale_beat``, ``tjw_ctrl_cover.c_bind_consumed``
   * - With HDR masked, a key-only Host key, its request's end and the next request in one beat, so the key takes a null slot ahead of the end
     - ``test_tjw_vhost.test_key_only_slot_pipelined``, ``test_key_only_slot_in_full_beats``, ``formal/lane_sched`` with the null bit, unit/tokenizer ``test_key_only``
     - ``tjw_tokenizer_cover.c_key_only_slot``, ``c_key_only_in_full_piece``, ``tjw_lane_sched_cover.c_null_before_marker``
   * - An attack string in a Host value with the feature on, split into words by the HOST column, and HOST tokens kept and paired under the HDR bits
     - ``test_tjw_vhost.test_attack_strings_in_host``, ``test_host_column_reset_and_width``, ``test_no_pair_across_field_name``
     - ``tjw_framer_cover.cg_section_change.cp_change.hdr_to_host``, ``tjw_waf_cover.cg_attack_class``
   * - A release sweep expires a request before its Host line, so the request teaches nothing
     - ``test_tjw_vhost.test_expiry_before_host``
     - ``tjw_waf_cover.c_flag_expired``, ``c_flag_vhost_mismatch``
   * - Segment starts paced by a store count and the flow left, in place of two cycles apart, for short segments that reach the lane scheduler closer together than at the input
     - unit/lane_sched ``test_back_to_back_starts``, ``test_start_after_left_flow``, ``test_short_segment_burst``, ``test_tjw_latency_burst.test_short_segments``, ``test_tjw_latency_load``, ``formal/lane_sched``
     - ``tjw_lane_sched_cover.c_five_segment_starts_in_a_row``, ``c_start_held_by_backlog``, ``c_start_held_by_left_flow``, ``tjw_score_cover.c_five_starts``
   * - Dense bodies of 16 inner ends a normalized beat no longer cost the tokenizer a bubble when no token is open before the beat
     - ``test_tjw_latency_burst.test_dense_then_short_early``, ``test_dense_then_short``
     - none of its own

Load, reset and boundary tests
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Test
     - Cover point
   * - A commit under the first target's load at 4,096 flows, with requests
       starting from 11 beats before the ``DICT_COMMIT`` write until
       ``DICT_ACTIVE`` first reads the new image (either image accepted for
       those, switch once in acceptance order, beats accepted on at least 99%
       of cycles)
     - ``test_tjw_load.test_commit_under_load``
     - ``tjw_ctrl_cover.c_commit_with_open_requests``
   * - A release sweep that expires requests under the first target's load,
       then the next request of each flow
     - ``test_tjw_load.test_release_sweep_under_load``
     - ``tjw_ingress_cover.c_expire_under_load``
   * - Counter high words: a low word deposited just below 2^32, the carry
       and the high-word latch of the read
     - ``test_tjw_load.test_counter_high_words``
     - ``tjw_ctrl_cover.c_counter_high_word``
   * - Reset in the middle of a release sweep, traffic in the first cycle after it
     - ``test_tjw_load.test_reset_mid_release``
     - ``tjw_ctrl_cover.c_reset_mid_sweep``
   * - Reset in the middle of a commit that waits for the loader, traffic in
       the first cycle after it
     - ``test_tjw_load.test_reset_mid_commit``
     - ``tjw_ctrl_cover.c_reset_mid_commit``
   * - A level hit in one vector and level 0 of the next vector in one word
     - ``test_tjw_edges.test_levels_next_vector``
     - none
   * - Request ends on the last lane of a normalized beat, alone, pipelined
       and in beats of 15 to 17 token ends
     - ``test_tjw_edges.test_request_end_on_last_lane``, unit/tokenizer ``test_request_end_on_last_lane``
     - ``tjw_framer_cover.c_request_end_at_beat_end``, ``tjw_tokenizer_cover.c_request_end_at_beat_end``
   * - Beats that are all escapes, at every alignment and split over segments
     - ``test_tjw_edges.test_escape_only_beats``
     - ``tjw_normalizer_cover.cg_escape_cut``
   * - Many removed bytes (chunk framing, escapes) ahead of request ends
     - ``test_tjw_edges.test_removed_bytes_before_ends``
     - ``tjw_normalizer_cover.c_escape_across_drop``
   * - A request cut inside an escape, after ``%`` and after ``%4``
     - ``test_tjw_corners.test_escape_cut_by_request_end``
     - ``tjw_normalizer_cover.c_escape_cut_by_request_end``

In the commit test under load, a request takes the image that is active at
the framer's state step, so only a request whose first byte is still
between ``s_axis_seg`` and the step when the commit takes effect can hold
the new image before ``DICT_ACTIVE`` shows it. At most 11 beats wait there:
two in the ingress input buffer, two in its output buffer, the framer's input
register and its spare, the four table stages and the step. The test
therefore opens its window of either image 11 accepted beats before it
issues the ``DICT_COMMIT`` write, and every request that starts earlier must
hold the old image.

Ingress unit testbench
----------------------

unit/ingress drives ``tjw_ingress`` with segments of one or two beats and
binding requests on its ``bind_*`` ports, the way the control unit holds a
request until ``bind_done``, and records the vhost, bound bit and mode of
every beat that leaves. It stands in for the two paths behind the ingress:
each segment's end is reported on its path's done input six cycles after
its last beat left, or, for a path the test holds, only when the test
releases it. Each test gives its outcome written out by hand, and every
test checks that a bound beat is an init first beat and that an unbound
beat carries vhost 0.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_bind_cancel_replace``
     - A bind taken by the open after it and by no later open, a bind cancelled before the open, and a bind replaced by a second one. ``ev_binding`` counts two
   * - ``test_open_flow_and_reopen``
     - A bind written while the flow is open waits for the flow's next start, an implicit open after a close, or an open on the open flow, whose injected close beat stays unbound
   * - ``test_write_while_in_flight``
     - Connection A's open waits inside the ingress with the output held while the binding for connection B is written and answered within two cycles. A stays unbound and B's open takes the binding (design review, row 26)
   * - ``test_write_against_reads``
     - One-beat opens of 16 bound flows arrive every cycle, so that every beat reads the binding RAM, while four more bindings are written. A write that loses the port is answered by its third cycle and holds the input (``ev_slow``), and every beat takes its own binding
   * - ``test_bound_opens_under_stalls``
     - One-beat opens of 64 bound flows arrive back to back while the output is ready in half of the cycles at random, so that vhosts join beats waiting in the output buffer and beats looked up behind the head. Every open takes its flow's binding and ``ev_binding`` counts 64
   * - ``test_reset_removes_bindings``
     - A reset removes a pending binding
   * - ``test_bound_modes``
     - A bound start takes the binding's HTTP2 bit whatever its bytes (a request with bit 1, the preface with bit 0), an unbound one the preface check, and every later beat of the life keeps the mode, also a new segment right behind a one-beat start and a reopen's close beat. 32 one-beat opens bound with alternate HTTP2 bits under random output stalls take their bits at the output
   * - ``test_preface_detection``
     - First beats with the preface's first four bytes packed, scattered by ``tkeep`` across groups of four and in the top bytes, a wrong or missing fourth byte, three valid bytes, no valid byte, a lower-case preface, a leading space, and 40 random patterns of up to eight valid bytes judged by the rule of the specification. Every beat of the segment gets the start's mode
   * - ``test_h2_disabled``
     - With ``cfg_h2_enable`` low a bound start with bit 1 and a preface start stay HTTP/1.1. A flow opened with the enable set stays HTTP/2 after it drops, until its next start
   * - ``test_reopen_across_modes``
     - An open with the preface on an open HTTP/1.1 flow with two segments in the framer path: the close beat goes to the framer, and the start waits with the input held until the third framer end is reported, counting at least 20 slow cycles. Then the same from HTTP/2 back to HTTP/1.1 on the HTTP/2 path
   * - ``test_bound_start_waits``
     - A bound one-beat open that leaves the input buffer in its lookup cycle takes its HTTP2 bit at the output and waits there while the framer path has a segment
   * - ``test_expire_and_repair_modes``
     - Expire beats of an HTTP/2 and an HTTP/1.1 flow, and a repair's closing beat of each, carry the flow's mode
   * - ``test_expire_during_opens``
     - One-beat opens of flows 0 to 15 with the release sweep started 0 to 7 cycles after the first, modes alternating by round, so that the sweep reaches a flow in the cycle after its start left
   * - ``test_reset_modes``
     - After reset a flow that was HTTP/2 has last mode HTTP/1.1, so its HTTP/2 start waits for the framer path

Normalizer unit testbench
-------------------------

unit/normalizer drives the normalizer's byte beats directly, so it can send
beats that are hard to get from the framer: holes and DROP bytes anywhere,
up to four request ends at any position, runs of any section with escapes,
plus signs and arbitrary bytes, and random image tags. The tests drive
``norm_ctrl`` themselves. We build the expected output of each flow as one
stream of bytes (value, section, image tag) and request ends (fields and
flags), by running every run through the model's ``normalize_run`` when it
ends, and we compare each output segment with the next piece of its flow's
stream. The output may cut a segment into beats in any way, and we check the
flow, ``first``, ``last``, ``init`` and ``close`` of each beat.

A segment end in the middle of a run must leave every byte that no later
byte of the run can change. We find those bytes by decoding the run with a
set of continuations that complete every kind of unfinished sequence, and
with the continuation that really follows. At ``NORM_CTRL`` 0 the segment
must end exactly there, as in release 1.1. With any optional step on, the
normalizer may hold up to 17 bytes more (``&am`` is an example, whose ``&``
cannot change), and the test logs how often it did.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_random_beats``
     - Six flows, beats of every mix of release 1.1, random valid and ready, at the reset setting
   * - ``test_full_rate``
     - Back-to-back beats and segments of two flows on one slice bank, output always ready
   * - ``test_marker_beyond_two_beats``
     - A residual of 31 bytes, then a 34-byte chunk (two held escape bytes that stay literal and 32 letters) with a request end after its last byte, which lands two beats and one byte into the repacker's pool (planted fault m08)
   * - ``test_eleven_escapes``
     - A held escape completed by a beat of ten more escapes and one byte, which then has eleven escapes ahead of it, within a segment and across segments of other flows
   * - ``test_output_stalls``
     - Output stalled for 40 cycles at a time behind beats of mostly removed bytes and many request ends
   * - ``test_reset_mid_traffic``
     - Reset with beats in flight, then every flow starts fresh
   * - ``test_split_level2_escapes``
     - Each of the seven forms of a second-level escape (``%25XY`` up to ``%25%3X%3Y``) split after each of its bytes, between two beats of a segment and between two segments with other flows in between, at settings 0, 1 and 7
   * - ``test_run_cuts``
     - A cut prefix of every kind of sequence ended by a section change inside the beat, by a request end at each position 0 to 32, and by close
   * - ``test_expire_between_segments``
     - One to three expire beats between two segments of a flow that holds a tail, with and without a request end, then the bytes that complete the sequence
   * - ``test_init_drops_tail``
     - A segment with ``init`` after one that left a tail, so the tail is lost and the new bytes decode alone
   * - ``test_ctrl_change_with_tails``
     - ``NORM_CTRL`` changed from each setting to each other while 13 flows hold tails of both halves in their slices. Each held sequence must leave decoded wholly under the old or wholly under the new setting, with ENCODED to match
   * - ``test_ctrl_change_in_traffic``
     - ``NORM_CTRL`` changed twelve times while beats of four flows are in flight. Each request is whole sequences separated by letters, and each sequence may leave decoded under either setting, but no byte may be lost or duplicated
   * - ``test_random_settings``
     - Random beats rich in nested escapes, references and overlong forms at each of the eight settings, random valid and ready, and at least one ENCODED request per setting with a step on
   * - ``test_pause_inside_segment``
     - The input idle for 30 cycles before a segment's last beat, at settings 0 and 7. Every byte already decided must have left by then, because a request's bytes never wait for later traffic
   * - ``test_stall_count``
     - Segments of two full beats, every other one carrying ``&#0000065`` into the next, at full rate. The beats out beyond the beats in must cost as many input cycles, counted on ``ev_norm_stall``, and the same traffic without the tail counts none
   * - ``test_host_runs``
     - Host values with escapes, references and overlong forms decoded and folded as HDR runs are (checked against the standard library's one-level decoding where that applies), whole and split inside a beat, at a beat end and across segments, at settings 0 and 7. An escape cut by a change between HDR and HOST, in either order, inside a beat, at a beat boundary or between segments, must not join

Every test of unit/normalizer and unit/normalizer_back also drives a random
vhost and bound bit with each init segment and random values with every
other beat, and checks that the binding leaves on the segment's first
output beat, in segment order, and that every other beat carries zeros.
HOST is one of the text sections of their random runs.

Normalizer back half unit testbench
-----------------------------------

unit/normalizer_back drives ``tjw_normalizer_back`` through its chunk ports
with chunks that the front half would never send in that mix: 40 bytes of
references or overlong forms, markers at every position and inside a
sequence, a section change at every lane, and markers that already carry
ENCODED. Lanes above the count and unused marker slots hold random values.
``s_chunk_hold`` is driven as the front half would drive it, on about half of
the chunks after which the flow's next item is a text byte, with that byte's
section, so a segment that ends before a new section must send its run whole.
The expected output of each run is the model's ``decode_step3`` followed by
case folding, and SEP bytes pass unchanged. The output check is the one of
the normalizer unit testbench, with up to 9 bytes of slack at a segment end.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_whole_chunk_sequences``
     - Segments of 40-byte chunks made wholly of references or overlong forms, taken one per cycle with the output always ready
   * - ``test_split_prefixes``
     - Every sequence kind split after each of its bytes, between chunks and between segments, at the four settings of step 3
   * - ``test_markers_everywhere``
     - A request end at each position 0 to 40 of a chunk, inside a would-be sequence
   * - ``test_section_lanes``
     - A section change at each lane, right after the start of a would-be sequence
   * - ``test_tail_flush``
     - A held tail of each length 1 to 9 ended by a section change in the chunk or in the next segment, a request end in the chunk, in the next segment or on an expire chunk, close, an expire chunk that keeps it, and ``init``
   * - ``test_encoded_marker``
     - Requests with and without decoded sequences whose markers arrive with ENCODED set or clear
   * - ``test_random_settings``
     - Random chunks at the four settings, random valid and output ready
   * - ``test_full_rate``
     - Back-to-back chunks and segments with the output always ready
   * - ``test_stall_count``
     - The stall count of the normalizer's test, at the back half's own ports

Decoding at the top level
-------------------------

``test_tjw_encoded`` drives the optional decoding steps through the whole
block, every test from a random start state and checked verdict by verdict
against the model, with the model's counters (``FLAG_ENCODED`` included).
Its sequences are typed in ``dv/tests/cases/encoded_sequences.txt``, in
groups. The verdict port stalls at random in some tests.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_undecided_tails``
     - Each prefix of every sequence kind (second-level escapes in every mix of encoded and plain ``%`` and digits, a 7-digit decimal and a 6-digit hex reference, each named reference and each overlong form) ends a segment, with another flow's segment before the rest, and its run is ended by a section change, a request end, a close, an abort and a reopen. A line over 8,192 bytes cuts every prefix of another group (MALFORMED_LINE)
   * - ``test_sequences_left_literal``
     - 8-digit runs, values of 256 and more, ``&#;``, ``&#x;``, upper-case names, continuation bytes out of range, overlong forms of code points of 0x80 and more, triple percent encoding: whole, split at every byte across segments, and cut by a request end
   * - ``test_release_with_held_tails``
     - A release sweep between the segments of flows that hold tails of both halves. Requests on the inactive image expire with their tails decoded ahead of the verdict, requests on the active image keep their tails for the next segment
   * - ``test_longest_tails_every_segment``
     - Segments that each carry the longest front and back tails into the flow's next segment with other flows between, then 64-byte segments whose literal tails make a segment leave with three beats from two, at full rate: nothing lost, order kept, ``SLOW_NORMALIZER`` counts
   * - ``test_sequence_only_beats_full_rate``
     - Bodies made wholly of escapes or wholly of references in long segments at full rate, with beats accepted measured
   * - ``test_chunk_lines_inside_sequences``
     - Chunk-size lines at every byte inside second-level escapes, references and overlong forms, with segments cut inside those lines
   * - ``test_norm_ctrl_changes``
     - ``NORM_CTRL`` written while flows hold tails and while traffic runs, each request checked against the model under the old and under the new setting, for requests made of one sequence, so either outcome is whole. Then writes between requests, checked exactly
   * - ``test_random_at_every_setting``
     - Random encoded traffic at each of the eight settings in turn, changed between requests

The four targets (``test_tjw_targets`` and ``test_tjw_scrub_targets``) are
measured with ``NORM_CTRL`` at 7, the corpus with encoded variants of its
attack strings (second-level escapes, decimal, hex and named references,
overlong forms) and an image built under the same setting. The other
release 1.1 tests run at the reset setting, unchanged, and so check that
the reset setting keeps the earlier behaviour.

Early verdict at the top level
------------------------------

``test_tjw_early`` drives checks and early verdicts through the whole
block from a random start state, and compares every verdict and the
model's counters (``FLAG_EARLY`` and ``EARLY_ENDED`` included) with the
model, which places each check from the specification: at every segment
end that leaves a request open, on the tokens whose end its streaming
decoder and tokenizer have already seen. Most tests use a uniform image in
which every word hits every vector at its top level, so that each token
adds a known weight to every class and a class wins after a chosen number
of tokens.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_check_then_end``
     - A segment whose check fires, then the flow's next segment back to back, or behind other flows' segments, ending the request after 0 to 16 tokens, so the end falls in the check's lane group, the next one or the one after. The flow's next request gets its own verdict
   * - ``test_specification_examples``
     - The examples of the specification's Early verdict section, each typed from the text
   * - ``test_beats_after_a_check``
     - A close, an abort, a reopen and the three kinds of framing repair right after a segment whose check fires
   * - ``test_one_flow_at_full_rate``
     - Back-to-back segments of one flow at full rate, with checks that fire and checks that don't
   * - ``test_stalled_port_uses_every_credit``
     - The verdict port held for 6,000 cycles under two markers per beat (checks and ends mixed) until the credits run out and the input stalls, then released with random stalls: nothing lost, no hang
   * - ``test_every_end_after_an_early_verdict``
     - Last byte, close, abort, reopen, expire and MALFORMED_LINE after an early verdict: no verdict, ``EARLY_ENDED`` counted, ``DICT_REFCOUNT`` back to zero
   * - ``test_expire_right_after_a_check``
     - A release sweep right after a segment whose check fires, on requests of the inactive image (expired, no verdict) and of the active image (a check that sends nothing)
   * - ``test_commit_and_sweep_with_every_flow_open``
     - All 4,096 flows hold open requests, 3,072 of them with early verdicts. A commit, a release sweep, a reload of the old image and new traffic on every flow
   * - ``test_check_with_held_tails``
     - Checks with the front and back tails held (``NORM_CTRL`` = 7) and a token open across the segment end; the early scores exclude them, with the token counts also worked out apart from the model
   * - ``test_held_tails_across_checks_that_send_nothing``
     - The same traffic with checks that never fire gives the same end verdicts as with no checks
   * - ``test_enabled_classes_only``
     - Each class enabled alone, and bit 0 written and ignored
   * - ``test_flags_kept_by_checks_that_do_not_fire``
     - ENCODED and DICT_ERROR of the bytes before a check that sends nothing reach the request's later verdict
   * - ``test_settings_written_under_traffic``
     - ``EARLY_CTRL`` and ``THRESH`` written under traffic: every request gets exactly one verdict, equal to that of a model run that switches the setting at one of its flow's beats. Then writes between requests, checked exactly
   * - ``test_early_registers``
     - ``EARLY_CTRL`` reset value, bit 0 reading 0, read-back, the ID and counters 41 and 42

``test_tjw_early_targets`` measures the targets with ``EARLY_CTRL`` = 0xFE
and ``NORM_CTRL`` = 7 on a load of half the encoded corpus and half one
round of the multi-segment corpus (long form and plain bodies and long
header blocks with the attack string early, late or absent), at the
default and at the shortest scrub interval. Its windows are 8,000 cycles
for the accept rate and 4,000 for one-character tokens, against 20,000 and
8,000 in the runs at the reset setting, to keep the test time down. It
logs every early verdict whose class differs from the model's class of the
whole request. The label agreement is measured at the reset setting only.
``test_tjw_early_covers`` reaches the cover points that the other tests
leave, and ``test_tjw_control.test_early_ctrl_register`` checks the
register from the control unit's side.

The release 1.2 tests run unchanged at the reset setting of ``EARLY_CTRL``.
The model test ``test_early.test_reset_setting_is_release_1_2`` also runs a
mixed stream at the reset setting and compares a digest of its verdicts and
counters with the one that release 1.2's model and dictionary builder give.
Its image is built with the builder's k-means replaced by a split of each
vector's values into levels of about equal weight in plain Python, so the
digest does not depend on how the installed NumPy rounds inside the k-means.
``test_builder_levels_are_lloyd_fixed_points`` checks the builder's own
k-means on the same training set, with tolerances: every value sits at its
nearest center, and every center is the weighted mean of its values.

Unit testbenches with checks: the framer's ``test_early_checks`` (checks
mid-header and mid-body, none between requests, after a close, an abort, a
discard or a MALFORMED_LINE cut, checks on repair and expire beats),
``test_early_fifth_marker``, ``test_early_off`` and ``test_early_mixed``;
the normalizer's and its back half's ``test_check_at_segment_end`` (every
kind of held tail, both halves at once, a check behind a request end) and
``test_checks_in_traffic``, placed and flagged by the streaming decoder;
the tokenizer's ``test_token_open_across_check``; the hash engine's and the
lane scheduler's ``test_check_markers`` and
``test_credit_returns_of_two_and_three``; the lookup's
``test_markers_pass``; and the scoring unit's ``test_check_cases`` (a check
and its request's end in one group, in the next and the one after, a check,
a switch to another flow and back at the shortest spacing, two checks of
one request) and ``test_random_checks``, against the unit test's own
reference of the judging rule.

Term bigrams at the top level
-----------------------------

``test_tjw_bigram`` drives term bigrams through the whole block from a
random start state and compares every verdict with the model, which forms
each request's bigrams from the option word of the image it holds. Most
tests also read ``BIGRAMS`` (counter 43) around their traffic and compare
the step with the pairs that the model's ``request_terms`` lists, so a pair
that is lost or formed twice shows even where it does not change a verdict.
``test_pairs_across_boundaries`` uses a uniform image in which every term
adds its class weight, so each verdict's scores count its tokens and
bigrams together.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_option_minimum_length``
     - Bigram minimum lengths 0, 1 and 2 in the option word (the last written alone with bits 63:16 set): the same traffic gives the same verdicts under each, and no one-character token pairs
   * - ``test_release_13_reload``
     - A bigram image committed and its option beat refused, then a commit of the other image, and the first reloaded from a file that stops at 0x18047 and committed: no bigrams, and the verdicts of that file alone. An option word written before an image's first commit stays through a load without one
   * - ``test_dense_lookup_beats``
     - Form bodies of 1- to 3-byte tokens on 12 flows, pipelined and cut at random bytes, with checks on and other flows between: full beats of exactly 16 lookups and of 17 to 22 must occur, and ``SLOW_TOKENIZER`` or ``SLOW_LANES`` must count
   * - ``test_pairs_across_boundaries``
     - The examples of the interface's Term bigrams section with the option word 0x0214: a pair across a beat end at every byte of a request, across segments with other flows between, across a check that fires and one that sends nothing, across held normalizer tails (``NORM_CTRL`` = 7, with and without checks) and across chunk framing with the segment cut at 16 places
   * - ``test_chain_breaks``
     - A SEP byte, a section change into a trailer, a request end with three requests in one beat, a short kept token, and a token too short to be kept, which breaks nothing. NO_DICT requests before any image. A close and an abort with B open, on the last beat or an empty beat after it. A release sweep in the middle of a chain, with the option beat refused while a request holds its image
   * - ``test_ecc_on_bigrams``
     - Words stored with a corrected error in every lane in the first half of each partition and an uncorrectable one in the last 128 words of partition 2, with the scrubber off: bigrams count in ``ECC_CORRECTED`` and ``ECC_UNCORR``, set DICT_ERROR and score corrected words exactly
   * - ``test_verdict_stall``
     - The verdict port held under pair-heavy traffic on 48 flows until the input has stalled for 500 cycles, then random backpressure: nothing lost, no hang
   * - ``test_commit_all_flows``
     - Every flow holds an open request in the middle of a chain while the active image changes from one with QUERY bigrams to one without, and back: each request is scored under its own image, three bigrams per flow, none joining two requests
   * - ``test_random_bigrams``
     - Five phases of random traffic on 40 flows with random ``NORM_CTRL``, ``SECTION_MASK``, ``MIN_TOKEN_LEN``, ``EARLY_CTRL`` and thresholds. Between phases the option word is rewritten alone, with the codebook, or left to the first burst's clear, and requests stay open across commits and release sweeps. Random backpressure and input gaps, counters compared with the model after each phase

``test_tjw_bigram_control`` checks the loader's side with little traffic,
reading ``cfg_bigram`` directly. ``test_id_range_and_counter`` covers the ID
0x544A5705, an option beat alone and behind codebook vector 8, bits 63:16
ignored, bursts that start at or cross 0x18050 refused, and counter 43
mapped while the word after it is not. ``test_option_word_clearing``
covers the clearing rules: bursts before an image's first commit leave its
word alone, the first accepted burst after a commit clears it and later
ones do not, a refused burst clears nothing, an option beat that is itself
the first burst after a commit is cleared and then written, and reset
clears both words.

``test_tjw_bigram_targets`` measures the targets under an image built from
the training set with bigrams in all five sections at the builder's default
minimum length of 2, with ``NORM_CTRL`` = 7 and the encoded corpus of
``test_tjw_targets``. The image's words are written into every lane's copy
through the testbench's back door, as in the scrubber's targets, and its
codebook and option word go through ``s_axi_dict``. The input queue is
topped up during each window rather than filled ahead, so little is left to
drain at rates near one half. The accept rate and latency are measured over
20,000 cycles at the default scrub interval and over 8,000 at ``INTERVAL``
1, and one-character tokens over 8,000 cycles at both. Label agreement is
measured at the default interval only, against the cosine reference with
the same bigram features, and the test also scores that reference against
the corpus labels with and without bigrams.

``test_paired_token_stress`` sends form bodies of 3-letter names and values,
8 paired token ends in every 32 bytes, at the default interval. The
interface's throughput note expects about half the line rate there, so the
test logs its rate and latency and asserts neither. Few requests end inside
its 8,000-cycle window, so its latency is taken over the whole run.

Figures from one run of ``make test`` (``test_tjw_bigram_targets``):

=========================================== ============= ============= ===========
Figure                                      INTERVAL 4096 INTERVAL 1    Target
=========================================== ============= ============= ===========
Beats accepted                              99.96%        99.99%        99% or more
Window of that rate                         20,000 cycles 8,000 cycles
Worst verdict latency                       48 cycles     47 cycles     48 cycles
One-character tokens, share of line rate    56.55%        56.55%        50% or more
Label agreement, 800 held-out requests      95.25%        not measured  95% or more
=========================================== ============= ============= ===========

The 38 requests on which the block and the reference disagree are listed in
the log. The cosine reference agrees with the corpus labels on 87.50% of the
held-out requests with bigram features and on 86.88% without them. The
stress run accepted beats on 55.59% of its 8,000 cycles, and its worst
verdict latency over the whole run was 94 cycles.

Some cases are not reached. A pair needs two tokens of at least 2 bytes, so
a 32-byte beat holds at most 22 lookups, and beats of 23 to 32 lookups
cannot be made from the ports. unit/tokenizer ``test_bigram_slot_counts``
drives beats of more slots directly, with reserved slots whose pairs do not
form. Bigrams across a framing repair and across a ``NORM_CTRL`` change with
a chain open are not tested. The targets module loads the image words
through the back door, so the loader writes of a bigram image are run only
by the images of ``test_tjw_bigram``.

The model's own tests (``dv/model/test_bigram.py``, ``make model-test``)
type each example of the interface's Term bigrams section, each break of
the chain, the charging rules, the option word's clearing rules and the
builder's images, and check the CRC packages against bitwise CRCs.

Unit testbenches with bigrams: the tokenizer's ``test_bigram_pairs``,
``test_bigram_slot_counts`` and ``test_bigram_random`` (see Tokenizer unit
testbench); the hash engine's ``test_bigrams_random``,
``test_bigrams_short_tokens`` (bigram slots in slot 0 after their token in
slot 15 of the beat before), ``test_bigrams_back_to_back`` (one-beat
segments of two flows on one bank at full rate) and
``test_bigrams_one_flow``, which compare each bigram record's indices with
the interface's hash, written out in the test; the lane scheduler's
``test_bigram_streams`` (order, the bigram bit and the two events under
stalls, sparse credits and scrub holds), ``test_bigram_full_beats`` and
``test_bigram_pair_first_lanes``; the lookup's ``test_bigram_lanes``; and
the scoring unit's ``test_bigram_groups``, ``test_bigram_dict_error`` (a
request of bigram lanes alone) and ``test_bigram_saturation``.

Virtual hosts at the top level
------------------------------

``test_tjw_vhost``, ``test_tjw_vhost_control`` and ``test_tjw_vhost_covers``
drive virtual hosts through the whole block and compare every verdict, its
vhost report (bits 46:37) and flags 11 to 13 included, with the model. At the
end of most tests they compare the counters with the model's, ``HOST_MATCHED``,
``HOST_UNMATCHED``, ``BINDINGS`` and the three flag counters among them.
Most tests start from an image that holds all 16 vhosts, write 16 aliases
for the sites listed in ``dv/tb/tjw_vhost.py`` (several sites share a vhost)
and set ``VHOST_CTRL.ENABLE``. A ``FLOW_BIND`` write is handed to the model
when the block answers it. The directed tests also hold both the block's and
the model's verdicts to the vhost of each request as worked out by hand from
the specification, so a case that the model gets wrong fails as well.

Bindings:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_tjw_vhost.test_binding_behind_held_verdicts``
     - Connection A on flow 0x2A1 is accepted while the verdict port is held and 80 verdicts of another flow wait ahead of it. The binding for the next connection B is then written and answered, and B's open is sent. A must stay unbound, and both of B's requests must use vhost 7 with VHOST_MISMATCH. ``BINDINGS`` reads 1
   * - ``test_tjw_vhost.test_binding_writes``
     - A binding written while its flow is open waits for the flow's next open. A cancel removes a binding and a second bind replaces the first. An open on an open flow (its request in progress ends TRUNCATED) and an implicit open after a close or an abort take the binding, and a close or an abort leaves it pending. Random backpressure, and ``BINDINGS`` reads 5
   * - ``test_tjw_vhost.test_bound_flows``
     - A flow bound to each of the 16 vhosts sends six requests whose Host names other sites, an unknown name, a mixed-case name with a port or nothing. Every request uses its binding, so the flow bound to vhost 0 learns nothing either
   * - ``test_tjw_vhost_covers.test_bindings_at_full_rate``
     - 40 bindings written eight at a time beside register reads, some with unused bits set, while another flow streams, so that writes can queue behind a waiting binding and meet the consumption of earlier ones. Each connection is queued after its binding is answered
   * - ``test_tjw_vhost_covers.test_binding_write_against_its_open``
     - A flow holds a binding to vhost 3 when a second binding, to vhost 9, is written between eight cycles before its connection's open and eight after, one offset per flow. The connection and the next one must use 3 and 9, or 9 and 0, and the outcomes are logged
   * - ``test_tjw_vhost_covers.test_binding_write_against_a_waiting_open``
     - The same with offsets from six cycles before to six after, but the open waits two cycles at the head of the ingress, behind a framing repair of the flow's open segment and the close beat of its reopen, and the connection's next segment is accepted behind it. A binding answered while the open waits leaves it a stale snapshot, and the segment behind shares its binding. The flow's five requests must use 0, 0, 3, 3 and 9, or 0, 0, 9, 9 and 0
   * - ``test_tjw_vhost_covers.test_reset_with_binding_in_flight``
     - Reset one cycle after a ``FLOW_BIND`` write is issued, and again after one was answered. The flow opens unbound, learns from its Host, and ``BINDINGS`` reads 0
   * - ``test_tjw_vhost_control.test_bindings_against_repair_and_reset``
     - A framing repair that only closes a segment leaves a pending binding, and a segment without ``first`` on a closed flow or an open on a beat without ``first`` takes it. Then a reset in the middle of traffic removes eight pending bindings, and the beat taken in the first cycle after reset opens one of those flows, which is unbound and learns

Keys and learning:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_tjw_vhost.test_keep_alive_learning``
     - The specification's keep-alive example on flow 0x2A1 (vhosts 0, 1 and 1, the first with VHOST_MISMATCH and the report 0, seen, matched, 1), and a flow of ten requests that walks through several sites, an unknown name, requests without a Host, mixed case and escaped host names (``wiki%2Eexample.org``, ``%42log.test``)
   * - ``test_tjw_vhost.test_host_split``
     - A Host value cut at every byte, across two segments with another flow between and across two beats of one segment. The key is whole either way, so the second request uses vhost 4
   * - ``test_tjw_vhost.test_host_lines``
     - Host first, between and after other fields, in any case, in the trailers only or in both header and trailers (trailer lines teach nothing), an empty value followed by a second Host line (its first token is the key), a blank value, two and three Host lines (the first key stands, HOST_DUPLICATE), ``Host :``, ``Hostname`` and ``X-Host`` (no key), bare LF endings, no space after the colon and a port alone. Each request is followed by one without a Host, which shows what the flow learned
   * - ``test_tjw_vhost.test_ipv6_literal``
     - The specification's IPv6 example. With the reset column the key ``[2001`` names nothing, and with ``DELIM_CLASS[0x3A]`` = 0x1F the whole value is the key and its alias names vhost 9
   * - ``test_tjw_vhost.test_key_only_slot_pipelined``
     - With HDR out of ``SECTION_MASK``, so every key is key-only, four pipelined requests are sent at each of the 32 alignments to the beat. One alignment gives the beat ``Host: api.example.com\r\n\r\nGET /v1`` of the review row, and every alignment must give vhosts 0, 1, 2 and 3 and four tokens per verdict (the keys not counted)
   * - ``test_tjw_vhost.test_key_only_slot_in_full_beats``
     - Form posts with a one-character Host, bare LF endings and bodies of one-character tokens, HDR masked, at every alignment. Where the beat starts at the Host line's LF it holds the key-only slot and 15 token ends, and the other alignments place the key elsewhere among 16 or more slots. ``SLOW_TOKENIZER`` is logged
   * - ``test_tjw_vhost_covers.test_key_places``
     - A key whose token ends at position 0 of a beat, a second Host line's token in the beat of a key already taken, and a key taken in one segment with more HOST tokens in the flow's next segment
   * - ``test_tjw_vhost_covers.test_keys_in_one_beat``
     - Requests of a few bytes with one-character Hosts, so that a beat holds up to four keys and their request ends, at every alignment. Each request must use the vhost its predecessor named. ``SLOW_TOKENIZER`` is logged, not checked
   * - ``test_tjw_vhost.test_expiry_before_host``
     - Request 1 of an unbound flow that learned vhost 1, and of a flow bound to vhost 4, has sent only its request line when a commit and a release sweep expire it. Its Host line is muted, so request 2 uses vhost 1 or 4 and is flagged VHOST_MISMATCH, because its own Host names vhost 2
   * - ``test_tjw_vhost_control.test_early_verdicts_and_host``
     - On an image in which any token fires class 2, checks before the Host line, inside its value, after the first Host line and after a second. The early verdict reports the Host result as far as it was seen, the end sends nothing and counts in ``EARLY_ENDED``, and the key still teaches the unbound flows, whose next request uses vhost 2. A bound flow keeps vhost 11

HOST column and bigrams:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_tjw_vhost.test_attack_strings_in_host``
     - An attack string of each class as a Host value, each followed by a request for ``shop.example.com``, with bigrams in every section, first with the feature on and then off. Verdicts, token counts and ``BIGRAMS`` follow the model, and with the feature off every vhost field and flags 11 to 13 are zero
   * - ``test_tjw_vhost.test_host_column_reset_and_width``
     - ``DELIM_CLASS`` of all 256 bytes read after reset against the testbench's copy of the specification's table, then five writes, two of them with bits above bit 5 set, each read back as its low six bits
   * - ``test_tjw_vhost.test_no_pair_across_field_name``
     - With bigrams in every section, ``Host: admin panel``, ``Host:admin``, ``host:union select`` and ``X-Host: admin panel``, then the same lines with ``:`` cleared from the HDR column so that the name touches the value. ``BIGRAMS`` must step by 2, 1 and 2 for the first three lines (the request line's pair and the value's pair, none from ``host`` to the value)
   * - ``test_tjw_vhost_control.test_bigrams_with_vhosts``
     - The requests of the bigram tests with their Host replaced by a site, ``union select``, ``etc passwd`` or ``x<script>alert(1)``, on 12 bound and 12 unbound flows with bigrams in every section. At least one bigram must form

Settings, images and limits:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_tjw_vhost_control.test_registers``
     - The ID 0x544A5706, ``VHOST_CTRL`` (reset 0, bit 0 only), ``FLOW_BIND`` reading 0, the 32 alias entries after reset and read back (``ALIAS_VHOST`` keeps VALID and bits 3:0), SLVERR for the unmapped words around them and past the last counter, counters 44 to 49 at zero, and bursts at the end of each image range (0x18050 alone, 0x18048 and 0x18040 up to 0x18057 accepted, a burst at 0x18058 or crossing it refused)
   * - ``test_tjw_vhost_control.test_enable_between_requests``
     - ``ENABLE`` set and cleared between requests in seven steps, for a flow bound while the feature was off (vhost 5) and an unbound one. With it clear a verdict's vhost fields and flags are zero and Host values teach nothing, the binding is still consumed and used once the feature is on, and the unbound flow keeps what it learned across a period with the feature off
   * - ``test_tjw_vhost_control.test_enable_mid_request``
     - ``ENABLE`` toggled 12 times while 32 bound keep-alive flows and 16 unbound single-request connections stream and the verdict port stalls. A request in flight at a toggle may use vhost 0 or its binding, every request gets one verdict in order, and the others match the model. The test fails if no toggle met a request in flight
   * - ``test_tjw_vhost_control.test_alias_writes_mid_traffic``
     - Eight alias writes while 40 unbound keep-alive flows stream requests for their sites: an entry moved to another vhost, invalidated and made valid again, and a lower entry that takes over the same key. A request in flight may name the old or the new vhost, and its flow's later requests up to the first with a key may use either
   * - ``test_tjw_vhost.test_absent_vhost``
     - The specification's absent vhost example with the mask 0x000E: a flow bound to 5 uses vhost 0 with VHOST_ABSENT, one bound to 2 uses 2, and an unbound flow that learns vhost 4 uses 0 with VHOST_ABSENT and later vhost 3 without
   * - ``test_tjw_vhost_control.test_commit_between_masks_with_all_flows_open``
     - All 4,096 flows hold request 1 open on image 0 (vhosts 1 to 7 present) when image 1 (vhosts 8 to 15) is committed. Half the flows are bound to vhosts 0 to 15 and the others learned a vhost from request 0. Requests 0 and 1 hold image 0 and request 2 holds image 1, and VHOST_ABSENT must occur
   * - ``test_tjw_vhost_control.test_release_14_reload``
     - Image 0 with vhosts 1 to 15 is used, made inactive, reloaded from a file that ends at 0x1804F and committed again. A flow bound to vhost 6 and one that learned vhost 1 then use vhost 0 with VHOST_ABSENT. A second option word written alone (vhost 6) before the next commit makes the bound flow use 6 again
   * - ``test_tjw_vhost_control.test_ecc_on_salted_words``
     - With the scrubber off, a flow bound to vhost 6 looks up one URI token per request: clean, with one bit flipped in every lane at the salted index of partition 0 or 2, with two bits flipped in partition 1, and with bits flipped only at the token's vhost 0 index, which the request never reads. ``ECC_CORRECTED`` must read 2 and ``ECC_UNCORR`` 1
   * - ``test_tjw_vhost_control.test_stalled_verdict_port``
     - 64 flows, half of them bound, with keep-alive and single-request connections, and the verdict port stalled for 200 to 1,500 cycles at a time, so the stall reaches the input (``INPUT_STALLS``) while keys, ends and bindings are in flight

The tests that change a setting under traffic check the requests in flight
with a predicate (``SettingWindow`` in ``dv/tb/tjw_vhost.py``). A request
whose verdict had not left when the write was issued, or whose bytes were
accepted up to 64 cycles after the write was answered, may take either
setting. It must still get exactly one verdict, in order, with its flow,
request number, image and framer flags, and with a vhost and named vhost
from the allowed sets. Requests outside the window are compared exactly.

``test_tjw_vhost_random`` sends random connections over all 4,096 flows and
checks them verdict by verdict. 40% of the connections are bound before
they are queued (and 5% of the others cancel a binding), 60% are keep-alive
with 2 to 5 requests, and 10% are left open, so that the flow's next
connection opens on an open flow. A new connection is queued only when its
flow's earlier beats have all been accepted, so the order of a binding
against its segments is never free. The Host values are sites with random
case, ports and an escaped dot, unknown names, none, empty or blank values,
an attack string and an IPv6 literal, and 5% of the requests carry a second
Host line. Requests come from the random and the malformed request
generators, in segments of 24 to 600 bytes with 5% holes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_random_mix``
     - 700 connections with random backpressure. Bound flows, VHOST_MISMATCH and more than eight vhosts must occur
   * - ``test_random_mix_bigrams_and_stalls``
     - 500 connections with bigrams in every section, stalls of 100 to 800 cycles and the mask 0xBDFF, which leaves out vhosts 9 and 14, so VHOST_ABSENT must also occur

Each example of the specification's Virtual hosts section is run at the top
level as follows. The model's own tests type every example as well.

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Example
     - Test
     - Cover point
   * - Keep-alive learning
     - ``test_tjw_vhost.test_keep_alive_learning``, the example itself
     - ``tjw_waf_cover.c_flag_vhost_mismatch``, ``c_host_matched``
   * - Key, end and next request in one beat
     - ``test_tjw_vhost.test_key_only_slot_pipelined`` (the example's beat among its 32 alignments, with HDR masked), ``test_tjw_vhost_covers.test_keys_in_one_beat`` (HDR kept, one-character hosts)
     - ``tjw_lane_sched_cover.c_null_before_marker``
   * - Bound flow
     - ``test_tjw_vhost.test_bound_flows``, ``test_binding_behind_held_verdicts``
     - ``tjw_framer_cover.c_bound_start``, ``tjw_waf_cover.c_flag_vhost_mismatch``
   * - HDR masked
     - ``test_tjw_vhost.test_key_only_slot_pipelined``, ``test_key_only_slot_in_full_beats``
     - ``tjw_tokenizer_cover.c_key_only_slot``, ``c_key_only_in_full_piece``
   * - IPv6 literal
     - ``test_tjw_vhost.test_ipv6_literal``
     - ``tjw_waf_cover.c_host_unmatched``
   * - Attack string
     - ``test_tjw_vhost.test_attack_strings_in_host``, ``test_no_pair_across_field_name``
     - ``tjw_framer_cover.cg_section_change.cp_change.hdr_to_host``
   * - Expiry before the Host line
     - ``test_tjw_vhost.test_expiry_before_host``
     - ``tjw_waf_cover.c_flag_expired``
   * - Absent vhost
     - ``test_tjw_vhost.test_absent_vhost``
     - ``tjw_waf_cover.c_flag_vhost_absent``

``test_tjw_vhost_targets`` measures the targets with the feature on. Its
image is built with bigrams in all five sections from a training set per
site (three sites, vhosts 1 to 3, 150 requests per class each) and one more
set for vhost 0, with ``NORM_CTRL`` = 7, under the term split of the
interface specification (Virtual hosts). The image's words go into every
lane's copy through the testbench's back door, its codebook and both option
words through ``s_axi_dict``, and the sites' aliases are written. About half
the flows are bound to their site before they open, and the others learn it
from their Host. Each flow sends keep-alive requests of one site, taken from
the training sets and from the site connections at the generator's own
held-out seed (22), topped up during the window. The accept rate and latency
are measured over 20,000 cycles and one-character tokens (form posts with a
site's Host) over 8,000, both at the default scrub interval only. Label
agreement is measured on 960 held-out requests in connections drawn at
generator seed 29 (``HELDOUT_SEED``) with the generator's held-out settings,
half of them bound, against the cosine reference of the vhost each request
was scored with. The same connections are then run unbound on one shared
dictionary built from all the training sets, against its own reference.

The connections at seed 22 are the corpus that the term split was chosen
after, so they are not held out for the accuracy target. With the equal
split and vhost 0 on its own training set they gave 94.69%, and with the
present split 95.42%. Seed 29 was drawn after the split was fixed in the
builder and the specification, and its held-out set was run once for this
target, in the run below.

Figures from one run of ``test_tjw_vhost_targets`` at seed 1 (``make test``):

=========================================== ============== ===========
Figure                                      INTERVAL 4096  Target
=========================================== ============== ===========
Beats accepted over 20,000 cycles           99.92%         99% or more
Worst verdict latency, 1,733 verdicts       48 cycles      48 cycles
One-character tokens, share of line rate    56.52%         50% or more
Label agreement, 960 held-out requests      95.52%         95% or more
=========================================== ============== ===========

Every verdict of that run equals the model's. The agreement is 95.15% on
the 474 requests of bound connections and 95.88% on the 486 of learned
ones, with 43 misses listed in the log. The shared dictionary agrees with
its own reference on 98.02%. Against the corpus labels the block scores
94.79% with vhosts and 95.31% with the shared dictionary. In the
accept-rate run 2,066 of the 4,096 flows were bound, no scrub hold fell in
the window, and the verdicts used vhosts 0 to 3.

The model's own tests (``dv/model/test_vhost.py``, ``make model-test``) type
each example of the Virtual hosts section and check the salt table against
the specification's, the example keys against ``zlib.crc32``, the reset HOST
column, the HOST section rules, the alias table, the binding rules, the
mask word rules, a release 1.4 file, the builder's per-vhost images and
term split, and the site corpus.

Some cases are left to the unit testbenches. A NO_DICT request that keeps a
nonzero vhost missing from the mask is run only by unit/hash
``test_vhost_random`` and the model's tests. The input hold of a binding write that loses the RAM
port (``SLOW_INGRESS``) is timed only by unit/ingress
``test_write_against_reads``. Beats with three to five keys, which take the
tokenizer's extra cycle, are checked cycle by cycle only by unit/tokenizer,
because the top-level tests log ``SLOW_TOKENIZER`` without checking it.

The unit testbenches of the ingress, normalizer, tokenizer and lookup list
their virtual host cases in their own sections. The framer's testbench
tags Host lines with a model of its own (``dv/unit/framer/framer_host.py``)
in every test run with ``ENABLE`` set, and every test checks that each init
beat carries the binding sent with its segment and that no other beat
carries one. The hash engine's testbench follows each flow's vhost with a
model written from the specification (``VhostModel`` in its test file). The
new cases of these four units are:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Case
   * - unit/framer ``test_host_lines``
     - Host values tagged HOST with ``ENABLE`` set and untagged with it clear: a plain value, a late ``hOsT:`` line with bare LF endings, an empty value, ``Host :`` and ``Hosts:``, a stray CR in the value (SEP), a Host line in the chunk data and in the trailers, and one in a body
   * - unit/framer ``test_host_splits``
     - A Host line cut at every byte, across beats of one segment and across segments with another flow between
   * - unit/framer ``test_host_duplicate``
     - HOST_DUPLICATE from the second Host line's colon on, on checks after it and on the end, with two empty values and three lines, and no flag with ``ENABLE`` clear
   * - unit/framer ``test_host_muted``
     - A MALFORMED_LINE cut before the Host line (a long target or header) and inside a long Host value, and a release sweep that expires a request before its Host line, so the muted bytes are not HOST
   * - unit/framer ``test_host_bindings``
     - Random vhosts and bound bits on starting segments: the binding leaves with ``byte_init`` and only there
   * - unit/framer ``test_host_random``
     - Host-heavy traffic with malformed requests and damaged bytes, cut anywhere, with checks, repairs, closes, aborts and expiries
   * - unit/framer ``test_host_full_rate``
     - With Host lines tagged a beat is still taken every cycle, but for the counted exceptions
   * - unit/framer ``test_host_duplicate_splits``
     - Two Host lines with the beat cut at every byte and segments cut at three random places
   * - unit/framer ``test_host_enable_changes``
     - ``ENABLE`` changed between two segments of a request: a Host line counts only in beats that saw it set
   * - unit/hash ``test_vhost_random``
     - Keys among tokens of 1 to 300 bytes, matched against an alias table with repeated and invalid entries, bound and unbound flows, masks on both images, NO_DICT requests, checks and backpressure. Each of the model's cases must occur, a NO_DICT request with a vhost outside the mask among them
   * - unit/hash ``test_vhost_learning_in_beat``
     - Short tokens and up to four markers a beat, so that a key, its request's end and the next request's first token often share a beat, and the next request must use the vhost the key named
   * - unit/hash ``test_vhost_back_to_back``
     - One-beat segments of two flows on one bank at full rate, so that a flow's vhost often comes from the working registers rather than the slice
   * - unit/hash ``test_vhost_enable_clear``
     - With the feature disabled every slot and marker uses vhost 0, while bindings and keys are still taken and the Host result is still reported
   * - unit/hash ``test_vhost_bigrams``
     - Bigram slots carry their request's vhost, and key-only slots between paired tokens neither form nor break a pair
   * - unit/lane_sched ``test_null_slots``
     - Null slots mixed with tokens, bigrams and markers under input stalls, sparse credits and scrub holds: every slot leaves once, in order, with its null bit, and the events leave null lanes out
   * - unit/lane_sched ``test_null_slot_at_request_end``
     - Seven beats of 16 slots as with HDR masked, each with a key-only slot, a request end at the same slot count and the next request's first token. The null lane leaves ahead of the marker and is not counted
   * - unit/score ``test_null_lanes``
     - Null lanes among tokens, bigrams, request ends and checks, their hit records carrying random hits and error bits: they add no score, no token and no DICT_ERROR
   * - unit/score ``test_null_only_request``
     - A request of null lanes alone with error bits set ends with zero scores, no tokens and no DICT_ERROR, and the flow's next request counts from zero
   * - unit/score ``test_vhost_fields``
     - Every end and check record carries its marker's vhost report and flags 11 to 13, early verdicts included

HTTP/2
------

Every HTTP/2 top-level test compares each verdict, and the counters where it
reads them, with the model (``dv/model/tjw_h2.py`` and ``tjw_hpack.py``),
whose HPACK decoding is checked against the ``hpack`` package's decoder and
the examples of RFC 7541 Appendix C in ``dv/model/test_hpack.py``. Client
connections come from the ``h2`` package with ``hpack``'s encoder
(``dv/tb/tjw_h2_traffic.py``), and faulty frames are made with
``hyperframe``. Verdicts of HTTP/1.1 and HTTP/2 flows are kept in order
among flows of one mode only, as the specification allows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Cases
   * - ``test_tjw_h2``
     - The C.3 and C.4 requests as HEADERS frames on one connection; the
       upload and GET example; a browser connection; header blocks split
       across beats and segments with other flows between; two and three
       frames in a beat; PRIORITY and PADDED; trailers; bound and detected
       connections; HTTP/1.1 and HTTP/2 flows mixed
   * - ``test_tjw_h2_review``
     - The design review's rows 30 to 37 (the design review names each
       case). ``test_context_pool_and_list_filled``,
       ``test_huffman_code_lengths`` and ``test_latency_behind_an_expansion``
       are known failures on throughput and latency
   * - ``test_tjw_h2_limits``
     - The pool and the list full, no slot, copies smaller than the table,
       size updates, fields of 8,192 and 8,193 bytes, the list limit, every
       connection and request error, RST_STREAM after an early verdict,
       connection ends with four streams and a block, a release sweep, a
       commit with every flow holding requests (a known failure on
       throughput), ``H2_CTRL`` toggled, ``HPACK_SLOT`` refused, a reset in a
       header block with an access in the first cycle after it, the verdict
       port stalled
   * - ``test_tjw_h2_random``
     - Random mixes of HTTP/1.1 and HTTP/2 connections over 4,096 flows,
       bound and unbound, two seeds, one with early verdicts, bigrams and
       256-byte slots
   * - unit/h2_huffman
     - Strings of every code length against the ``hpack`` package, beats of
       1 to 32 bytes with gaps and backpressure, pauses and resumes at every
       byte, every fault; coded bits a cycle measured
   * - unit/h2_frame
     - Client connections and hand-made frames against a reference built on
       ``hyperframe``'s parse, cuts at every byte of the preface and of every
       frame header, every frame error. ``test_two_headers_a_beat`` is a
       known failure (a cycle per frame)
   * - unit/h2_hpack
     - Header blocks from ``hpack.Encoder`` and typed from the RFC, cut at
       every byte across segments, slots of 256 and 4,096 bytes, no slot,
       every HPACK error, against ``hpack.Decoder`` and the model's copy rule
   * - unit/h2_build
     - Items driven directly, see the request builder section below

Contexts downstream of the framer
---------------------------------

The framer's segments reach the normalizer on the flows' own contexts, so
every top-level test runs them as before. The unit testbenches drive the
context apart from the flow. Those of the normalizer, its back half and the
tokenizer run each stream on a context of its own, every second pair in the
upper half of the contexts, and let two streams share one flow ID, as two
requests of an HTTP/2 connection do. State kept by flow instead of context
would then mix two streams. The lane scheduler's testbench gives every
segment a random context and ``conn``, and the lookup's checks that every
segment field leaves with its group. The new cases are:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Case
   * - unit/hash ``test_vhost_shared_flows``
     - Two contexts per flow with keys, learning, bound connections and checks. A connection's vhost starts from the binding at its ``conn``, a request starts from its connection's vhost, keeps it while the other context's requests teach the connection another, and learning at any request's end reaches the connection. The model keeps the connection per flow and the request per context
   * - unit/hash ``test_vhost_shared_back_to_back``
     - One-beat segments of four contexts on two flows at full rate, so that context and connection state come from the working registers, each by its own key
   * - unit/score ``test_h2_numbering``
     - HTTP/2 markers of two contexts per flow, with checks that fire and that do not: each connection numbers the verdicts it sends from 0 after its ``conn``, across a switch between its contexts in one group and a start on the flow just left, and across new connections on a flow
   * - unit/score ``test_h2_numbering_back_to_back``
     - Short segments of one flow's two contexts at full rate, every check firing, so that most starts take the connection's count from the working registers
   * - unit/byte_arbiter ``test_random_segments``
     - Segments of one to five beats from both sources with gaps inside segments and output stalls, against a reference of the rule: every beat once, each source in order, segments whole, the other source next when it waits at a segment end
   * - unit/byte_arbiter ``test_both_busy``
     - Both sources always waiting: the owner alternates at every segment end
   * - unit/byte_arbiter ``test_framer_alone``
     - With source 1 idle, source 0's ready equals the normalizer's ready in every cycle, so the framer's path waits no cycle
   * - unit/byte_arbiter ``test_source_one_alone``
     - Source 0 idle after reset: the owner moves to source 1 and stays

Segment start pacing
--------------------

The lane scheduler paces segment starts by the two rules of the
microarchitecture's Segment start pacing section, the store count and the
flow left. unit/lane_sched checks every group of every test against a
reference of those rules (``StartRule`` in its test file), and unit/score
cuts the groups of every test by the same rules, so its random tests also
put starts in consecutive groups. ``test_tjw_latency_burst`` sends bursts of
short encoded segments at full rate with ``NORM_CTRL`` = 7, where the units
ahead of the lane scheduler shrink the segments and bring their starts
closer together. It compares every verdict and the counters with the model
and holds the worst latency of request ends and of early verdicts to 48
cycles.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Case
   * - unit/lane_sched ``test_back_to_back_starts``
     - 21 empty segments of different flows queued from idle: starts in groups 0 to 4, four cycles held while two stores wait, then four starts and four held cycles in turn, at exactly the groups that the reference gives
   * - unit/lane_sched ``test_start_after_left_flow``
     - One-token segments of flows D, A, B and A: the second start of A comes in the cycle after B's start left A, so it waits one cycle. Then B, C, A and A, where no start waits, because a start of the flow that the start before it began, or of a flow left two starts before, is allowed
   * - unit/lane_sched ``test_short_segment_burst``
     - 40 one-beat segments of three flows at full rate, each of up to four tokens and a request end: one segment and its marker a group, with starts held both by the store count and by the flow left
   * - unit/score ``test_dense_segment_starts``
     - 800 short segments at full rate on six flows whose contexts share one bank of each slice, with checks, cut as densely as the rules allow. Starts in consecutive groups, five in a row, a switch right after a start, two opens in a row and a start back to the context left two groups before must all occur
   * - unit/score ``test_dense_segment_starts_h2``
     - The same with 1,200 segments of HTTP/2 connections of two contexts each, on four flows whose request numbers share one bank of the number slice
   * - unit/score ``test_start_bursts``
     - Five starts in a row on one bank with one back to the flow that the start two groups before left, starts and switches in turn, and opens back to back. Requests stay open across segments, so every start must find its flow's newest state
   * - unit/score ``test_h2_start_burst``
     - Five starts in a row over two contexts each of two HTTP/2 connections whose numbers share a bank, so each connection's number comes from the working registers or from the number slice, stored in the cycle of the lookup or the cycle after it
   * - ``test_tjw_latency_load.test_request_end_latency``
     - Random GETs and form POSTs with one value word in five encoded letter by letter as ``%XX``, ``%25xx`` or ``&#NNN;``, over 4,096 flows in segments of 64 to 1,460 bytes (a short tail joins the piece before it) and at most 7 token ends in any 32 decoded bytes, an image of dense random words, ``NORM_CTRL`` = 7, 20,000 cycles at full rate: accept rate and worst request-end latency, every verdict and the counters against the model
   * - ``test_tjw_latency_load.test_early_latency``
     - The same with ``EARLY_CTRL`` = 0xFE, early verdicts within 48 cycles of their segment's last beat
   * - ``test_tjw_latency_load.test_early_latency_scrub_interval_1``
     - The same at ``SCRUB_CTRL`` ``INTERVAL`` 1
   * - ``test_tjw_latency_burst.test_short_segments``
     - 1,500 segments of 64 bytes (a fifth of them up to 16 bytes longer) on 300 flows, each ending one GET in its first or second beat and starting the next, with no flow sending two segments in a row
   * - ``test_tjw_latency_burst.test_dense_then_short``
     - For POSTs of 536 and then 540 bytes, 20 POSTs each on a flow of its own, with 8 token ends in every beat of the body, each followed by four short segments of 9 to 16 tokens on other flows
   * - ``test_tjw_latency_burst.test_dense_then_short_early``
     - The same with ``EARLY_CTRL`` = 0xFE and an attack word in half of the short requests. Before the tokenizer's piece check looked at the open bit, the 16 inner ends of each normalized body beat cost a bubble, the normalizer's FIFO filled and held the input, and a request-end and an early verdict left after 49 cycles

Scrubber
--------

The scrubber's tests are in ``test_tjw_scrub`` and ``test_tjw_scrub_targets``
and run with ``make test``, from a random start state. Each test resets the
block, writes image 0 into every lane's copy through the testbench back door
(the codebook through ``s_axi_dict``), commits it, and then corrupts chosen
copies through the same back door. The scrubber's
model (``dv/model/tjw_scrub.py``) takes the lane copies of an address and
gives the outcome of a visit: the reference of each partition, the copies
logged and written, the persistent faults after the re-read, the counter
steps and the log events in order. A pass walks every address of the valid
images in the scrubber's order. The tests compare the model's pass with the
events at the lookup's ``ev_scrub_*`` ports, with the scrubber counters, with
``ECC_LOG`` and with the copies read back through the back door. Verdicts
are checked against the reference model as in every other test, and the
traffic of a test keeps away from any word that a lane cannot decode.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Test
     - Cover point
   * - Under the first target's load at ``INTERVAL`` 1: single errors in
       every lane of a word that every request reads, a double error in one
       lane's copy (repaired from another lane) and a partition that no lane
       decodes. One pass writes nine copies, counts one uncorrectable
       partition, and ``ECC_CORRECTED`` stops growing afterwards. The
       uncorrectable partition takes over ``ECC_LOG``.
     - ``test_tjw_scrub.test_repair_single_and_double_under_load``
     - ``tjw_dict_scrub_checker.c_scrub_corrected``, ``c_scrub_uncorrectable``, ``c_scrub_multiple``, ``tjw_ctrl_cover.c_log_takeover``
   * - A data bit of lane 5, partition 1, address 0x123 held at 1 by the
       testbench (design review, the stuck bit row): one persistent fault per
       pass, counted and offered to the log with the re-read's syndrome, the
       pass completes, and beats are accepted on at least 99% of the cycles
       until the walk has passed the word
     - ``test_tjw_scrub.test_stuck_bit_under_load``
     - ``tjw_dict_scrub_checker.c_scrub_persistent``, ``c_check_after_write``, ``tjw_ctrl_cover.c_count_scrub_persist``
   * - Reload of the inactive image under full load at ``INTERVAL`` 0
       (design review, the reload row), with errors in the old words ahead of the
       walk: beats accepted on at least 99% of the reload's cycles, at most
       one hold per 65 cycles, the load completes, visits dropped by loader
       writes, and every copy holds the new word afterwards
     - ``test_tjw_scrub.test_reload_inactive_image_at_full_load``
     - ``tjw_dict_scrub_checker.c_write_back_dropped``, ``c_forced_hold``, ``tjw_lane_sched_cover.c_scrub_hold_group_ready``
   * - Only image 0 valid: ``SCRUB_STATUS.IMAGE`` and the status port never
       show image 1, and two passes complete
     - ``test_tjw_scrub.test_image_never_committed_is_skipped``
     - ``tjw_dict_scrub_checker.c_image_skipped``, ``c_pass_completed``
   * - A commit of image 1 and a release sweep that expires 32 requests, in
       the middle of a pass: the walk follows the model's order, image 1 is
       visited from the walk's place at the commit on, and the next pass
       covers all 4,096 places
     - ``test_tjw_scrub.test_commit_and_release_during_pass``
     - ``tjw_dict_scrub_checker.c_scrub_clean``, ``c_pass_completed``
   * - Reset 2 to 9 cycles after a visit's first read found a bad copy, at
       ``INTERVAL`` 8, so before and at its write-back, with a beat in the
       first cycle after reset: the copy is either the bad one or repaired,
       counters and ``SCRUB_STATUS`` read 0, and the next pass repairs it
     - ``test_tjw_scrub.test_reset_during_visit_and_write_back``
     - ``tjw_waf_cover.c_beat_after_reset``, ``tjw_dict_scrub_checker.c_scrub_corrected``
   * - The first and third targets (beats accepted, worst verdict latency)
       at ``INTERVAL`` 4,096, the reset value, and at ``INTERVAL`` 1
     - ``test_tjw_scrub_targets.test_accept_rate_and_latency_default_interval``, ``test_accept_rate_and_latency_short_interval``
     - ``tjw_ctrl_cover.c_count_scrub_holds``
   * - One-character tokens and label agreement at ``INTERVAL`` 1 (at the
       reset value they are ``test_tjw_targets``' own runs)
     - ``test_tjw_scrub_targets.test_one_character_tokens_short_interval``, ``test_accuracy_short_interval``
     - ``tjw_ctrl_cover.c_count_scrub_holds``

``test_tjw_targets`` runs with the scrubber at its reset setting (enabled,
``INTERVAL`` 4,096), so it measures the four targets at the default
interval. ``test_tjw_scrub_targets`` measures them again at ``INTERVAL`` 1,
and the first and third also at 4,096 with the scrubber's probe attached.

Figures from ``make test`` at seed 1 (one run each, the 4,096 column of the last two rows from ``test_tjw_targets``):

========================================== ============= ============= ===========
Figure                                     INTERVAL 4096 INTERVAL 1    Target
========================================== ============= ============= ===========
Beats accepted over 20,000 cycles          100.00%       100.00%       99% or more
Worst verdict latency, 3,612 verdicts      46 cycles     47 cycles     48 cycles
Hold cycles in those 20,000 cycles         0             174
One-character tokens, share of line rate   59.2%         58.5%         50% or more
Label agreement, 800 held-out requests     97.4%         97.4%         95% or more
========================================== ============= ============= ===========

========================================================== ===============================
Scrub test figure                                          Value
========================================================== ===============================
Reload of image 1 at ``INTERVAL`` 0 under full load        12,493 cycles, beats accepted
                                                           on 100.00%, 114 hold cycles
                                                           (at most 193 allowed)
Visits that found errors during the reload, and dropped    93, all 93 dropped
Stuck bit: cycles under load until the walk passed it      15,600, beats accepted on
and 2,000 cycles more                                      100.00%, 144 hold cycles
``ECC_CORRECTED`` before scrubbing, after the walk passed  103, 177, 177
the hot word, and 3,000 cycles later
Reset after a first read: offsets that left the bad copy   2 to 4 cycles bad, 5 to 9
and offsets after which it was repaired                    repaired
========================================================== ===============================

Tokenizer unit testbench
------------------------

The tokenizer's unit testbench (unit/tokenizer) drives the normalized beat
and the configuration inputs directly. It can therefore send beats that the
normalizer never makes, such as a change of section at every lane or
random bytes and sections in the lanes past the keep flags. The model's
tokenizer functions run on the same bytes, and the testbench compares, per
flow, every output byte with its member and start flags, every listed token
end (its place in the flow's bytes, length, KEEP, image and no-dictionary)
and every marker with its place among the ends. The end of a token that is
not kept may be missing, as the token beat allows. Input valid and output
ready are random, the configuration changes only while the tokenizer is
empty, and every run starts from a random register state.

For bigrams the testbench writes the interface's rule out itself instead of
taking it from the model. A flow's last kept token is held as a pair
candidate until a request end, a SEP byte, a change of section or the
flow's start drops it. A reserved slot whose pair did not form may be
missing, and every bigram slot must come right after its token with the
token's place, image and NO_DICT, or open a piece after a token in slot 15
of the piece before.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Case
   * - ``test_first_cycle_after_reset``
     - A beat offered in the first cycle after reset
   * - ``test_random_streams``
     - Random sections, delimiters and request ends of six flows, cut into
       beats and segments anywhere, at four input and output rates
   * - ``test_configurations``
     - Random delimiter tables, section masks and minimum lengths from 0 to
       65,535, on bytes of every value but upper-case letters
   * - ``test_request_end_on_last_lane``
     - A request end at position 32 after a token byte, alone, with other
       ends in the beat and in beats of more than 16 ends, followed at once
       by the next beat of the same or another flow
   * - ``test_thirty_two_ends``
     - One-byte tokens with a change of section at every lane, so that a
       beat has 31, 32 or 33 ends (a token carried in or not, a request end,
       a close or neither after the last byte), each followed at once by
       another beat
   * - ``test_dense_sections``
     - Section changes at most lanes, some sections masked out, request
       ends anywhere
   * - ``test_saturated_lengths``
     - Tokens of 65,534 to 65,537 bytes over segments with another flow in
       between, minimum lengths around 65,535
   * - ``test_reset_mid_traffic``
     - Reset with beats in flight, then fresh flows
   * - ``test_bigram_pairs``
     - Pairs within beats, across beats, across segments with other flows
       between and across checks, broken by SEP, section changes, request
       ends, short kept tokens and ``init``, under bigram minimum lengths 0
       to 4, with an image without bigrams and NO_DICT requests
   * - ``test_bigram_slot_counts``
     - Beats of exactly 16 slots and of 17 to more than 32, some behind a
       beat that leaves a token to end at position 0, with request ends and
       checks among the slots. A beat of 16 slots and a bigram slot in slot 0
       of a piece must occur
   * - ``test_bigram_random``
     - Random option words, delimiter tables, section masks and minimum
       lengths over random streams of interleaved flows with checks, closes
       and stalls
   * - ``test_host_column_reset``
     - The reset HOST column splits an attack string in a Host value into
       its words and ends a host name at its port, and the first HOST token
       of each request is marked KEY
   * - ``test_key_only``
     - With HDR masked the key still takes a slot with KEY and without
       KEEP, and so it does with ``MIN_TOKEN_LEN`` above its length. A
       second Host line gives no key
   * - ``test_key_between_requests``
     - Two pipelined requests in one beat: the first one's key-only slot,
       its end marker and the second one's first token, then the second
       one's own key
   * - ``test_key_slot_counts``
     - With HDR masked, a beat of 16 slots with one key-only slot (the key
       first, seventh or last) leaves whole, and one of 17 takes the extra
       cycle, with the key ahead of its request end in both
   * - ``test_host_bigram_breaks``
     - HOST tokens pair under the HDR bit of the bigram mask, and a change
       between HDR and HOST breaks the chain
   * - ``test_host_split``
     - A key token split across beats and across segments with another flow
       between, ending inside a later beat, at its position 0 by a delimiter
       or by a request end, with HDR kept and masked
   * - ``test_host_random``
     - 16 rounds of random streams rich in HDR and HOST bytes, with HDR
       masked in some rounds, minimum lengths around the key lengths and
       random delimiter tables in some, over interleaved flows with checks,
       closes and stalls. Key-only slots must occur
   * - ``test_three_keys_in_beat``, ``test_four_keys_in_beat``, ``test_five_keys_in_beat``
     - Tiny requests with one-byte Host values, so that a beat holds three,
       four or five keys, the first request begun in the beat before and
       its key inside the beat or at position 0, also after a piece of 16
       slots. The beat must take one extra cycle for each piece that the
       key cut rule gives beyond the first
   * - ``test_two_keys_no_extra_cycle``
     - Realistic requests give at most two keys a beat and no extra cycle:
       the end of one request and the next one up to its key, also with the
       first key ended at position 0 by a port that is a later HOST token

Dictionary lookup unit testbench
--------------------------------

unit/dict_lookup drives the lookup's lane groups, loader writes, image valid
bits and scrubber configuration directly, and reads or sets the lane copies
through the memories' arrays. Hit records are compared with the model's
decode of the stored words (``dv/model/tjw_ecc.py``). A scrub read reaches
the memories one cycle after its slot, as a lane group does, so the timing
test takes the cycle before each read enable as the slot.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_decode_and_injection``
     - Words stored clean, with one flipped bit or two in random lanes, looked
       up in all eight lanes
   * - ``test_scrub_pass_repairs``
     - One pass at ``INTERVAL`` 1 with no traffic over an image with about 5%
       of its words damaged in some lanes: one write per damaged copy, every
       copy clean afterwards
   * - ``test_loader_meets_scrub``
     - 3,000 loader writes to four addresses of both images while the
       scrubber runs at ``INTERVAL`` 1: writes held by ``dict_wr_wait`` land
       in order in every lane
   * - ``test_scrub_due_after_reset``
     - Image 0 valid, no lane groups, ``INTERVAL`` 4,096: slots 4,096 and
       8,192 cycles after the last cycle of reset. ``ENABLE`` cleared for a
       cycle and set again with ``INTERVAL`` 16: slots 16, 32 and 48 cycles
       after the cycle in which it rose (planted fault m33)
   * - ``test_bigram_lanes``
     - Groups on back-to-back cycles with token and bigram lanes of both
       images, NO_DICT lanes and empty lanes: each hit record carries its
       own lane's bigram bit, and NO_DICT and empty lanes stay all zero
   * - ``test_salted_indices``
     - Two lookups for each of the 16 vhosts in all eight lanes: each
       partition's memory is read at the index XOR the vhost's salt, from
       the test's own salt table, and the hit record decodes the words
       planted only there
   * - ``test_null_lanes``
     - 200 groups mixing null lanes with token, bigram and NO_DICT lanes of
       every vhost, over words with corrected and uncorrectable errors. A
       null lane carries random indices, enables no memory, counts no error
       and leaves with a hit record that is zero but for the null bit

Control unit testbench
----------------------

unit/ctrl drives ``tjw_ctrl`` alone through ``s_axil`` and its event,
reference and binding ports, for what the HTTP/2 feature adds to it. The
expected values come from the register and counter tables of the
specification and from the stimulus. The HTTP/2 cover points of
``tjw_ctrl_cover`` above are hit by the HTTP/2 top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_h2_registers``
     - Reset values of ``ID`` and the five HTTP/2 registers, the bits each keeps under random writes, and SLVERR at the unmapped words around them
   * - ``test_hpack_slot_writes``
     - The five slot sizes taken, and 43 other writes refused for their value or a held slot: SLVERR, the size kept, ``IRQ_REG_ERROR`` raised and each refusal counted in ``REG_ERRORS``
   * - ``test_counter_map``
     - Counters 0 to 65 answer OKAY, and counter 66, the rest of the counter page and the words above it SLVERR
   * - ``test_event_counters``
     - 3,000 cycles of random HTTP/2 events, verdicts with random flags, the framer's discards and slice waits, then counters 8 to 16, 19, 23, 30, 31, 39, 41 and 47 to 65 read as 64-bit values, and ``COUNTER_CLEAR``
   * - ``test_references_from_both_units``
     - Acquires of the framer (0 to 32) and of the HTTP/2 unit in the same cycles, and up to three releases, across a commit that switches the image: both ``DICT_REFCOUNT`` registers
   * - ``test_flow_bind_http2``
     - ``FLOW_BIND`` bit 30 appears on ``bind_http2`` with the flow, vhost and bind bit, and the write is answered after ``bind_done``

Request builder unit testbench
------------------------------

unit/h2_build drives ``tjw_h2_build`` alone with items. Its run options set
``STREAM_CONTEXTS`` to 12, so the pool runs out. The expected context runs
(bytes, sections, plus, markers with their fields, ``init`` and ``conn``),
events and image references come from ``h2_build_ref.py``, a reference of the
builder written from the specification, and ``test_against_model`` also
compares each request's text and end flags with the team's HTTP/2 model.
Which stream context a request gets is not visible, so a pool context is only
checked to be in range and held by no other open request.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_rfc_examples``
     - The RFC 7541 C.3 requests on two connections: the text and sections of the specification's example table, stream IDs 1, 3 and 5
   * - ``test_upload_and_get``
     - The specification's upload and GET in one segment, the GET's end first and the upload's form body with plus-to-space after it, and every pseudo-field, an empty value and two cookie fields cut into items of at most 3 bytes
   * - ``test_fifth_upload``
     - A fifth concurrent upload ends UNINSPECTED at its block's end, its DATA is skipped and counted, its trailers are decoded without output, and later requests have no error
   * - ``test_request_errors``
     - 17 faulty header lists, each on a GET with END_STREAM and on an upload whose DATA and trailers follow, then trailers with a pseudo-field and trailers without END_STREAM
   * - ``test_limits``
     - Fields of 8,191 to 8,193 bytes, a name of 8,193 bytes, list limits of 200, 233, 234, 300 and 8,405 (a byte over both limits), and text that needs a second beat
   * - ``test_pool_exhausted``
     - More concurrent requests than stream contexts: UNINSPECTED verdicts in the spare context, contexts given back and taken again, then a close or an abort of each connection
   * - ``test_close_abort``
     - Close, abort and reopen with four listed uploads and an open block, errored entries among them
   * - ``test_expire``
     - The release sweep on list entries, on open blocks of new requests and under an open trailers block, NO_DICT requests kept, later frames of expired streams skipped
   * - ``test_connection_errors``
     - Preface, frame and HPACK errors and both stream-rule errors, with and without listed requests and an open block: ends with H2_ERROR and TRUNCATED, one count, nothing until the next start
   * - ``test_fields``
     - Host lines and HOST_DUPLICATE with virtual hosts on and off, content-type form checks (case, blanks, parameters, near misses of 33 bytes), unresolved names and fields, the path's ``?`` split, parts cut into items of 1 to 9 bytes
   * - ``test_split_everywhere``
     - Every item a segment of its own and every part cut into single bytes, so every item ends a run and gets its check
   * - ``test_random``
     - Six rounds of ten random connections interleaved by segment, with random settings and the output ready down to a quarter of the cycles
   * - ``test_full_rate``
     - 30 GETs offered every cycle with the output always ready: one item taken per cycle and no slow cycle
   * - ``test_against_model``
     - Client connections from the ``h2`` package (Huffman or not, uploads, trailers, resets, faulty fields, table copies of 256 bytes) cut into segments anywhere, made into items with the model's HPACK decoder, and compared request by request with the model

Bound checkers
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Checks
   * - ``tjw_ingress_checker``
     - Reset values, held handshakes, segment framing of the output, abort closes the flow, expire beats alone and between segments, sweep start. A binding request answered once, within two cycles of waiting (``a_bind_done_answers``, ``a_bind_done_once``, ``a_bind_done_soon``), a bound beat only as an init first beat and vhost 0 on an unbound one (``a_bound_on_init``, ``a_unbound_vhost_zero``, ``a_consumed_on_init``), ``ev_binding`` in step with the bound beats (``a_binding_counted``), the binding RAM read only where it was written since reset (``a_read_written``), and each init segment taking the binding of the last answer for its flow before it was accepted, unless an earlier init segment took it (``a_binding_taken``, with ``a_snapshot_queue`` on the input buffer), with that binding's vhost on the output beat, where a late vhost joins it (``a_bound_vhost``). Each start's mode is the enable and then the binding's HTTP2 bit or the preface check of its first beat, worked out as it leaves the input buffer (``a_start_mode``), every other beat carries its flow's mode (``a_beat_mode``), a start that changes its flow's mode leaves only while the old path has no segment in flight (``a_mode_change_waits``), and the ingress's counts of segments in flight match the checker's and never wrap (``a_inflight_counts``, ``a_inflight_range``)
   * - ``tjw_framer_checker``
     - Held output, one first and one last per segment, markers dense, sorted and within the beat, sections of kept bytes, the state step against the byte walk, a check marker only on a segment's last beat, last of its beat at position 32, with the open request's number. A binding only with init (``a_binding_on_init``) and the marker's vhost fields left clear (``a_vh_clear``). The output bytes of each flow are parsed again, so HOST bytes lie only after the colon of a Host line in a header block and HOST_DUPLICATE comes only after two such colons, no HOST byte or HOST_DUPLICATE comes from a beat that never saw ``ENABLE`` set, and the state step's Host line count matches the walk's
   * - ``tjw_normalizer_checker``
     - Held output, thermometer keep, markers dense and placed, segment framing, no invented segment, marker order, the front tail at most 8 bytes, the chunk's format and that it is held while not taken. Each connection start's vhost and bound bit leave on its first beat in segment order, and no other beat carries them (``a_binding_on_conn``, ``a_binding_kept``, ``a_binding_queue``)
   * - ``tjw_normalizer_back_checker``
     - The back tail at most 9 bytes and starting a sequence, bytes conserved per chunk and per segment, the repacker's residual under 32 bytes, a stall only for a third beat or a full FIFO with surplus beats
   * - ``tjw_tokenizer_checker``
     - Held output, token beat format, ends and markers in order, one flow and one context per segment, ``conn`` only with ``init``, markers passed unchanged, a check ends no token and sits after its segment's last byte. A bigram slot comes right after its token's slot with the token's place, image and NO_DICT, or opens a piece after a token in slot 15, a kept bigram follows a kept token and never pairs the first kept token after a request end, and a beat has at most 16 slots. KEY only on a HOST token and never on a bigram (``a_key_on_host_token``), one key per request and two per beat at most (``a_one_key_per_request``, ``a_two_keys_per_beat``), and a beat split only when a piece is full or before a key (``a_split_only_when_full``)
   * - ``tjw_hash_checker``
     - Held output, keep and starts, ends dense, buffer bounds, slice lookup and store order. A kept bigram slot at the input, and a bigram record at the output, comes right after a token of its segment, and the second slice's lookups and stores move with the beat. Markers leave unchanged but for their vhost fields, every slot carries vhost 0 or one in its image's mask unless it is NO_DICT (``a_slot_vhost_in_mask``), one key per request and two per beat (``a_one_key_per_request``, ``a_two_keys_per_beat``), a key-only slot leaves as a null record in its own slot and no other record is null (``a_key_only_null``), a connection's vhost is its binding at ``conn`` and changes only in a beat with a request end (``a_vhost_at_conn``, ``a_vhost_carried``, ``a_vhost_learned_at_end``), a request starts from its connection's vhost (``a_request_vhost_at_init``), and all slots of a request carry one vhost, which its markers report as used (``a_request_one_vhost``). Requests and keys are followed per context, and the connection lookup moves with the beat like the others (``a_conn_lookup_before_advance``)
   * - ``tjw_lane_sched_checker``
     - Group shape, credits (exact against markers issued and up to three returned a cycle), items conserved, queue bounds. Segment starts are checked against a model of the store count kept from the groups at the port: it equals ``backlog_reg`` (``a_backlog_model``) and is at most one at every start (``a_backlog_start``), a start in the cycle after another never takes the flow that one left (``a_segment_left_flow``), and ``segment_recent_reg`` follows the starts at the port (``a_segment_recent``). Items waiting with credits free are taken in every cycle, unless a scrub hold is on or the rules hold the segment at the queue head (``a_progress``). ``ev_tokens`` and ``ev_bigrams`` count each group's token and bigram lanes, and token and bigram lookups are conserved apart: never more out than in, and equal whenever the scheduler is empty. Null lanes are counted as neither (``a_null_not_counted``) and are conserved apart in the same way. Segment items keep their context and ``conn``, and a group without a start keeps the flow and the context
   * - ``tjw_byte_arbiter_checker``
     - Each output beat is exactly one source's beat of that cycle, so nothing is lost, made up or reordered (``a_one_source``, ``a_fire_taken``, ``a_beat_from_source0``, ``a_beat_from_source1``), a segment's beats are never interleaved with the other source's (``a_segment_whole0``, ``a_segment_whole1``), a presented beat is held until taken (``a_output_held``), and a source that ends a segment while the other waits lets it go next (``a_alternate0``, ``a_alternate1``). Each property is one clocked expression over the checker's registers, for a later proof
   * - ``tjw_h2_build_checker``
     - Reset values and held output. Contexts followed one by one: a stream context is taken only when free and given back only when held, the pool is never empty while a stream context is free, and a flow's own context is taken and given back once and is free when its connection starts (``a_take_free_context``, ``a_free_held_context``, ``a_pool_not_empty``, ``a_own_take``, ``a_own_free``, ``a_start_free``). A run keeps one flow and one context, ``init`` only on its first beat, ``conn`` only on an empty run of the flow's own context, markers dense, sorted, within the beat, with the h2 bit and no request number, and only on a run's last beat
   * - ``tjw_ctx_slice_checker``
     - Write buffer order and retirement, ``lookup_ready`` and ``wait_event``, the newest stored value is read
   * - ``tjw_dict_lookup_checker``
     - No read and write of one memory in a cycle, ``dict_wr_wait`` never high in two cycles in a row, group delay, idle lanes zero, each hit record's bigram bit that of its lane's token record (zero for a NO_DICT lane). A null lane enables no memory (``a_null_no_read``) and leaves with the null hit and no error counted (``a_null_hit``), and a null hit comes only from a null lane (``a_null_only_from_null``)
   * - ``tjw_score_checker``
     - The lane group rules of the pacing: a start in the cycle after another never goes to the flow that one left (``a_start_left_flow``), the store count is at most one at every start (``a_start_backlog``), and neither slice's write buffer holds more stores than the count of the cycle before (``a_slice_within_backlog``, ``a_number_within_backlog``). Both slices are ready at every lookup (``a_lookup_ready``, ``a_number_lookup_ready``), though a buffer may fill in a cycle without one. Group shape, score records dense, delayed and known, exactly one verdict per request followed per context, a skipped end only after an early verdict, EARLY only on a check that sends a verdict, no end flags on an early verdict. A null lane adds neither a token nor a score (``a_null_not_token``)
   * - ``tjw_early_checker``
     - EARLY_SENT against the records at segment starts, in the working registers and in stores (all but the older store of a back-to-back segment), one verdict per request, the records behind a check kept to its request, and every segment start that reads the slice finding its context's newest stored EARLY_SENT while no newer state of the context waits in the working registers, all followed per context. The verdicts an HTTP/2 connection sends are numbered 0, 1, 2 and so on from its ``conn`` (``a_h2_number_first``, ``a_h2_number_second``)
   * - ``tjw_decision_checker``
     - FIFO room, no skipped record written into the FIFO, credits returned equal to records taken plus records skipped, the exact credit count, a fall-through only into an empty FIFO, held verdicts, reserved bits zero, releases of skipped ends and none for an early verdict, the early-ended count, events, verdict order against the records, ``ev_verdict_vh`` equal to the verdict's vhost report (``a_event_vh``). ``tjw_decision_credit_checker`` adds that credits held, markers in flight, FIFO entries and credits on their way back make ``TJW_CREDITS``
   * - ``tjw_ctrl_checker``
     - AXI rules on both slaves, reference counts never below zero with up to three releases a cycle, no write to a referenced or active image, ``EARLY_CTRL`` bit 0 never set and changed only by a write, the steps of counters 41 and 42, no codebook write past vector 8. Option words are zero after reset, cleared by the first accepted burst after their image's commit, changed only by an option beat or that clear, and never changed while their image is active or referenced (``a_option_cleared_after_commit``, ``a_option_changed_by_loader``, ``a_option_stable_in_use``), with acceptance judged from the bus and the image state apart from the loader. The vhost masks follow the same rules with vhost 0 always present (``a_vhost_mask_default_set``, and per image ``a_vhost_mask<i>_cleared_after_commit``, ``_written``, ``_stable_in_use``, ``_changed_by_loader``). A ``FLOW_BIND`` write reaches the ingress with its fields and is held until ``bind_done``, and its B response comes after ``bind_done`` with OKAY (``a_bind_taken``, ``a_bind_held_until_done``, ``a_bind_released``, ``a_bind_only_from_write``, ``a_bind_done_requested``, ``a_bind_answer_after_done``, ``a_bind_answer_okay``). Counters 44 to 49 step with their events (``a_vhost_steps``). The HTTP/2 unit's acquires come in the cycle after the active image was sampled (``a_h2_acquire_of_recent_active``), counters 50 to 65 and the shared ``DISCARDED_BYTES`` and ``SLICE_WAITS`` step with their events (``a_h2_steps``, ``a_discard_step``, ``a_slice_wait_step``), the HTTP/2 registers reset to the table's values and change only by their own writes (``a_h2_reset`` and the four ``_register`` assertions), and ``HPACK_SLOT`` always holds a slot size, takes a legal write and refuses any other with SLVERR, ``IRQ_REG_ERROR`` and a ``REG_ERRORS`` step, judged from the value and ``slots_held`` apart from the design (``a_hpack_slot_size``, ``a_hpack_slot_taken``, ``a_hpack_slot_only_by_write``, ``a_hpack_slot_refused``)
   * - ``tjw_waf_checker``
     - Ports quiet in reset, known handshakes, held verdicts and responses, verdict fields (an early verdict has ATTACK and no end flag), per flow the request numbers of the verdicts consecutive with none twice (``verdict_request_order``, where a request 0 needs a life of the flow, an open or a beat of a closed flow, that carried a byte and has had no request 0 yet), responses only for taken transfers. Bits 47 and 127:78 reserved, a named vhost only with a match and a match only with a key, VHOST_MISMATCH exactly when a key named another vhost than the one used, and VHOST_ABSENT only with vhost 0 and never with NO_DICT (``verdict_host_named``, ``verdict_host_match_seen``, ``verdict_vhost_mismatch``, ``verdict_vhost_absent``)
   * - ``tjw_*_cover``
     - The cover points of this plan, no assertions

Formal proofs
-------------

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Proof
     - Property
     - Engine and size
   * - ``formal/ctx_slice``
     - The slice returns the newest value stored for the flow, through the bypass and with a full write buffer. The ``paced`` task assumes the lane scheduler's store count (a lookup only while at most one store waits) and proves that ``lookup_ready`` is high at every lookup and that the write buffer holds no more stores than the count
     - abc pdr, unbounded, four flows
   * - ``formal/lane_sched``
     - Nothing created or lost, credits never negative, segment starts paced (a start only while a model of the store count kept at the port is at most one, and never in the cycle after a start that left its flow), items waiting with credits free leave after at most four idle cycles, because a start can wait four, and a group without a start keeps its flow and its context. Invariants tie the scheduler's ``backlog_reg``, its start history and the flow compares of its window to the model. A segment item leaves with its flow, context, ``init`` and ``conn``, which are free inputs, and with them all three tasks passed again. Items leave in order with their payload, the free bigram bit of a token record included, so bigram lookups are conserved and kept in order like any other. In both tasks ``ev_tokens`` and ``ev_bigrams`` equal each group's token and bigram lanes. The cover task reaches a watched bigram leaving beside a marker and a group with both kinds. With the bigram bit, all three tasks passed (``make formal``). Token records also carry a free null bit, so null key slots are conserved and kept in order ahead of the marker behind them, and both tasks check that the events leave null lanes out. The cover task also reaches a watched null slot leaving beside a marker and groups with null and token lanes and with null and bigram lanes. With the null bit all three tasks passed again, ``counts`` in 3 minutes and ``order`` in 11. With the pacing rules all three tasks passed again, ``counts`` in 39 s and ``order`` in 135 s, and the cover task reached all 15 covers, among them starts back to back and a start at the queue head held by the store count and by the flow left
     - ``counts``: smtbmc yices, induction at depth 4, unbounded. ``order``: smtbmc bitwuzla, induction at depth 2, unbounded. ``cover``: depth 12. Four flows, two lanes
   * - ``formal/decision``
     - Verdicts leave in record order through the FIFO, its fall-through and the output path, no skipped record enters the FIFO, and the credits upstream, in the FIFO and on their way back (up to three a cycle) always add up to the FIFO depth. The cover task reaches a fall-through beside a written second record
     - abc pdr, unbounded, four flows, four-record FIFO
   * - ``formal/early``
     - The scoring and decision units together, with free lane groups that keep the lane group rules (a check the last marker of its segment, only a request end ends a request), free winners, thresholds, ``EARLY_CTRL`` and verdict ready. One record per marker, four cycles after its group. For every flow, a record sends a verdict only while its request has had none, and an end is skipped only after an early verdict. For one freely picked request, at most one verdict, its end once and last, and its verdict in order. EARLY_SENT at a segment start (after a start and behind a switch) equals what the flow's previous segment left, including a check judged in the cycle of the store. A segment start that reads the slice finds its flow's newest EARLY_SENT there, never the older store that a back-to-back segment of the flow leaves while its newer state is in the working registers. The lane groups keep the segment start pacing, which is assumed, and at every lookup of either slice at most one store waits and ``lookup_ready`` is high
     - ``bmc``: abc bmc3, bounded at 17 cycles from reset, with the real slices. ``cover``: all nine covers reached, among them starts back to back and lookups of both real slices with a store waiting. Four flows, two lanes, four credits. The unbounded task ``prove`` (run only by name, on a slice stand-in that the ``paced`` task of ``formal/ctx_slice`` justifies under the asserted store count) adds invariants: the scoring unit's stages hold the delay lines' markers, the decision unit holds exactly the verdicts the records sent with the picked one at its place in line, the credits add up to the FIFO depth, and the picked request's markers come in order with one end. With the pacing rules, one run was stopped at 40 minutes with 48 of its 70 assertions proved
   * - ``formal/normalizer_repack``
     - The repacker's residual always holds fewer than 32 bytes, with every input free, for 49-lane chunks with survivor flags and distances. Its cover task reaches a stall
     - abc pdr, unbounded, four flows
   * - ``formal/normalizer_front``
     - The front half's held tail never exceeds eight bytes, going into the decoder or coming out of it, with every data input and the back half free. Segments are framed, and a flow's first segment after reset has ``init``. PDR did not finish in 25 minutes
     - smtbmc, bounded at depth 16 (a tail through the slice's write buffer and memory and back), four flows. A beat of check markers alone is also compared with a second decoder that gets the same beat without markers, so a check never flushes. The binding inputs of the front half and the back-half stand-in are free, and with them both tasks passed
   * - ``formal/normalizer_back``
     - The back half's held tail never exceeds nine bytes (task ``tail``), assuming that a tail read back from the slice keeps the bound that every stored tail keeps, and each chunk's and each segment's bytes out, held and removed add up to its bytes in (task ``conserve``)
     - ``tail``: abc pdr, unbounded, 40-lane chunks. ``conserve``: abc bmc3, bounded at 6 cycles from reset, 8-lane chunks. Four flows
   * - ``formal/ingress_bind``
     - A binding answered before a beat is accepted is taken by the flow's next init segment accepted after the answer and by no other, a cancel or a reset leaves that segment unbound, the binding RAM is never read where it was not written since reset, a bound beat is an init first beat and an unbound one carries vhost 0, and each request is answered once after at most two cycles of waiting. The watched binding's vhost and HTTP2 bit (under the enable) are checked on its beat at the output, where a late binding joins it. The control unit's hold of a request is assumed, the mode inputs are free and each path reports only ends of segments sent into it, and the watched flow and binding are picked freely. The cover task reaches a binding taken behind a stale beat, a shared snapshot cleared, a write held by a RAM read, a bound init segment leaving the input buffer, a late vhost at the output taken from the RAM output and from a full queue, a late HTTP/2 start at the output, and a late start waiting there for the old path
     - ``prove``: abc pdr, unbounded, in under a minute. ``cover``: smtbmc, eight covers reached. Four flows, payload tied off
   * - ``formal/dict_scrub``
     - No memory gets a scrub access together with a lookup read or a loader write, no memory is read and written in one cycle, no write-back reaches an image after a loader write to it within the same visit, and ``dict_wr_wait`` is never high two cycles running. The cover task reaches a write-back, a held loader write and a dropped visit
     - abc pdr, unbounded, two lanes, four words per partition, memory contents free

The normalizer's release 1.3 RTL was rewritten to name its byte classes
and escape widths in one header (``rtl/tjw_normalizer.vh``), with the byte
class test in its own module. The equivalence checker proved the rewritten
normalizer equal to release 1.3's at layout size (``make release-eq``), and
``formal/normalizer_front`` reads the header and the new module.

The framer checker's ``a_acquire_count`` runs in simulation only. It
compares the requests that the state step counts as image references with
the requests that the byte walk starts, and no proof covers it. The netlist
test of ``make pnr`` sends one request with no dictionary and accesses the
registers, because a dictionary load takes hours on the gate netlist.

Planted faults
--------------

``dv/mutants/mutants.tsv`` is the source for the planted faults and their
counts. It holds 55 planted faults, deliberate test bugs,
each a change of one RTL line, with the test that should catch it. The first
30 were drawn over the whole design. m31 to m36 were drawn with the same
script over the lines that the dictionary code and scrubber added
(``mutate.py draw --units dict_lookup ctrl --since`` the specification's
commit), three of them in control logic, and the table was committed before
any of them ran. m37 to m42 were drawn in the same way over the lines that
the nested decoding added (``mutate.py draw --count 6 --seed 12 --units
normalizer decision ctrl --since`` the specification's commit), three of
them in control logic. Before the table was committed and before any run,
the four normalizer rows were given unit/normalizer in place of the units'
default ``test_tjw_flows``, which runs only at the reset setting. m09 left
the table because its line, the escape count loop of the release 1.1
decoder, is gone. m43 to m48 were drawn over the lines that the early
verdict added (``mutate.py draw --count 6 --seed 13 --since`` release
1.2's last commit ``--test top/test_tjw_early --units framer normalizer
tokenizer lane_sched score decision ctrl``), three of them in control
logic, and the table was committed before any run. m46 and m48 survived
``test_tjw_early``: m46 is caught by unit/score
``test_end_then_check_across_a_switch``, written for it, and m48 by
unit/normalizer, so both now name those tests. m47 sets the scoring unit's
store valid during reset and is proved equal by the scripts in its
folder. m23, m25 and m39 moved with the winner logic into
``rtl/tjw_winner.v``, which the scoring unit's file list holds, so their
unit is now scoring. m24 names ``test_tjw_review``, because a score record now
passes the empty verdict FIFO unless the verdict port stalls or two records
arrive together, which ``test_tjw_control`` never makes.
``make mutants`` applies each one to a copy of ``rtl/`` and runs that test
with the known-failures list, so a case listed as failing on the design
kills nothing. A row whose line no longer reads as the row says is
reported as gone and not run. The term bigram change moved lines in the
tokenizer, hash engine, lane scheduler, lookup, scoring and control units,
and the rows on them follow their lines. m11 and m12 left the table,
because their lines (the tokenizer's first and second piece flags) are
gone. m49 to m54 were drawn over the lines that the bigrams added
(``mutate.py draw --count 6 --seed 14 --since`` release 1.3's last commit
``--units tokenizer hash lane_sched dict_lookup score ctrl``), three of them
in control logic, and the table was committed before any run. The lookup
had no line the script could fault, so the spare rows went to the
tokenizer. m52 (the loader's option word loop run once more) is proved
equal by ``proofs/m52/m52.ys``, and m54 survived unit/tokenizer and is
caught by ``test_min_len_at_beat_width``, written for it. m20, m43, m44 and
m45 run on the unit testbenches of their units, and m26 on
``test_tjw_bigram_control``, whose cases reach the bus watchdog within the
runner's time limit.

The virtual host change moved lines in every unit, and the rows follow
them. m15 and m51 left the table, because their lines (the hash engine's
slot valid and the lane scheduler's count of token lanes ahead of a
position) now also take key-only slots and null lanes, so neither reads as
its row says. m55 to m60 were drawn over the lines that release 1.5 added
(``mutate.py draw --count 6 --seed 15 --since`` release 1.4's last commit),
after the tokenizer's two-key cap was on main, three of them in control
logic. Each was given its own unit's testbench, which drives that unit's
vhost logic, and the table was committed before any run. m59 (the
marker's vhost sum started from a narrower zero) and m60 (one more pass of
the hash engine's learned-key loop) are proved equal by the cone scripts in
their folders. The m01 and m34 miters now drive the ingress binding ports
and compare the loader's vhost masks.
The contexts downstream of the framer moved lines in the normalizer,
tokenizer, hash engine, lane scheduler, lookup and scoring units, and the
rows follow their lines (m47's line was only realigned). m47's store valid
now also feeds the scoring unit's request number slice, so its
``context_reads.sby`` checks both slices, run on flows that keep their own
contexts, and it passed with them. The m22 proofs drive the new ports the
same way.
The segment start pacing moved the lane scheduler's lines, and m16 to m18
follow them. unit/lane_sched still catches all three. The m47 and m22 proofs now
assume the pacing rules in place of starts two cycles apart. m47's
``context_reads.sby`` proves that each slice keeps within the store count,
the fault's extra store included, and that every lookup finds
``lookup_ready`` high, and ``slice_miter_contexts.sby`` repeats the slice
miter at eight keys, the key width of the context slice. The three m47
scripts and m22's ``score_reset.sby`` passed.
``dv/mutants/proved.txt`` lists the faults proved equal to the design by
the scripts in ``dv/mutants/proofs``, which ``make mutants`` runs in place
of a simulation. ``dv/mutants/survivors.txt`` lists the faults that no test
catches yet and no proof settles, each with what was tried.
``dv/mutants/waived.txt`` lists m22, waived as equivalent under the lane
group rules with its reason and proof, and m10, whose miter, now driving
the option words, gets no answer within the runner's time, waived on the
reasoning given there.

The m10 proof cuts the delimiter lookup, so that both copies take the same
arbitrary token flag for every lane, and starts the registers that reset
leaves alone at zero in both copies. Its markers carry the position, the
check bit (bit 33 of the 47-bit marker) and request number bit 0 as free
inputs and hold every other bit at zero, because the tokenizer reads no
other marker bit and moves them all as one field, and latch correspondence
runs over two cycles. It finished in 222 to 339 s at release 1.3. With the
bigram logic it no longer finishes, and with the vhost ports and the
two-key cap it again ran out the runner's 900 s. The m34 proof assumes that ``dict_wr_wait`` is never high in
two cycles in a row, which a second script in its folder proves of the
lookup at the design's sizes, and starts both copies of the loader in the
same arbitrary state. That script runs the ``formal/dict_scrub`` harness
with its loader rules off, so every input is free except the group fields
that only ride along to the hit outputs.

m33 starts the scrubber's due timer two cycles late after reset. It is
caught by unit/dict_lookup ``test_scrub_due_after_reset``, which times the
first scrub read after reset on an idle lookup.

Faults for the checkers
~~~~~~~~~~~~~~~~~~~~~~~

A few planted faults must be caught by one named checker assertion, not just
by the scoreboard. They are listed in ``dv/mutants/checker_faults.tsv``, in
the format of the mutants table plus the test case and the assertion, and
``make checker-faults`` applies each to a copy of ``rtl/``, runs its one test
case and passes only if the simulator log reports that assertion.
``make mutants`` runs them after the mutants.

====== ===================================================== ================================================
Fault  Change                                                Case and assertion
====== ===================================================== ================================================
c01    The scoring unit never skips a request end, so a      ``test_tjw_early_covers.test_empty_reopen_after_an_early_verdict``,
       request with an early verdict gets a second verdict   ``tjw_waf_checker.verdict_request_order``
====== ===================================================== ================================================

In c01's case each request's end comes from an open of its flow on an empty
beat, so the duplicate request 0 follows an empty reopen. The checker of
release 1.3 gave that empty life an allowance for request 0 and passed the
duplicate, which only the scoreboard and the unit checkers reported.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Unit
     - Faults
     - Test that should catch them
   * - ingress
     - m01 to m03, m55
     - ``test_tjw_flows`` (m02, m03), unit/ingress (m55), a proof (m01)
   * - framer
     - m04 to m06, m29, m30, m57
     - unit/framer
   * - normalizer
     - m07, m08, m37, m38, m41, m42, m44, m45, m48
     - ``test_tjw_flows`` (m07), unit/normalizer (the others)
   * - tokenizer
     - m10, m43, m49, m53, m54, m58
     - unit/tokenizer (m10 waived)
   * - hash engine
     - m13, m14, m50, m56, m59, m60
     - unit/hash (m13, m14, m50, m56), proofs (m59, m60)
   * - lane scheduler
     - m16 to m18
     - unit/lane_sched
   * - dictionary lookup and scrubber
     - m19, m31 to m33
     - ``test_tjw_edges`` (m19), ``test_tjw_scrub`` (m31, m32), unit/dict_lookup (m33)
   * - scoring and ``tjw_winner``
     - m20 to m23, m25, m39, m46, m47
     - unit/score (m20, m46), ``test_tjw_control`` (m23, m25, m39), ``test_tjw_smoke`` (m21, m22 waived), a proof (m47)
   * - decision
     - m24
     - ``test_tjw_review``
   * - control
     - m26 to m28, m34 to m36, m40, m52
     - ``test_tjw_bigram_control`` (m26), proofs (the others)
