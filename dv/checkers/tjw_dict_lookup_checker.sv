// Assertions on the dictionary lookup: memory port use and the lane group delay

`include "tjw_defs.vh"

module tjw_dict_lookup_checker #(
    parameter LANES = 8,
    parameter RAMS  = 48
) (
    input logic clk,
    input logic rst_n,

    input logic                          s_grp_valid,
    input logic [             LANES-1:0] s_grp_lane_valid,
    input logic [`TJW_GROUP_MARKERS-1:0] s_grp_mark_valid,

    input logic                          m_hit_valid,
    input logic [             LANES-1:0] m_hit_lane_valid,
    input logic [  LANES*`TJW_HIT_W-1:0] m_hit_lane,
    input logic [`TJW_GROUP_MARKERS-1:0] m_hit_mark_valid,

    input logic [RAMS-1:0] ram_read,
    input logic [RAMS-1:0] ram_write
);

  localparam DELAY = 3;

  // Single-port memories
  a_no_read_write :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_read & ram_write) == '0)
  else $error("dictionary memory read and written in one cycle (%h)", $sampled(ram_read & ram_write));

  // Input group shape
  a_lanes_dense_in :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_grp_valid |-> (s_grp_lane_valid & (s_grp_lane_valid + 1'b1)) == '0)
  else $error("lane_valid not dense from lane 0");

  // Group delay
  a_group_delay :
  assert property (@(posedge clk) disable iff (!rst_n) s_grp_valid |-> ##DELAY m_hit_valid)
  else $error("lane group did not leave after %0d cycles", DELAY);

  a_group_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) m_hit_valid |-> $past(s_grp_valid, DELAY))
  else $error("lane group out without one in");

  a_lanes_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_grp_valid |-> ##DELAY m_hit_lane_valid == $past(
      s_grp_lane_valid, DELAY
  ) && m_hit_mark_valid == $past(
      s_grp_mark_valid, DELAY
  ))
  else $error("lane or marker valid bits changed in the lookup");

  // Hit records
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [`TJW_HIT_W-1:0] hit = m_hit_lane[lane*`TJW_HIT_W+:`TJW_HIT_W];

      a_idle_lane_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(m_hit_valid && m_hit_lane_valid[lane]) |-> hit == '0)
      else $error("lane %0d has a hit record without a token", lane);

      a_hit_known :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_hit_valid && m_hit_lane_valid[lane] |-> !$isunknown(
          hit
      ))
      else $error("lane %0d hit record unknown", lane);
    end
  endgenerate

  c_parity :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_hit_valid && m_hit_lane[`TJW_HIT_UNCORRECTABLE] != '0);

  c_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_hit_valid && m_hit_lane[`TJW_HIT_CORRECTED] != '0);

endmodule

bind tjw_dict_lookup tjw_dict_lookup_checker #(
    .LANES(LANES),
    .RAMS (LANES * 6)
) u_dict_lookup_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_grp_valid     (s_grp_valid),
    .s_grp_lane_valid(s_grp_lane_valid),
    .s_grp_mark_valid(s_grp_mark_valid),
    .m_hit_valid     (m_hit_valid),
    .m_hit_lane_valid(m_hit_lane_valid),
    .m_hit_lane      (m_hit_lane),
    .m_hit_mark_valid(m_hit_mark_valid),
    .ram_read        (ram_read),
    .ram_write       (ram_write)
);
