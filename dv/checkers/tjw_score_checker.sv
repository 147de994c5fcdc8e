// Assertions on the scoring unit: lane group rules, null lanes, slice port, score records and early verdicts

`include "tjw_defs.vh"

module tjw_score_checker #(
    parameter FLOW_ID_WIDTH = 12,
    parameter LANES         = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                                    s_hit_valid,
    input logic [                       LANES-1:0] s_hit_lane_valid,
    input logic [            LANES*`TJW_HIT_W-1:0] s_hit_lane,
    input logic [          `TJW_GROUP_MARKERS-1:0] s_hit_mark_valid,
    // Only marker positions are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`TJW_GROUP_MARKERS*`TJW_MK_W-1:0] s_hit_mark,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                    s_hit_start,
    input logic [               FLOW_ID_WIDTH-1:0] s_hit_flow,
    input logic [   `TJW_CTX_W(FLOW_ID_WIDTH)-1:0] s_hit_ctx,
    input logic                                    s_hit_init,
    input logic                                    s_hit_switch,
    input logic [             `TJW_LANE_POS_W-1:0] s_hit_switch_pos,
    input logic [               FLOW_ID_WIDTH-1:0] s_hit_switch_flow,
    input logic [   `TJW_CTX_W(FLOW_ID_WIDTH)-1:0] s_hit_switch_ctx,
    input logic                                    s_hit_switch_init,

    input logic [                         1:0] m_sr_valid,
    input logic [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] m_sr0,
    input logic [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] m_sr1,

    input logic lookup_valid,
    input logic lookup_ready,
    input logic number_lookup_valid,
    input logic number_lookup_ready,
    input logic slice_entry0_valid,
    input logic slice_entry1_valid,
    input logic number_entry0_valid,
    input logic number_entry1_valid,

    input logic [  LANES-1:0] count1_reg,
    input logic [LANES*8-1:0] idf1_reg
);

  localparam DELAY = 4;
  localparam POS_W = `TJW_LANE_POS_W;

  wire segment_start = s_hit_valid && (s_hit_start || s_hit_switch);
  wire [POS_W-1:0] pos0 = s_hit_mark[POS_W-1:0];
  wire [POS_W-1:0] pos1 = s_hit_mark[`TJW_MK_W+:POS_W];
  wire after0 = s_hit_mark[`TJW_MK_AFTER_SWITCH];
  wire after1 = s_hit_mark[`TJW_MK_W+`TJW_MK_AFTER_SWITCH];
  wire saturated0 = m_sr0[`TJW_SR_IMAGE(FLOW_ID_WIDTH)+1+`TJW_FLAG_SATURATED];

  // The slices must never hold a lookup up. A write buffer may fill in a
  // cycle without a lookup, since the spacing rule lets five starts in a row
  // leave two stores waiting.
  a_lookup_ready :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> lookup_ready)
  else $error("score slice lookup_ready low at a lookup");

  a_number_lookup_ready :
  assert property (@(posedge clk) disable iff (!rst_n) number_lookup_valid |-> number_lookup_ready)
  else $error("request number slice lookup_ready low at a lookup");

  c_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_valid);

  // Reset closes every segment, so the first group after it must start one
  logic segment_open_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      segment_open_reg <= 1'b0;
    end else if (s_hit_valid && s_hit_start) begin
      segment_open_reg <= 1'b1;
    end
  end

  // Lane group rules that the unit relies on. A segment start's lookup
  // takes stores up to two cycles after the start, and the segment that the
  // start leaves is stored four cycles after it. So a start in the cycle
  // after another must not go to the flow that the other one left, whose
  // store comes a cycle too late for it (both slices, as a context belongs
  // to one flow). The first start after reset leaves no segment.
  logic segment_recent_reg;
  logic [1:0] segment_history_reg;
  logic [FLOW_ID_WIDTH-1:0] open_flow_reg;
  logic [FLOW_ID_WIDTH-1:0] left_flow_reg;
  logic left_known_reg;

  wire [FLOW_ID_WIDTH-1:0] entered_flow = s_hit_start ? s_hit_flow : s_hit_switch_flow;
  wire [FLOW_ID_WIDTH-1:0] left_flow = s_hit_start ? open_flow_reg : s_hit_flow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      segment_recent_reg  <= 1'b0;
      segment_history_reg <= 2'b00;
      left_known_reg      <= 1'b0;
    end else begin
      segment_recent_reg  <= segment_start;
      segment_history_reg <= {segment_history_reg[0], segment_recent_reg};
      if (segment_start) left_known_reg <= segment_open_reg;
    end
    if (s_hit_valid && s_hit_start) open_flow_reg <= s_hit_flow;
    if (s_hit_valid && s_hit_switch) open_flow_reg <= s_hit_switch_flow;
    if (segment_start) left_flow_reg <= left_flow;
  end

  a_start_left_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      segment_start && segment_recent_reg && left_known_reg |-> entered_flow != left_flow_reg)
  else $error("segment start to flow %0h, which the start just before it left", entered_flow);

  // Stores the slices may still hold in the cycle of a start's lookup,
  // counted as if every start read and stored and both banks were one. The
  // store of the start three groups back comes in, and one leaves when no
  // lookup follows. A lookup finds the write buffer full at a count of two.
  logic [2:0] backlog_reg;
  logic [2:0] backlog_before_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog_reg        <= 3'd0;
      backlog_before_reg <= 3'd0;
    end else begin
      backlog_reg <= backlog_reg + {2'd0, segment_history_reg[1]} -
          {2'd0, backlog_reg != 3'd0 && !segment_start};
      backlog_before_reg <= backlog_reg;
    end
  end

  a_start_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) segment_start |-> backlog_reg <= 3'd1)
  else $error("segment start with %0d stores still waiting", backlog_reg);

  // The count of the cycle before bounds what each write buffer holds
  wire [2:0] slice_held = {2'd0, slice_entry0_valid} + {2'd0, slice_entry1_valid};
  wire [2:0] number_held = {2'd0, number_entry0_valid} + {2'd0, number_entry1_valid};

  a_slice_within_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) slice_held <= backlog_before_reg)
  else $error("score slice holds %0d stores, count %0d", slice_held, backlog_before_reg);

  a_number_within_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) number_held <= backlog_before_reg)
  else $error("request number slice holds %0d stores, count %0d", number_held, backlog_before_reg);

  a_first_group_starts :
  assert property (@(posedge clk) disable iff (!rst_n) s_hit_valid && !segment_open_reg |-> s_hit_start)
  else $error("first group after reset continues a segment");

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) s_hit_valid |-> !(s_hit_start && s_hit_switch))
  else $error("group with both start and switch");

  a_lanes_dense :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_hit_valid |-> (s_hit_lane_valid & (s_hit_lane_valid + 1'b1)) == '0)
  else $error("lane_valid not dense");

  a_marks_dense :
  assert property (@(posedge clk) disable iff (!rst_n) s_hit_valid |-> s_hit_mark_valid != 2'b10)
  else $error("marker valid bits not dense");

  a_mark_pos :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_hit_valid && s_hit_mark_valid[0] |-> pos0 <= LANES && (!after0 || s_hit_switch &&
      pos0 >= s_hit_switch_pos) && (after0 || !s_hit_switch || pos0 <= s_hit_switch_pos))
  else $error("marker 0 position outside its segment");

  a_marks_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_hit_valid && s_hit_mark_valid[1] |-> pos0 <= pos1 && pos1 <= LANES && after0 <= after1 &&
      (!after1 || s_hit_switch && pos1 >= s_hit_switch_pos))
  else $error("markers out of order");

  // A null lane (a Host key slot) is no token and gives no idf, so it adds
  // neither to the token count nor to the scores
  logic [LANES-1:0] lane_null;
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_null[lane] = s_hit_valid && s_hit_lane_valid[lane] &&
          s_hit_lane[lane*`TJW_HIT_W+`TJW_HIT_NULL];
    end
  end

  generate
    for (genvar lane = 0; lane < LANES; lane++) begin : g_null
      a_null_not_token :
      assert property (@(posedge clk) disable iff (!rst_n)
          lane_null[lane] |=> !count1_reg[lane] && idf1_reg[lane*8+:8] == 8'd0)
      else $error("null lane %0d counted as a token or scored", lane);
    end
  endgenerate

  c_null_lane :
  cover property (@(posedge clk) disable iff (!rst_n) lane_null != '0);

  // Score records
  a_sr_dense :
  assert property (@(posedge clk) disable iff (!rst_n) m_sr_valid != 2'b10)
  else $error("sr_valid not dense");

  a_sr_delay :
  assert property (@(posedge clk) disable iff (!rst_n) s_hit_valid |-> ##DELAY m_sr_valid == $past(
      s_hit_mark_valid, DELAY
  ))
  else $error("score records do not follow the markers by %0d cycles", DELAY);

  a_sr_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) m_sr_valid != 2'b00 |-> $past(
      s_hit_valid, DELAY
  ))
  else $error("score record without a marker");

  a_sr0_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_sr_valid[0] |-> !$isunknown(m_sr0))
  else $error("score record 0 unknown");

  a_sr1_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_sr_valid[1] |-> !$isunknown(m_sr1))
  else $error("score record 1 unknown");

  c_two_records :
  cover property (@(posedge clk) disable iff (!rst_n) m_sr_valid == 2'b11);

  c_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) m_sr_valid[0] && saturated0);

  // Judged records. A check record has END clear, and sends a verdict
  // exactly when it carries EARLY, which only a check sets.
  wire [`TJW_FLAG_W-1:0] flags[0:1];
  wire [1:0] skip;
  wire [1:0] ended;

  assign flags[0] = m_sr0[`TJW_SR_FLAGS(FLOW_ID_WIDTH)];
  assign flags[1] = m_sr1[`TJW_SR_FLAGS(FLOW_ID_WIDTH)];
  assign skip = {m_sr1[`TJW_SR_SKIP(FLOW_ID_WIDTH)], m_sr0[`TJW_SR_SKIP(FLOW_ID_WIDTH)]};
  assign ended = {m_sr1[`TJW_SR_END(FLOW_ID_WIDTH)], m_sr0[`TJW_SR_END(FLOW_ID_WIDTH)]};

  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_record
      a_early_is_check :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_sr_valid[slot] && flags[slot][`TJW_FLAG_EARLY] |-> !ended[slot] && !skip[slot])
      else $error("record %0d: EARLY on a request end or a skipped record", slot);

      a_check_skips :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_sr_valid[slot] && !ended[slot] |-> skip[slot] == !flags[slot][`TJW_FLAG_EARLY])
      else $error("record %0d: check sends a verdict without EARLY", slot);

      a_early_flags :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_sr_valid[slot] && flags[slot][`TJW_FLAG_EARLY] |-> flags[slot][5:0] == 6'd0)
      else $error("record %0d: early verdict with a flag that only an end sets", slot);
    end
  endgenerate

  // Exactly one verdict per request. We follow each context's open request
  // at the output, with the group's inits delayed to meet its records: a
  // start with init opens the context afresh before all of the group's
  // records, and a switch with init before the first record behind the
  // switch. A record behind the switch is the switched-to context's.
  localparam CONTEXTS = 1 << `TJW_CTX_W(FLOW_ID_WIDTH);

  logic [DELAY-1:0] group_valid_reg;
  logic [DELAY-1:0] start_init_reg;
  logic [DELAY-1:0] switch_init_reg;
  logic [`TJW_CTX_W(FLOW_ID_WIDTH)-1:0] ctx_reg[0:DELAY-1];
  logic [`TJW_CTX_W(FLOW_ID_WIDTH)-1:0] switch_ctx_reg[0:DELAY-1];
  logic [1:0] after_reg[0:DELAY-1];
  logic sent_reg[0:CONTEXTS-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_reg <= '0;
      start_init_reg  <= '0;
      switch_init_reg <= '0;
    end else begin
      group_valid_reg <= {group_valid_reg[DELAY-2:0], s_hit_valid};
      start_init_reg <= {start_init_reg[DELAY-2:0], s_hit_valid && s_hit_start && s_hit_init};
      switch_init_reg <= {
        switch_init_reg[DELAY-2:0], s_hit_valid && s_hit_switch && s_hit_switch_init
      };
    end
    ctx_reg[0] <= s_hit_ctx;
    switch_ctx_reg[0] <= s_hit_switch_ctx;
    after_reg[0] <= {after1, after0};
    for (int stage = 1; stage < DELAY; stage++) begin
      ctx_reg[stage] <= ctx_reg[stage-1];
      switch_ctx_reg[stage] <= switch_ctx_reg[stage-1];
      after_reg[stage] <= after_reg[stage-1];
    end
  end

  always @(posedge clk) begin
    logic switch_open;
    logic [`TJW_CTX_W(FLOW_ID_WIDTH)-1:0] ctx;
    if (!rst_n) begin
      for (int index = 0; index < CONTEXTS; index++) sent_reg[index] = 1'b0;
    end else if (group_valid_reg[DELAY-1]) begin
      switch_open = switch_init_reg[DELAY-1];
      if (start_init_reg[DELAY-1]) sent_reg[ctx_reg[DELAY-1]] = 1'b0;
      for (int number = 0; number < 2; number++) begin
        if (switch_open && after_reg[DELAY-1][number]) begin
          sent_reg[switch_ctx_reg[DELAY-1]] = 1'b0;
          switch_open = 1'b0;
        end
        if (m_sr_valid[number]) begin
          ctx = after_reg[DELAY-1][number] ? switch_ctx_reg[DELAY-1] : ctx_reg[DELAY-1];
          if (!skip[number]) begin
            a_one_verdict :
            assert (!sent_reg[ctx])
            else $error("context %0h: a second verdict for one request", ctx);
            sent_reg[ctx] = !ended[number];
          end else if (ended[number]) begin
            a_end_after_early :
            assert (sent_reg[ctx])
            else $error("context %0h: request end skipped without an early verdict", ctx);
            sent_reg[ctx] = 1'b0;
          end
        end
      end
      if (switch_open) sent_reg[switch_ctx_reg[DELAY-1]] = 1'b0;
    end
  end

endmodule

bind tjw_score tjw_score_checker #(
    .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
    .LANES        (LANES)
) u_score_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_hit_valid        (s_hit_valid),
    .s_hit_lane_valid   (s_hit_lane_valid),
    .s_hit_lane         (s_hit_lane),
    .s_hit_mark_valid   (s_hit_mark_valid),
    .s_hit_mark         (s_hit_mark),
    .s_hit_start        (s_hit_start),
    .s_hit_flow         (s_hit_flow),
    .s_hit_ctx          (s_hit_ctx),
    .s_hit_init         (s_hit_init),
    .s_hit_switch       (s_hit_switch),
    .s_hit_switch_pos   (s_hit_switch_pos),
    .s_hit_switch_flow  (s_hit_switch_flow),
    .s_hit_switch_ctx   (s_hit_switch_ctx),
    .s_hit_switch_init  (s_hit_switch_init),
    .m_sr_valid         (m_sr_valid),
    .m_sr0              (m_sr0),
    .m_sr1              (m_sr1),
    .lookup_valid       (lookup1_reg),
    .lookup_ready       (lookup_ready),
    .number_lookup_valid(number_lookup1_reg),
    .number_lookup_ready(number_lookup_ready),
    .slice_entry0_valid (u_slice.entry0_valid_reg),
    .slice_entry1_valid (u_slice.entry1_valid_reg),
    .number_entry0_valid(u_number_slice.entry0_valid_reg),
    .number_entry1_valid(u_number_slice.entry1_valid_reg),
    .count1_reg         (count1_reg),
    .idf1_reg           (idf1_reg)
);
