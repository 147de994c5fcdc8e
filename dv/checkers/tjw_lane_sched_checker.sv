// Assertions on the lane scheduler: group shape, item order, segment start spacing, credits and
// lane counts

`include "tjw_defs.vh"

module tjw_lane_sched_checker #(
    parameter  FLOW_ID_WIDTH   = 12,
    parameter  DICT_ADDR_WIDTH = 11,
    parameter  LANES           = 8,
    parameter  QUEUE_LOG2      = 6,
    localparam TR_W            = `TJW_TR_W(DICT_ADDR_WIDTH)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    s_rec_valid,
    input logic                                    s_rec_ready,
    input logic [             `TJW_TOKEN_ENDS-1:0] s_rec_slot_valid,
    input logic [        `TJW_TOKEN_ENDS*TR_W-1:0] s_rec_slot,
    input logic [                `TJW_MARKERS-1:0] s_rec_mark_valid,
    input logic [      `TJW_MARKERS*`TJW_MK_W-1:0] s_rec_mark,
    input logic [               FLOW_ID_WIDTH-1:0] s_rec_flow,
    input logic [   `TJW_CTX_W(FLOW_ID_WIDTH)-1:0] s_rec_ctx,
    input logic                                    s_rec_conn,
    input logic                                    s_rec_first,
    input logic                                    s_rec_init,
    input logic                                    m_grp_valid,
    input logic [                       LANES-1:0] m_grp_lane_valid,
    input logic [                  LANES*TR_W-1:0] m_grp_lane,
    input logic [          `TJW_GROUP_MARKERS-1:0] m_grp_mark_valid,
    input logic [`TJW_GROUP_MARKERS*`TJW_MK_W-1:0] m_grp_mark,
    input logic                                    m_grp_start,
    input logic [               FLOW_ID_WIDTH-1:0] m_grp_flow,
    input logic [   `TJW_CTX_W(FLOW_ID_WIDTH)-1:0] m_grp_ctx,
    input logic                                    m_grp_conn,
    input logic                                    m_grp_init,
    input logic                                    m_grp_switch,
    input logic [               FLOW_ID_WIDTH-1:0] m_grp_switch_flow,
    input logic [   `TJW_CTX_W(FLOW_ID_WIDTH)-1:0] m_grp_switch_ctx,
    input logic                                    m_grp_switch_conn,
    input logic                                    m_grp_switch_init,
    input logic [             `TJW_LANE_POS_W-1:0] m_grp_switch_pos,
    input logic [        `TJW_CREDIT_RETURN_W-1:0] credit_return,
    input logic                                    scrub_hold,
    input logic [                             3:0] ev_tokens,
    input logic [                             3:0] ev_bigrams,
    input logic [               `TJW_CREDIT_W-1:0] credit_reg,
    input logic [                    QUEUE_LOG2:0] count_reg,
    input logic [                    QUEUE_LOG2:0] push_count,
    input logic [                    QUEUE_LOG2:0] take,
    input logic [                             1:0] marks_taken,
    input logic                                    segment_recent_reg,
    input logic [                             1:0] backlog_reg,
    input logic [             (1<<QUEUE_LOG2)-1:0] count_above_reg
);

  localparam DEPTH = 1 << QUEUE_LOG2;

  logic [DEPTH-1:0] queued_places;
  always_comb begin
    for (int place = 0; place < DEPTH; place++) begin
      queued_places[place] = place < count_reg;
    end
  end

  wire [LANES:0] lane_valid_plus_one = {1'b0, m_grp_lane_valid} + 1'b1;
  wire [3:0] lanes_issued = $countones(m_grp_lane_valid);

  // Bigram and null lanes of the group. A null lane is neither a token nor
  // a bigram, whatever its bigram bit says.
  localparam BIGRAM_BIT = `TJW_TR_BIGRAM(DICT_ADDR_WIDTH);
  localparam NULL_BIT = `TJW_TR_NULL(DICT_ADDR_WIDTH);

  logic [LANES-1:0] lane_bigram;
  logic [LANES-1:0] lane_null;
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_bigram[lane] = m_grp_lane[lane*TR_W+BIGRAM_BIT];
      lane_null[lane]   = m_grp_lane[lane*TR_W+NULL_BIT];
    end
  end
  wire [3:0] bigrams_issued = $countones(m_grp_lane_valid & lane_bigram & ~lane_null);
  wire [3:0] nulls_issued = $countones(m_grp_lane_valid & lane_null);
  wire group_segment = m_grp_valid && (m_grp_start || m_grp_switch);

  // Items inside the scheduler and the flow after the last group
  wire [4:0] group_items = m_grp_valid ? 5'($countones(
      m_grp_lane_valid
  )) + 5'($countones(
      m_grp_mark_valid
  )) + 5'(m_grp_start) + 5'(m_grp_switch) : 5'd0;
  logic [QUEUE_LOG2+1:0] pending_reg;
  logic [FLOW_ID_WIDTH-1:0] group_flow_reg;
  logic [`TJW_CTX_W(FLOW_ID_WIDTH)-1:0] group_ctx_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_reg    <= '0;
      group_flow_reg <= '0;
      group_ctx_reg  <= '0;
    end else begin
      pending_reg <= pending_reg + (QUEUE_LOG2 + 2)'(push_count) - (QUEUE_LOG2 + 2)'(group_items);
      if (m_grp_valid) begin
        group_flow_reg <= m_grp_switch ? m_grp_switch_flow : m_grp_flow;
        group_ctx_reg  <= m_grp_switch ? m_grp_switch_ctx : m_grp_ctx;
      end
    end
  end

  // Item order. Every item that enters is kept in a reference queue in stream
  // order, with the flow of its segment, a segment with its context and
  // start flags, and each group must rebuild the
  // head of that queue: start, then per lane position the markers before a
  // switch, the switch, the markers after it and the lane's token.
  localparam KIND_SEGMENT = 2'd0;
  localparam KIND_TOKEN = 2'd1;
  localparam KIND_MARK = 2'd2;
  localparam PAYLOAD_W = (TR_W > `TJW_MK_W) ? TR_W : `TJW_MK_W;
  localparam ENTRY_W = 2 + PAYLOAD_W + FLOW_ID_WIDTH;
  localparam GROUP_ITEMS = LANES + `TJW_GROUP_MARKERS + 1;

  function automatic logic [ENTRY_W-1:0] entry(logic [1:0] kind, logic [PAYLOAD_W-1:0] payload,
                                               logic [FLOW_ID_WIDTH-1:0] flow);
    return {kind, payload, flow};
  endfunction

  logic [ENTRY_W-1:0] order_queue[$];
  logic [FLOW_ID_WIDTH-1:0] in_flow_reg;
  logic [ENTRY_W-1:0] group_entry[GROUP_ITEMS];
  int group_count;
  logic group_in_order;

  always_comb begin
    logic [FLOW_ID_WIDTH-1:0] flow;
    logic [`TJW_MK_W-1:0] value;
    group_count = 0;
    for (int item = 0; item < GROUP_ITEMS; item++) begin
      group_entry[item] = '0;
    end
    flow = m_grp_flow;
    if (m_grp_start) begin
      group_entry[group_count] =
          entry(KIND_SEGMENT, PAYLOAD_W'({m_grp_conn, m_grp_init, m_grp_ctx}), m_grp_flow);
      group_count++;
    end
    for (int lane = 0; lane <= LANES; lane++) begin
      for (int after = 0; after < 2; after++) begin
        if (after == 1 && m_grp_switch && m_grp_switch_pos == lane) begin
          flow = m_grp_switch_flow;
          group_entry[group_count] = entry(
              KIND_SEGMENT, PAYLOAD_W'({m_grp_switch_conn, m_grp_switch_init, m_grp_switch_ctx}), flow
          );
          group_count++;
        end
        for (int marker = 0; marker < `TJW_GROUP_MARKERS; marker++) begin
          value = m_grp_mark[marker*`TJW_MK_W+:`TJW_MK_W];
          if (m_grp_mark_valid[marker] && value[3:0] == lane &&
              value[`TJW_MK_AFTER_SWITCH] == after[0] && group_count < GROUP_ITEMS) begin
            group_entry[group_count] =
                entry(KIND_MARK, PAYLOAD_W'({value[`TJW_MK_W-1:6], 6'd0}), flow);
            group_count++;
          end
        end
      end
      if (lane < LANES && m_grp_lane_valid[lane] && group_count < GROUP_ITEMS) begin
        group_entry[group_count] = entry(KIND_TOKEN, PAYLOAD_W'(m_grp_lane[lane*TR_W+:TR_W]), flow);
        group_count++;
      end
    end

    group_in_order = group_count <= order_queue.size();
    for (int item = 0; item < GROUP_ITEMS; item++) begin
      if (item < group_count && item < order_queue.size() &&
          group_entry[item] != order_queue[item]) begin
        group_in_order = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [FLOW_ID_WIDTH-1:0] flow;
    logic [`TJW_MK_W-1:0] value;
    logic [PAYLOAD_W-1:0] payload;
    if (!rst_n) begin
      order_queue.delete();
      in_flow_reg <= '0;
    end else begin
      if (m_grp_valid) begin
        for (int item = 0; item < group_count; item++) begin
          if (order_queue.size() != 0) begin
            void'(order_queue.pop_front());
          end
        end
      end
      if (s_rec_valid && s_rec_ready) begin
        flow = s_rec_first ? s_rec_flow : in_flow_reg;
        in_flow_reg <= flow;
        if (s_rec_first) begin
          order_queue.push_back(
              entry(KIND_SEGMENT, PAYLOAD_W'({s_rec_conn, s_rec_init, s_rec_ctx}), flow));
        end
        for (int place = 0; place <= `TJW_TOKEN_ENDS; place++) begin
          for (int marker = 0; marker < `TJW_MARKERS; marker++) begin
            value = s_rec_mark[marker*`TJW_MK_W+:`TJW_MK_W];
            if (s_rec_mark_valid[marker] && value[`TJW_MK_POS] == place) begin
              payload = PAYLOAD_W'({value[`TJW_MK_W-1:6], 6'd0});
              order_queue.push_back(entry(KIND_MARK, payload, flow));
            end
          end
          if (place < `TJW_TOKEN_ENDS && s_rec_slot_valid[place]) begin
            payload = PAYLOAD_W'(s_rec_slot[place*TR_W+:TR_W]);
            order_queue.push_back(entry(KIND_TOKEN, payload, flow));
          end
        end
      end
    end
  end

  a_item_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_grp_valid |-> group_in_order)
  else $error("group items differ from the items that entered, or leave out of order");

  // Ready and reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_rec_ready)
  else $error("s_rec_ready high during reset");

  a_mark_valid_dense :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rec_valid |-> (s_rec_mark_valid & (s_rec_mark_valid + 1'b1)) == '0)
  else $error("input marker valid bits not dense");

  // Group shape
  a_lanes_dense :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grp_valid |-> (lane_valid_plus_one[LANES-1:0] & m_grp_lane_valid) == '0)
  else $error("lane_valid not dense from lane 0");

  a_marks_dense :
  assert property (@(posedge clk) disable iff (!rst_n) m_grp_valid |-> m_grp_mark_valid != 2'b10)
  else $error("group marker valid bits not dense");

  a_one_segment_start :
  assert property (@(posedge clk) disable iff (!rst_n) m_grp_valid |-> !(m_grp_start && m_grp_switch))
  else $error("start and switch in one group");

  a_switch_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grp_valid && m_grp_switch |-> m_grp_switch_pos <= lanes_issued)
  else $error("switch after a lane that is not valid");

  a_mark_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grp_valid && m_grp_mark_valid[0] |-> m_grp_mark[3:0] <= lanes_issued)
  else $error("marker after a lane that is not valid");

  a_mark_after_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grp_valid && m_grp_mark_valid[0] && m_grp_mark[`TJW_MK_AFTER_SWITCH] |-> m_grp_switch)
  else $error("marker after a switch that is not there");

  a_ev_tokens :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_tokens == (m_grp_valid ? lanes_issued - bigrams_issued - nulls_issued : 4'd0))
  else $error("ev_tokens differs from the token lanes issued");

  a_null_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grp_valid |-> 5'(ev_tokens) + 5'(ev_bigrams) + 5'(nulls_issued) == 5'(lanes_issued))
  else $error("null lane counted as a token or a bigram");

  a_ev_bigrams :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_bigrams == (m_grp_valid ? bigrams_issued : 4'd0))
  else $error("ev_bigrams differs from the bigram lanes issued");

  // Scrub hold
  a_scrub_hold :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_hold |=> !m_grp_valid)
  else $error("group issued in the cycle after a scrub hold");

  // Segment start spacing, from the groups at the port. A group carries one
  // segment start at most (a_one_segment_start). The scoring unit's context
  // slices buffer the store of the segment that each start leaves, and the
  // model below counts the stores still waiting as the scheduler must: a
  // start's store joins the count four cycles after its cut, and the count
  // retires one in every cycle without a start. The group at the port was
  // cut a cycle ago, so the model register holds the count of that cut, and
  // the model's next value is the count of this cycle's cut.
  logic [2:0] starts_seen_reg;
  logic [2:0] backlog_model_reg;
  logic [FLOW_ID_WIDTH-1:0] left_flow_reg;
  logic left_real_reg;
  logic segment_seen_reg;
  wire [FLOW_ID_WIDTH-1:0] group_segment_flow = m_grp_start ? m_grp_flow : m_grp_switch_flow;
  wire [2:0] backlog_model_next = backlog_model_reg + 3'(starts_seen_reg[2]) -
      3'(backlog_model_reg != 3'd0 && !group_segment);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starts_seen_reg   <= '0;
      backlog_model_reg <= '0;
      left_flow_reg     <= '0;
      left_real_reg     <= 1'b0;
      segment_seen_reg  <= 1'b0;
    end else begin
      starts_seen_reg   <= {starts_seen_reg[1:0], group_segment};
      backlog_model_reg <= backlog_model_next;
      // The flow that this group's start leaves, and whether it was a
      // segment's: the first start after reset leaves none
      left_flow_reg     <= group_flow_reg;
      left_real_reg     <= segment_seen_reg;
      if (group_segment) begin
        segment_seen_reg <= 1'b1;
      end
    end
  end

  a_segment_recent :
  assert property (@(posedge clk) disable iff (!rst_n) segment_recent_reg == group_segment)
  else $error("segment_recent_reg differs from the segment start at the port");

  a_backlog_model :
  assert property (@(posedge clk) disable iff (!rst_n) backlog_model_next == 3'(backlog_reg))
  else $error("store backlog count differs from the model of the segment starts issued");

  a_backlog_start :
  assert property (@(posedge clk) disable iff (!rst_n) group_segment |-> backlog_model_reg <= 3'd1)
  else $error("segment start with two stores waiting");

  // A slice forwards a store only up to the cycle after a lookup, so a
  // start in the cycle after another never begins the flow that one left
  a_segment_left_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_segment && starts_seen_reg[0] && left_real_reg |-> group_segment_flow != left_flow_reg)
  else $error("segment start in the cycle after a start that left its flow");

  // Credits
  a_credits_cover_marks :
  assert property (@(posedge clk) disable iff (!rst_n) marks_taken <= credit_reg)
  else $error("group issued without the credits for its markers");

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) credit_reg <= `TJW_CREDITS)
  else $error("more credits than decision FIFO entries");

  a_credit_return_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_return != 0 |-> 8'(credit_reg) + 8'(credit_return) - 8'(marks_taken) <= `TJW_CREDITS)
  else $error("credit returned that was never spent");

  // The counter against the markers issued and the credits returned at the
  // ports. A group leaves one cycle after its cut, so its markers are spent
  // in the counter already.
  logic [7:0] credits_seen_reg;
  wire  [1:0] group_marks = m_grp_valid ? 2'($countones(m_grp_mark_valid)) : 2'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_seen_reg <= 8'(`TJW_CREDITS);
    end else begin
      credits_seen_reg <= credits_seen_reg - 8'(group_marks) + 8'(credit_return);
    end
  end

  a_credits_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      8'(credit_reg) == credits_seen_reg - 8'(group_marks))
  else $error("credit counter differs from the markers issued and the credits returned");

  // Conservation: every item that entered is queued, in the group or gone
  a_items_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_reg == (QUEUE_LOG2 + 2)'(count_reg) + (QUEUE_LOG2 + 2)'(group_items))
  else $error("items created or lost in the lane scheduler");

  // Lookups by kind: token, bigram and null records accepted against the
  // events and the null lanes issued, never more out than in, and equal
  // whenever the queue and the input register are empty. The group of this
  // cycle is counted as gone.
  logic [31:0] tokens_in_reg;
  logic [31:0] bigrams_in_reg;
  logic [31:0] nulls_in_reg;
  logic [31:0] tokens_out_reg;
  logic [31:0] bigrams_out_reg;
  logic [31:0] nulls_out_reg;
  logic [ 4:0] beat_tokens;
  logic [ 4:0] beat_bigrams;
  logic [ 4:0] beat_nulls;

  always_comb begin
    beat_tokens  = '0;
    beat_bigrams = '0;
    beat_nulls   = '0;
    for (int slot = 0; slot < `TJW_TOKEN_ENDS; slot++) begin
      if (s_rec_slot_valid[slot]) begin
        if (s_rec_slot[slot*TR_W+NULL_BIT]) begin
          beat_nulls++;
        end else if (s_rec_slot[slot*TR_W+BIGRAM_BIT]) begin
          beat_bigrams++;
        end else begin
          beat_tokens++;
        end
      end
    end
  end

  wire [3:0] group_nulls = m_grp_valid ? nulls_issued : 4'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tokens_in_reg   <= '0;
      bigrams_in_reg  <= '0;
      nulls_in_reg    <= '0;
      tokens_out_reg  <= '0;
      bigrams_out_reg <= '0;
      nulls_out_reg   <= '0;
    end else begin
      if (s_rec_valid && s_rec_ready) begin
        tokens_in_reg  <= tokens_in_reg + 32'(beat_tokens);
        bigrams_in_reg <= bigrams_in_reg + 32'(beat_bigrams);
        nulls_in_reg   <= nulls_in_reg + 32'(beat_nulls);
      end
      tokens_out_reg  <= tokens_out_reg + 32'(ev_tokens);
      bigrams_out_reg <= bigrams_out_reg + 32'(ev_bigrams);
      nulls_out_reg   <= nulls_out_reg + 32'(group_nulls);
    end
  end

  wire [31:0] tokens_gone = tokens_out_reg + 32'(ev_tokens);
  wire [31:0] bigrams_gone = bigrams_out_reg + 32'(ev_bigrams);
  wire [31:0] nulls_gone = nulls_out_reg + 32'(group_nulls);
  wire scheduler_empty = count_reg == 0 && push_count == 0;

  a_lookups_not_created :
  assert property (@(posedge clk) disable iff (!rst_n)
      tokens_gone <= tokens_in_reg && bigrams_gone <= bigrams_in_reg && nulls_gone <= nulls_in_reg)
  else $error("more token, bigram or null lanes issued than entered");

  a_lookups_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      scheduler_empty |-> tokens_gone == tokens_in_reg && bigrams_gone == bigrams_in_reg &&
      nulls_gone == nulls_in_reg)
  else $error("token, bigram or null lanes lost in the lane scheduler");

  a_flow_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grp_valid && !m_grp_start |-> m_grp_flow == group_flow_reg && m_grp_ctx == group_ctx_reg)
  else $error("group without a start changes the flow or context");

  // Queue
  a_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg + push_count <= DEPTH)
  else $error("item queue overflow");

  a_window_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_above_reg == queued_places)
  else $error("window valid places differ from the queue count");

  a_take_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) take <= count_reg)
  else $error("more items taken than queued");

  // The queue head, from the reference queue: the items of the group at the
  // port are still in it. A segment there is held while two stores wait, or
  // when the group at the port starts a segment that left the head's flow.
  // The scheduler's flow starts at 0 after reset, so it may also hold a head
  // of flow 0 behind the first start.
  logic head_segment;
  logic [FLOW_ID_WIDTH-1:0] head_flow;
  always_comb begin
    int head;
    head = m_grp_valid ? group_count : 0;
    head_segment = 1'b0;
    head_flow = '0;
    if (head < order_queue.size()) begin
      head_segment = order_queue[head][ENTRY_W-1-:2] == KIND_SEGMENT;
      head_flow = order_queue[head][FLOW_ID_WIDTH-1:0];
    end
  end
  wire head_held = head_segment &&
      (backlog_model_next >= 3'd2 || group_segment && head_flow == group_flow_reg);

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_reg != 0 && credit_reg >= `TJW_GROUP_MARKERS && !head_held && !scrub_hold |-> take != 0)
  else $error("items waiting with credits and nothing issued");

