// Proof harness for the lane scheduler at two lanes and four flows. One item,
// picked freely by the solver as it enters, must leave at its own place in
// the stream with its kind and payload, and a segment with its flow,
// context and start flags. This order, item counts, the token and bigram
// events (which leave null lanes out), credits, the segment start spacing
// (the store backlog count and the flow left) and the continuity of flow
// and context hold by induction.

`include "tjw_defs.vh"

module tjw_lane_sched_formal #(
    parameter FLOW_ID_WIDTH   = 2,
    parameter DICT_ADDR_WIDTH = 1,
    parameter LANES           = 2,
    parameter QUEUE_LOG2      = 5,
    parameter SLOTS           = 4
) (
    input wire                                        clk,
    input wire                                        rst_n,
    input wire                                        s_rec_valid,
    input wire [                           SLOTS-1:0] slot_valid,
    input wire [SLOTS*`TJW_TR_W(DICT_ADDR_WIDTH)-1:0] slot,
    input wire [                                 1:0] mark_valid,
    input wire [                                 2:0] mark_pos0,
    input wire [                                 2:0] mark_pos1,
    input wire [                                 1:0] mark_tag0,
    input wire [                                 1:0] mark_tag1,
    input wire                                        mark_check0,
    input wire                                        mark_check1,
    input wire [                   FLOW_ID_WIDTH-1:0] s_rec_flow,
    input wire [       `TJW_CTX_W(FLOW_ID_WIDTH)-1:0] s_rec_ctx,
    input wire                                        s_rec_first,
    input wire                                        s_rec_last,
    input wire                                        s_rec_init,
    input wire                                        s_rec_conn,
    input wire                                        s_rec_close,
    input wire [            `TJW_CREDIT_RETURN_W-1:0] credit_return,
    input wire                                        scrub_hold,
    input wire                                        watch_pick,
    input wire [                                 4:0] watch_index
);

  localparam TR_W = `TJW_TR_W(DICT_ADDR_WIDTH);
  localparam CTX_W = `TJW_CTX_W(FLOW_ID_WIDTH);
  localparam SEG_W = CTX_W + 2;
  localparam BIGRAM_BIT = `TJW_TR_BIGRAM(DICT_ADDR_WIDTH);
  localparam NULL_BIT = `TJW_TR_NULL(DICT_ADDR_WIDTH);
  localparam VHOST_LSB = `TJW_TR_VHOST_LSB(DICT_ADDR_WIDTH);
  localparam CHECK_BIT = `TJW_MK_CHECK;
  localparam ENDS = `TJW_TOKEN_ENDS;
  localparam MK_W = `TJW_MK_W;
  localparam DEPTH = 1 << QUEUE_LOG2;
  localparam BEAT_ITEMS = 1 + ENDS + `TJW_MARKERS;
  localparam WINDOW = LANES + `TJW_GROUP_MARKERS + 1;
  localparam PAYLOAD_W = 12;
  localparam KIND_SEGMENT = 2'd0;
  localparam KIND_TOKEN = 2'd1;
  localparam KIND_MARK = 2'd2;

  // Unused slots, the last two markers, the slots' vhost fields and the
  // marker bits other than the tag and the check bit are tied off to keep the
  // solver time down. Every slot, marker and payload bit goes through the
  // same logic, so the free ones stand for the rest. The null and bigram
  // bits of a slot are free, so null slots mix with tokens and bigrams.
  localparam [TR_W-1:0] VHOST_FIELD = {{(TR_W - `TJW_VHOST_W) {1'b0}}, {`TJW_VHOST_W{1'b1}}} <<
      VHOST_LSB;

  wire [ENDS-1:0] s_rec_slot_valid = {{(ENDS - SLOTS) {1'b0}}, slot_valid};
  wire [ENDS*TR_W-1:0] s_rec_slot = {
    {((ENDS - SLOTS) * TR_W) {1'b0}}, slot & ~{SLOTS{VHOST_FIELD}}
  };
  wire [`TJW_MARKERS-1:0] s_rec_mark_valid = {2'b00, mark_valid};
  wire [`TJW_MARKERS*MK_W-1:0] s_rec_mark = {
    {(2 * MK_W) {1'b0}},
    {(MK_W - CHECK_BIT - 1) {1'b0}},
    mark_check1,
    {(CHECK_BIT - 8) {1'b0}},
    mark_tag1,
    3'd0,
    mark_pos1,
    {(MK_W - CHECK_BIT - 1) {1'b0}},
    mark_check0,
    {(CHECK_BIT - 8) {1'b0}},
    mark_tag0,
    3'd0,
    mark_pos0
  };

  wire s_rec_ready;
  wire m_grp_valid;
  wire [LANES-1:0] m_grp_lane_valid;
  wire [LANES*TR_W-1:0] m_grp_lane;
  wire [`TJW_GROUP_MARKERS-1:0] m_grp_mark_valid;
  wire [`TJW_GROUP_MARKERS*MK_W-1:0] m_grp_mark;
  wire m_grp_start;
  wire [FLOW_ID_WIDTH-1:0] m_grp_flow;
  wire [CTX_W-1:0] m_grp_ctx;
  wire m_grp_init;
  wire m_grp_conn;
  wire m_grp_switch;
  wire [`TJW_LANE_POS_W-1:0] m_grp_switch_pos;
  wire [FLOW_ID_WIDTH-1:0] m_grp_switch_flow;
  wire [CTX_W-1:0] m_grp_switch_ctx;
  wire m_grp_switch_init;
  wire m_grp_switch_conn;
  wire ev_slow;
  wire [3:0] ev_tokens;
  wire [3:0] ev_bigrams;

  tjw_lane_sched #(
      .FLOW_ID_WIDTH  (FLOW_ID_WIDTH),
      .DICT_ADDR_WIDTH(DICT_ADDR_WIDTH),
      .LANES          (LANES),
      .QUEUE_LOG2     (QUEUE_LOG2)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_rec_valid      (s_rec_valid),
      .s_rec_ready      (s_rec_ready),
      .s_rec_slot_valid (s_rec_slot_valid),
      .s_rec_slot       (s_rec_slot),
      .s_rec_mark_valid (s_rec_mark_valid),
      .s_rec_mark       (s_rec_mark),
      .s_rec_flow       (s_rec_flow),
      .s_rec_ctx        (s_rec_ctx),
      .s_rec_first      (s_rec_first),
      .s_rec_last       (s_rec_last),
      .s_rec_init       (s_rec_init),
      .s_rec_conn       (s_rec_conn),
      .s_rec_close      (s_rec_close),
      .m_grp_valid      (m_grp_valid),
      .m_grp_lane_valid (m_grp_lane_valid),
      .m_grp_lane       (m_grp_lane),
      .m_grp_mark_valid (m_grp_mark_valid),
      .m_grp_mark       (m_grp_mark),
      .m_grp_start      (m_grp_start),
      .m_grp_flow       (m_grp_flow),
      .m_grp_ctx        (m_grp_ctx),
      .m_grp_init       (m_grp_init),
      .m_grp_conn       (m_grp_conn),
      .m_grp_switch     (m_grp_switch),
      .m_grp_switch_pos (m_grp_switch_pos),
      .m_grp_switch_flow(m_grp_switch_flow),
      .m_grp_switch_ctx (m_grp_switch_ctx),
      .m_grp_switch_init(m_grp_switch_init),
      .m_grp_switch_conn(m_grp_switch_conn),
      .credit_return    (credit_return),
      .scrub_hold       (scrub_hold),
      .ev_slow          (ev_slow),
      .ev_tokens        (ev_tokens),
      .ev_bigrams       (ev_bigrams)
  );

  // Reset in the first cycle only
  reg start_reg = 1'b1;
  always @(posedge clk) begin
    start_reg <= 1'b0;
  end

  always @(*) begin
    assume (start_reg ? !rst_n : rst_n);
  end

  // Well-formed input beats
  wire push = s_rec_valid && s_rec_ready;
  reg segment_seen_reg;
  reg [FLOW_ID_WIDTH-1:0] in_flow_reg;

  always @(*) begin
    if (s_rec_valid) begin
      assume (mark_valid != 2'b10);
      assume (segment_seen_reg || s_rec_first);
      assume (!mark_valid[0] || mark_pos0 <= SLOTS);
      assume (!mark_valid[1] || mark_pos1 <= SLOTS);
      assume (!mark_valid[1] || mark_pos1 >= mark_pos0);
    end
  end

  // Items entering, in stream order
  wire [FLOW_ID_WIDTH-1:0] in_flow = s_rec_first ? s_rec_flow : in_flow_reg;
  reg [4:0] in_items;
  reg [1:0] in_kind;
  reg [PAYLOAD_W-1:0] in_payload;
  reg [FLOW_ID_WIDTH-1:0] in_item_flow;
  integer position;

  always @(*) begin
    in_items = 5'd0;
    in_kind = KIND_SEGMENT;
    in_payload = 0;
    in_item_flow = 0;
    if (s_rec_first) begin
      if (watch_index == in_items) begin
        in_kind = KIND_SEGMENT;
        in_payload = {{(PAYLOAD_W - SEG_W) {1'b0}}, s_rec_conn, s_rec_init, s_rec_ctx};
        in_item_flow = s_rec_flow;
      end
      in_items = in_items + 1'b1;
    end
    for (position = 0; position <= SLOTS; position = position + 1) begin
      if (mark_valid[0] && mark_pos0 == position) begin
        if (watch_index == in_items) begin
          in_kind = KIND_MARK;
          in_payload = {mark_check0, {(PAYLOAD_W - 3) {1'b0}}, mark_tag0};
          in_item_flow = in_flow;
        end
        in_items = in_items + 1'b1;
      end
      if (mark_valid[1] && mark_pos1 == position) begin
        if (watch_index == in_items) begin
          in_kind = KIND_MARK;
          in_payload = {mark_check1, {(PAYLOAD_W - 3) {1'b0}}, mark_tag1};
          in_item_flow = in_flow;
        end
        in_items = in_items + 1'b1;
      end
      if (position < SLOTS && slot_valid[position]) begin
        if (watch_index == in_items) begin
          in_kind = KIND_TOKEN;
          in_payload = {{(PAYLOAD_W - TR_W) {1'b0}}, s_rec_slot[position*TR_W+:TR_W]};
          in_item_flow = in_flow;
        end
        in_items = in_items + 1'b1;
      end
    end
  end

  // Items leaving, rebuilt from each group in stream order
  reg [FLOW_ID_WIDTH-1:0] out_flow_reg;
  reg [CTX_W-1:0] out_ctx_reg;
  reg [6:0] ahead_reg;
  reg [4:0] out_items;
  reg [1:0] out_kind;
  reg [PAYLOAD_W-1:0] out_payload;
  reg [FLOW_ID_WIDTH-1:0] out_item_flow;
  reg [FLOW_ID_WIDTH-1:0] out_flow;
  reg [CTX_W-1:0] out_ctx;
  reg [3:0] out_tokens;
  reg [3:0] out_bigrams;
  reg [3:0] out_nulls;
  integer lane;
  integer marker;

  always @(*) begin
    out_items = 5'd0;
    out_tokens = 4'd0;
    out_bigrams = 4'd0;
    out_nulls = 4'd0;
    out_kind = KIND_SEGMENT;
    out_payload = 0;
    out_item_flow = 0;
    out_flow = out_flow_reg;
    out_ctx = out_ctx_reg;
    if (m_grp_valid) begin
      if (m_grp_start) begin
        out_flow = m_grp_flow;
        out_ctx  = m_grp_ctx;
        if (ahead_reg == out_items) begin
          out_kind = KIND_SEGMENT;
          out_payload = {{(PAYLOAD_W - SEG_W) {1'b0}}, m_grp_conn, m_grp_init, m_grp_ctx};
          out_item_flow = m_grp_flow;
        end
        out_items = out_items + 1'b1;
      end
      for (lane = 0; lane <= LANES; lane = lane + 1) begin
        for (marker = 0; marker < `TJW_GROUP_MARKERS; marker = marker + 1) begin
          if (m_grp_mark_valid[marker] && m_grp_mark[marker*MK_W+:4] == lane &&
              !m_grp_mark[marker*MK_W+`TJW_MK_AFTER_SWITCH]) begin
            if (ahead_reg == out_items) begin
              out_kind = KIND_MARK;
              out_payload = {
                m_grp_mark[marker*MK_W+CHECK_BIT], m_grp_mark[marker*MK_W+6+:PAYLOAD_W-1]
              };
              out_item_flow = out_flow;
            end
            out_items = out_items + 1'b1;
          end
        end
        if (m_grp_switch && m_grp_switch_pos == lane) begin
          out_flow = m_grp_switch_flow;
          out_ctx  = m_grp_switch_ctx;
          if (ahead_reg == out_items) begin
            out_kind = KIND_SEGMENT;
            out_payload = {
              {(PAYLOAD_W - SEG_W) {1'b0}}, m_grp_switch_conn, m_grp_switch_init, m_grp_switch_ctx
            };
            out_item_flow = m_grp_switch_flow;
          end
          out_items = out_items + 1'b1;
        end
        for (marker = 0; marker < `TJW_GROUP_MARKERS; marker = marker + 1) begin
          if (m_grp_mark_valid[marker] && m_grp_mark[marker*MK_W+:4] == lane &&
              m_grp_mark[marker*MK_W+`TJW_MK_AFTER_SWITCH]) begin
            if (ahead_reg == out_items) begin
              out_kind = KIND_MARK;
              out_payload = {
                m_grp_mark[marker*MK_W+CHECK_BIT], m_grp_mark[marker*MK_W+6+:PAYLOAD_W-1]
              };
              out_item_flow = out_flow;
            end
            out_items = out_items + 1'b1;
          end
        end
        if (lane < LANES && m_grp_lane_valid[lane]) begin
          if (ahead_reg == out_items) begin
            out_kind = KIND_TOKEN;
            out_payload = {{(PAYLOAD_W - TR_W) {1'b0}}, m_grp_lane[lane*TR_W+:TR_W]};
            out_item_flow = out_flow;
          end
          out_items = out_items + 1'b1;
          if (m_grp_lane[lane*TR_W+NULL_BIT]) begin
            out_nulls = out_nulls + 1'b1;
          end else if (m_grp_lane[lane*TR_W+BIGRAM_BIT]) begin
            out_bigrams = out_bigrams + 1'b1;
          end else begin
            out_tokens = out_tokens + 1'b1;
          end
        end
      end
    end
  end

  // Items inside the scheduler, and the watched one
  localparam WATCH_IDLE = 2'd0;
  localparam WATCH_INSIDE = 2'd1;
  localparam WATCH_DONE = 2'd2;

  reg [6:0] pending_reg;
  reg [1:0] watch_state_reg;
  reg [1:0] watched_kind_reg;
  reg [PAYLOAD_W-1:0] watched_payload_reg;
  reg [FLOW_ID_WIDTH-1:0] watched_flow_reg;

  wire [6:0] in_count = push ? {2'd0, in_items} : 7'd0;
  wire picked = push && watch_state_reg == WATCH_IDLE && watch_pick && watch_index < in_items;
  wire watched_out = watch_state_reg == WATCH_INSIDE && ahead_reg < {2'd0, out_items};

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg      <= 7'd0;
      segment_seen_reg <= 1'b0;
      in_flow_reg      <= {FLOW_ID_WIDTH{1'b0}};
      out_flow_reg     <= {FLOW_ID_WIDTH{1'b0}};
      out_ctx_reg      <= {CTX_W{1'b0}};
      watch_state_reg  <= WATCH_IDLE;
      ahead_reg        <= 7'd0;
    end else begin
      pending_reg  <= pending_reg + in_count - {2'd0, out_items};
      out_flow_reg <= out_flow;
      out_ctx_reg  <= out_ctx;
      if (push) begin
        segment_seen_reg <= 1'b1;
        in_flow_reg      <= in_flow;
      end
      if (picked) begin
        watch_state_reg     <= WATCH_INSIDE;
        ahead_reg           <= pending_reg - {2'd0, out_items} + {2'd0, watch_index};
        watched_kind_reg    <= in_kind;
        watched_payload_reg <= in_payload;
        watched_flow_reg    <= in_item_flow;
      end else if (watched_out) begin
        watch_state_reg <= WATCH_DONE;
      end else if (watch_state_reg == WATCH_INSIDE) begin
        ahead_reg <= ahead_reg - {2'd0, out_items};
      end
    end
  end

  // Credits, spacing and progress seen at the port. The cycle after a scrub
  // hold has no group by design, so it is not counted as idle.
  reg [7:0] outstanding_reg;
  reg [3:0] idle_reg;
  reg hold_reg;
  wire group_segment = m_grp_valid && (m_grp_start || m_grp_switch);

  // Segment start spacing at the port. The backlog model counts the stores
  // that the scoring unit's slices still buffer, as if every start read and
  // stored: a start's store joins four cycles after its cut, and one retires
  // in every cycle without a start. The group at the port was cut a cycle
  // ago, so the model register holds the count of that cut and the model's
  // next value the count of this cycle's cut. A start also leaves a flow,
  // the one before its group (none for the first start after reset).
  reg [2:0] starts_reg;
  reg [2:0] backlog_model_reg;
  reg [FLOW_ID_WIDTH-1:0] left_flow_reg;
  reg left_real_reg;
  reg start_seen_reg;
  wire [FLOW_ID_WIDTH-1:0] group_segment_flow = m_grp_start ? m_grp_flow : m_grp_switch_flow;
  wire [2:0] backlog_model_next = backlog_model_reg + {2'd0, starts_reg[2]} -
      {2'd0, backlog_model_reg != 3'd0 && !group_segment};

  // The flow register of the cycle before, which the window's flow compares
  // were made against, and the flow of the segment cut in this cycle
  reg [FLOW_ID_WIDTH-1:0] flow_before_reg;
  wire [FLOW_ID_WIDTH-1:0] cut_segment_flow = dut.switch ? dut.candidate_flow : dut.start_flow;
  wire [1:0] group_marks = {1'b0, m_grp_valid && m_grp_mark_valid[0]} +
                           {1'b0, m_grp_valid && m_grp_mark_valid[1]};

  always @(*) begin
    assume ({6'd0, credit_return} <= outstanding_reg);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flow_before_reg   <= {FLOW_ID_WIDTH{1'b0}};
      outstanding_reg   <= 8'd0;
      idle_reg          <= 4'd0;
      hold_reg          <= 1'b0;
      starts_reg        <= 3'd0;
      backlog_model_reg <= 3'd0;
      left_flow_reg     <= {FLOW_ID_WIDTH{1'b0}};
      left_real_reg     <= 1'b0;
      start_seen_reg    <= 1'b0;
    end else begin
      flow_before_reg   <= dut.flow_reg;
      hold_reg          <= scrub_hold;
      starts_reg        <= {starts_reg[1:0], group_segment};
      backlog_model_reg <= backlog_model_next;
      left_flow_reg     <= out_flow_reg;
      left_real_reg     <= start_seen_reg;
      if (group_segment) begin
        start_seen_reg <= 1'b1;
      end
      if (pending_reg != 0 && !m_grp_valid &&
          outstanding_reg <= `TJW_CREDITS - `TJW_GROUP_MARKERS) begin
        if (!hold_reg) begin
          idle_reg <= idle_reg + 1'b1;
        end
      end else begin
        idle_reg <= 4'd0;
      end
      outstanding_reg <= outstanding_reg + {6'd0, group_marks} - {6'd0, credit_return};
    end
  end

`ifdef INDUCTION
`ifdef ORDER
  // Where the watched item waits: in the queue, whose head is the window,
  // or in the input register
  localparam ITEM_W = ((TR_W > MK_W) ? TR_W : MK_W) + 2;
  localparam ITEM_TOKEN = 2'd0;
  localparam ITEM_MARK = 2'd1;

  // Item bits that reach the group: kind, the check bit, and payload up to
  // the marker tag
  localparam [ITEM_W-1:0] ITEM_SEEN = ({{(ITEM_W - 2) {1'b0}}, 2'b11} << (ITEM_W - 2)) |
      ({{(ITEM_W - 1) {1'b0}}, 1'b1} << CHECK_BIT) | {{(ITEM_W - 17) {1'b0}}, 17'h1ffff};

  wire [6:0] watch_behind = ahead_reg - {2'd0, out_items};
  wire watch_waiting = watch_state_reg == WATCH_INSIDE && !watched_out;
  wire watch_queued = watch_behind < {1'b0, dut.count_reg};
  wire [6:0] watch_arrival = watch_behind - {1'b0, dut.count_reg};
  wire [ITEM_W-1:0] watch_queue_item = dut.queue_reg[dut.read_ptr_reg+watch_behind[QUEUE_LOG2-1:0]];
  wire [ITEM_W-1:0] watch_in_item = dut.in_item_reg[watch_arrival[4:0]];

  function automatic watched_in(input [ITEM_W-1:0] item);
    case (watched_kind_reg)
      KIND_TOKEN:
      watched_in = item[ITEM_W-1-:2] == ITEM_TOKEN && item[TR_W-1:0] == watched_payload_reg[TR_W-1:0];
      KIND_MARK:
      watched_in = item[ITEM_W-1-:2] == ITEM_MARK &&
          {item[CHECK_BIT], item[6+:PAYLOAD_W-1]} == watched_payload_reg;
      default:
      watched_in = item[ITEM_W-1] &&
          item[FLOW_ID_WIDTH+:SEG_W] == watched_payload_reg[SEG_W-1:0] &&
          item[FLOW_ID_WIDTH-1:0] == watched_flow_reg;
    endcase
  endfunction
`endif
`endif

  // Properties
  always @(posedge clk) begin
    if (rst_n && !start_reg) begin
      // Nothing is created
      assert ({2'd0, out_items} <= pending_reg);
`ifdef ORDER
      // The watched item leaves at its own place, as it entered
      if (watched_out) begin
        assert (out_kind == watched_kind_reg);
        assert (out_payload == watched_payload_reg);
        if (out_kind == KIND_SEGMENT) begin
          assert (out_item_flow == watched_flow_reg);
        end
      end
`endif
      // Token and bigram events match the group
      assert (ev_tokens == out_tokens);
      assert (ev_bigrams == out_bigrams);
      // A group that does not start a segment continues the current one
      if (m_grp_valid && !m_grp_start) begin
        assert (m_grp_flow == out_flow_reg);
        assert (m_grp_ctx == out_ctx_reg);
      end
      // A segment starts only while at most one store waits, and never in
      // the cycle after a start that left its flow
      assert (!group_segment || backlog_model_reg <= 3'd1);
      assert (!(group_segment && starts_reg[0] && left_real_reg &&
                group_segment_flow == left_flow_reg));
      // The same on the scheduler's registers: its count is the model's, and
      // the cut starts no segment while two stores wait or of the flow that
      // the start of the cycle before left
      assert ({1'b0, dut.backlog_reg} == backlog_model_next);
      assert (!dut.segment_taken || !dut.backlog_reg[1]);
      assert (!(dut.segment_taken && dut.segment_recent_reg && cut_segment_flow == flow_before_reg));
      // No group in the cycle after a scrub hold
      assert (!(hold_reg && m_grp_valid));
      // Credits never go negative
      assert (outstanding_reg <= `TJW_CREDITS);
      // Waiting items leave within five cycles while two credits are free:
      // two to reach the window and up to four held by the backlog count,
      // which overlap. The order task leaves this to the counts task, which
      // needs a deeper induction for it.
`ifndef ORDER
      assert (idle_reg <= 4);
`endif

`ifdef INDUCTION
      // Strengthening invariants for the induction
      assert (pending_reg == {1'b0, dut.count_reg} + {1'b0, dut.in_count_reg} + {2'd0, out_items});
      assert (!m_grp_valid || out_items != 0);
      assert ({1'b0, dut.credit_reg} + outstanding_reg + {6'd0, group_marks} == `TJW_CREDITS);
      assert (dut.segment_recent_reg == group_segment);
      assert (dut.segment_history_reg == starts_reg[1:0]);
      assert (backlog_model_reg <= 3'd2);
      assert (flow_before_reg == out_flow_reg);
      // The window's flow compares against the flow that the next start
      // leaves, at every segment place
      for (position = 0; position < WINDOW; position = position + 1) begin
        if (dut.window_segment_reg[position]) begin
          assert (dut.window_left_reg[position] ==
                  (dut.window_reg[position][FLOW_ID_WIDTH-1:0] == out_flow_reg));
        end
      end
      assert (dut.flow_reg == out_flow);
      assert (dut.ctx_reg == out_ctx);
      assert ({1'b0, dut.count_reg} + {1'b0, dut.in_count_reg} <= DEPTH);
      assert (dut.in_count_reg <= BEAT_ITEMS);
      assert (dut.ready_reg == (dut.count_reg + dut.in_count_reg <= DEPTH - BEAT_ITEMS));
`ifndef ORDER
      // Idle cycles at the port follow groups without a start
      assert (idle_reg == 0 || !starts_reg[0]);
      assert (idle_reg <= 1 || starts_reg[1:0] == 2'b00);
      assert (idle_reg <= 2 || starts_reg == 3'b000);
`endif
      for (position = 0; position < DEPTH; position = position + 1) begin
        assert (dut.write_hot_reg[position] ==
                (position[QUEUE_LOG2-1:0] == dut.read_ptr_reg + dut.count_reg[QUEUE_LOG2-1:0]));
      end
      for (position = 0; position < WINDOW; position = position + 1) begin
        assert ({1'b0, dut.window_token_reg[position]} + {1'b0, dut.window_mark_reg[position]} +
                {1'b0, dut.window_segment_reg[position]} == {1'b0, dut.count_above_reg[position]});
      end
      for (position = 0; position <= DEPTH; position = position + 1) begin
        assert (dut.count_hot_reg[position] == (dut.count_reg == position));
      end
      for (position = 0; position < DEPTH; position = position + 1) begin
        assert (dut.count_above_reg[position] == (position < dut.count_reg));
      end
      for (position = 0; position <= BEAT_ITEMS; position = position + 1) begin
        assert (dut.in_hot_reg[position] == (dut.in_count_reg == position));
      end
      for (position = 0; position < BEAT_ITEMS; position = position + 1) begin
        assert (dut.in_valid_reg[position] == (position < dut.in_count_reg));
      end
`ifdef ORDER
      // The window holds the head of the queue, with its kinds decoded
      for (position = 0; position < WINDOW; position = position + 1) begin
        if (position < dut.count_reg) begin
          assert ((dut.window_reg[position] & ITEM_SEEN) ==
                  (dut.queue_reg[dut.read_ptr_reg+position[QUEUE_LOG2-1:0]] & ITEM_SEEN));
          assert (dut.window_token_reg[position] ==
                  (dut.window_reg[position][ITEM_W-1-:2] == ITEM_TOKEN));
          assert (dut.window_mark_reg[position] ==
                  (dut.window_reg[position][ITEM_W-1-:2] == ITEM_MARK));
          assert (dut.window_segment_reg[position] == dut.window_reg[position][ITEM_W-1]);
        end
      end
      // The watched item waits at its place with what it entered
      if (watch_state_reg == WATCH_INSIDE) begin
        assert (ahead_reg < pending_reg);
        assert (watched_kind_reg != 2'd3);
        if (watched_kind_reg == KIND_TOKEN) begin
          assert (watched_payload_reg[PAYLOAD_W-1:TR_W] == 0);
        end
        if (watched_kind_reg == KIND_SEGMENT) begin
          assert (watched_payload_reg[PAYLOAD_W-1:SEG_W] == 0);
        end
      end
      if (watch_waiting) begin
        if (watch_queued) begin
          assert (watched_in(watch_queue_item));
        end else begin
          assert (watch_arrival < {1'b0, dut.in_count_reg});
          assert (watched_in(watch_in_item));
        end
      end
`endif
`endif
    end
  end

  // Reachability of the watched checks
`ifdef COVER
  always @(posedge clk) begin
    if (rst_n && !start_reg) begin
      cover (watched_out && watched_kind_reg == KIND_TOKEN && m_grp_switch);
      cover (watched_out && watched_kind_reg == KIND_TOKEN && watched_payload_reg[BIGRAM_BIT] &&
             m_grp_mark_valid[0]);
      cover (m_grp_valid && ev_tokens != 0 && ev_bigrams != 0);
      cover (watched_out && watched_kind_reg == KIND_TOKEN && watched_payload_reg[NULL_BIT] &&
             m_grp_mark_valid[0]);
      cover (m_grp_valid && out_nulls != 0 && ev_tokens != 0);
      cover (m_grp_valid && out_nulls != 0 && ev_bigrams != 0);
      cover (watched_out && watched_kind_reg == KIND_MARK && m_grp_switch);
      cover (watched_out && watched_kind_reg == KIND_SEGMENT && m_grp_switch);
      cover (ev_slow && m_grp_valid && m_grp_mark_valid == 2'b11);
      cover (hold_reg && watch_state_reg == WATCH_INSIDE && pending_reg > 2);
      cover (watched_out && watched_kind_reg == KIND_MARK && watched_payload_reg[PAYLOAD_W-1]);
      cover (credit_return == 2'd3 && m_grp_valid && m_grp_mark_valid == 2'b11);
      // Segment starts back to back, and a start at the head held by the
      // backlog count and one held by the flow left alone
      cover (group_segment && starts_reg[0]);
      cover (!scrub_hold && dut.window_segment_reg[0] && dut.backlog_reg[1]);
      cover (!scrub_hold && dut.window_segment_reg[0] && dut.segment_recent_reg &&
             dut.window_left_reg[0] && !dut.backlog_reg[1]);
    end
  end
`endif

endmodule
