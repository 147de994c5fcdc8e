// Cover points on the lane scheduler's groups and credits

`include "tjw_defs.vh"

module tjw_lane_sched_cover #(
    parameter  FLOW_ID_WIDTH   = 12,
    parameter  DICT_ADDR_WIDTH = 11,
    parameter  LANES           = 8,
    localparam TR_W            = `TJW_TR_W(DICT_ADDR_WIDTH)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    s_rec_valid,
    input logic                                    s_rec_ready,
    input logic                                    m_grp_valid,
    input logic [                       LANES-1:0] m_grp_lane_valid,
    input logic [                  LANES*TR_W-1:0] m_grp_lane,
    input logic [          `TJW_GROUP_MARKERS-1:0] m_grp_mark_valid,
    input logic [`TJW_GROUP_MARKERS*`TJW_MK_W-1:0] m_grp_mark,
    input logic                                    m_grp_switch,
    input logic [             `TJW_LANE_POS_W-1:0] m_grp_switch_pos,
    input logic [        `TJW_CREDIT_RETURN_W-1:0] credit_return,
    input logic                                    scrub_hold,
    input logic                                    m_grp_start,
    input logic                                    queue_head_valid,
    input logic                                    queue_head_segment,
    input logic                                    queue_head_left,
    input logic                                    segment_recent_reg,
    input logic [                             1:0] backlog_reg,
    input logic [               `TJW_CREDIT_W-1:0] credit_reg
);

  // Credits left, from the markers issued and the credits returned
  logic [`TJW_CREDIT_W-1:0] credits_reg;
  wire [1:0] spent = m_grp_valid ? 2'($countones(m_grp_mark_valid)) : 2'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_reg <= `TJW_CREDIT_W'(`TJW_CREDITS);
    end else begin
      credits_reg <= credits_reg - `TJW_CREDIT_W'(spent) + `TJW_CREDIT_W'(credit_return);
    end
  end

  wire [`TJW_LANE_POS_W-1:0] lanes = `TJW_LANE_POS_W'($countones(m_grp_lane_valid));
  wire marker_after_switch = m_grp_mark_valid[0] && m_grp_mark[`TJW_MK_AFTER_SWITCH] ||
      m_grp_mark_valid[1] && m_grp_mark[`TJW_MK_W+`TJW_MK_AFTER_SWITCH];

  // Groups with bigram lanes
  localparam BIGRAM_BIT = `TJW_TR_BIGRAM(DICT_ADDR_WIDTH);

  logic [LANES-1:0] lane_bigram;
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_bigram[lane] = m_grp_lane_valid[lane] && m_grp_lane[lane*TR_W+BIGRAM_BIT];
    end
  end
  // Null key lanes, and whether one sits ahead of the first marker
  localparam NULL_BIT = `TJW_TR_NULL(DICT_ADDR_WIDTH);

  logic [LANES-1:0] lane_null;
  logic null_before_mark;
  always_comb begin
    null_before_mark = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_null[lane] = m_grp_lane_valid[lane] && m_grp_lane[lane*TR_W+NULL_BIT];
      if (lane_null[lane] && m_grp_mark_valid[0] && m_grp_mark[`TJW_LANE_POS_W-1:0] > lane) begin
        null_before_mark = 1'b1;
      end
    end
  end

  wire [LANES-1:0] lane_token = m_grp_lane_valid & ~lane_bigram & ~lane_null;

  c_group_with_null :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_grp_valid && lane_null != 0 && lane_token != 0 && lane_bigram != 0);

  c_null_before_marker :
  cover property (@(posedge clk) disable iff (!rst_n) m_grp_valid && null_before_mark);

  c_group_with_bigram :
  cover property (@(posedge clk) disable iff (!rst_n) m_grp_valid && lane_bigram != 0 && lane_token != 0);

  // A bigram in lane 0 whose token left in the group before
  c_bigram_first_lane :
  cover property (@(posedge clk) disable iff (!rst_n) m_grp_valid && lane_bigram[0]);

  c_switch_inside_group :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_grp_valid && m_grp_switch && m_grp_switch_pos != 0 && m_grp_switch_pos < lanes);

  c_switch_with_markers_both_sides :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_grp_valid && m_grp_switch && m_grp_mark_valid[1] && !m_grp_mark[`TJW_MK_AFTER_SWITCH] &&
      m_grp_mark[`TJW_MK_W+`TJW_MK_AFTER_SWITCH]);

  c_marker_after_switch :
  cover property (@(posedge clk) disable iff (!rst_n) m_grp_valid && marker_after_switch);

  wire [1:0] checks = 2'(m_grp_mark_valid[0] && m_grp_mark[`TJW_MK_CHECK]) +
      2'(m_grp_mark_valid[1] && m_grp_mark[`TJW_MK_W+`TJW_MK_CHECK]);

  c_check_in_group :
  cover property (@(posedge clk) disable iff (!rst_n) m_grp_valid && checks != 0);

  c_check_and_request_end_in_group :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_grp_valid && m_grp_mark_valid[1] && checks == 2'd1);

  c_check_then_request_end_across_switch :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_grp_valid && m_grp_switch && m_grp_mark_valid[1] && m_grp_mark[`TJW_MK_CHECK] &&
      !m_grp_mark[`TJW_MK_AFTER_SWITCH] && !m_grp_mark[`TJW_MK_W+`TJW_MK_CHECK] &&
      m_grp_mark[`TJW_MK_W+`TJW_MK_AFTER_SWITCH]);

  // Two and three credits returned in one cycle
  c_two_credits_returned :
  cover property (@(posedge clk) disable iff (!rst_n) credit_return == 2'd2);

  c_three_credits_returned :
  cover property (@(posedge clk) disable iff (!rst_n) credit_return == 2'd3);

  c_credits_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) credits_reg == 0);

  c_credits_exhausted_with_input :
  cover property (@(posedge clk) disable iff (!rst_n)
      credits_reg < `TJW_GROUP_MARKERS && s_rec_valid && !s_rec_ready);

  // Segment start spacing. A segment at the queue head is held while two
  // stores wait in the backlog count, or right after a start that left its
  // flow.
  wire group_segment = m_grp_valid && (m_grp_start || m_grp_switch);
  wire head_start = queue_head_valid && queue_head_segment;
  wire held_by_backlog = head_start && backlog_reg[1];
  wire held_by_left_flow = head_start && segment_recent_reg && queue_head_left;

  c_segment_starts_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) group_segment ##1 group_segment);

  c_five_segment_starts_in_a_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      group_segment ##1 group_segment ##1 group_segment ##1 group_segment ##1 group_segment);

  c_start_held_by_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) !scrub_hold && held_by_backlog);

  c_start_held_by_left_flow :
  cover property (@(posedge clk) disable iff (!rst_n)
      !scrub_hold && held_by_left_flow && !held_by_backlog);

  // Hold in a cycle that would have cut a group
  c_scrub_hold_group_ready :
  cover property (@(posedge clk) disable iff (!rst_n)
      scrub_hold && queue_head_valid && !held_by_backlog && !held_by_left_flow &&
      credit_reg >= `TJW_GROUP_MARKERS);

endmodule

bind tjw_lane_sched tjw_lane_sched_cover #(
    .FLOW_ID_WIDTH  (FLOW_ID_WIDTH),
    .DICT_ADDR_WIDTH(DICT_ADDR_WIDTH),
    .LANES          (LANES)
) u_lane_sched_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_rec_valid       (s_rec_valid),
    .s_rec_ready       (s_rec_ready),
    .m_grp_valid       (m_grp_valid),
    .m_grp_lane_valid  (m_grp_lane_valid),
    .m_grp_lane        (m_grp_lane),
    .m_grp_mark_valid  (m_grp_mark_valid),
    .m_grp_mark        (m_grp_mark),
    .m_grp_switch      (m_grp_switch),
    .m_grp_switch_pos  (m_grp_switch_pos),
    .credit_return     (credit_return),
    .scrub_hold        (scrub_hold),
    .m_grp_start       (m_grp_start),
    .queue_head_valid  (count_above_reg[0]),
    .queue_head_segment(window_segment_reg[0]),
    .queue_head_left   (window_left_reg[0]),
    .segment_recent_reg(segment_recent_reg),
    .backlog_reg       (backlog_reg),
    .credit_reg        (credit_reg)
);
