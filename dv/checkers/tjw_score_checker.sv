// Assertions on the scoring unit: lane group rules, slice port and score records

`include "tjw_defs.vh"

module tjw_score_checker #(
    parameter FLOW_ID_WIDTH = 12,
    parameter LANES         = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                                    s_hit_valid,
    input logic [                       LANES-1:0] s_hit_lane_valid,
    input logic [          `TJW_GROUP_MARKERS-1:0] s_hit_mark_valid,
    // Only marker positions are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`TJW_GROUP_MARKERS*`TJW_MK_W-1:0] s_hit_mark,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                    s_hit_start,
    input logic                                    s_hit_switch,
    input logic [             `TJW_LANE_POS_W-1:0] s_hit_switch_pos,

    input logic [                         1:0] m_sr_valid,
    input logic [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] m_sr0,
    input logic [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] m_sr1,

    input logic lookup_valid,
    input logic lookup_ready
);

  localparam DELAY = 4;
  localparam POS_W = `TJW_LANE_POS_W;

  wire segment_start = s_hit_valid && (s_hit_start || s_hit_switch);
  wire [POS_W-1:0] pos0 = s_hit_mark[POS_W-1:0];
  wire [POS_W-1:0] pos1 = s_hit_mark[`TJW_MK_W+:POS_W];
  wire after0 = s_hit_mark[`TJW_MK_AFTER_SWITCH];
  wire after1 = s_hit_mark[`TJW_MK_W+`TJW_MK_AFTER_SWITCH];
  wire saturated0 = m_sr0[`TJW_SR_IMAGE(FLOW_ID_WIDTH)+1+`TJW_FLAG_SATURATED];

  // The slice must never hold us up
  a_lookup_ready :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_ready)
  else $error("score slice lookup_ready low");

  c_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_valid);

  // Lane group rules that the unit relies on
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) segment_start |=> !segment_start)
  else $error("segment starts less than two cycles apart");

  // Reset closes every segment, so the first group after it must start one
  logic segment_open_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      segment_open_reg <= 1'b0;
    end else if (s_hit_valid && s_hit_start) begin
      segment_open_reg <= 1'b1;
    end
  end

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

endmodule

bind tjw_score tjw_score_checker #(
    .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
    .LANES        (LANES)
) u_score_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_hit_valid     (s_hit_valid),
    .s_hit_lane_valid(s_hit_lane_valid),
    .s_hit_mark_valid(s_hit_mark_valid),
    .s_hit_mark      (s_hit_mark),
    .s_hit_start     (s_hit_start),
    .s_hit_switch    (s_hit_switch),
    .s_hit_switch_pos(s_hit_switch_pos),
    .m_sr_valid      (m_sr_valid),
    .m_sr0           (m_sr0),
    .m_sr1           (m_sr1),
    .lookup_valid    (lookup1_reg),
    .lookup_ready    (lookup_ready)
);