endmodule

bind tjw_lane_sched tjw_lane_sched_checker #(
    .FLOW_ID_WIDTH  (FLOW_ID_WIDTH),
    .DICT_ADDR_WIDTH(DICT_ADDR_WIDTH),
    .LANES          (LANES),
    .QUEUE_LOG2     (QUEUE_LOG2)
) u_tjw_lane_sched_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_rec_valid       (s_rec_valid),
    .s_rec_ready       (s_rec_ready),
    .s_rec_slot_valid  (s_rec_slot_valid),
    .s_rec_slot        (s_rec_slot),
    .s_rec_mark_valid  (s_rec_mark_valid),
    .s_rec_mark        (s_rec_mark),
    .s_rec_flow        (s_rec_flow),
    .s_rec_ctx         (s_rec_ctx),
    .s_rec_conn        (s_rec_conn),
    .s_rec_first       (s_rec_first),
    .s_rec_init        (s_rec_init),
    .m_grp_valid       (m_grp_valid),
    .m_grp_lane_valid  (m_grp_lane_valid),
    .m_grp_lane        (m_grp_lane),
    .m_grp_mark_valid  (m_grp_mark_valid),
    .m_grp_mark        (m_grp_mark),
    .m_grp_start       (m_grp_start),
    .m_grp_flow        (m_grp_flow),
    .m_grp_ctx         (m_grp_ctx),
    .m_grp_conn        (m_grp_conn),
    .m_grp_init        (m_grp_init),
    .m_grp_switch      (m_grp_switch),
    .m_grp_switch_flow (m_grp_switch_flow),
    .m_grp_switch_ctx  (m_grp_switch_ctx),
    .m_grp_switch_conn (m_grp_switch_conn),
    .m_grp_switch_init (m_grp_switch_init),
    .m_grp_switch_pos  (m_grp_switch_pos),
    .credit_return     (credit_return),
    .scrub_hold        (scrub_hold),
    .ev_tokens         (ev_tokens),
    .ev_bigrams        (ev_bigrams),
    .credit_reg        (credit_reg),
    .count_reg         (count_reg),
    .push_count        (push_count),
    .take              (take),
    .marks_taken       (marks_taken),
    .segment_recent_reg(segment_recent_reg),
    .backlog_reg       (backlog_reg),
    .count_above_reg   (count_above_reg)
);
