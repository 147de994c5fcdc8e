// Cover points on the scoring unit's score records

`include "tjw_defs.vh"

module tjw_score_cover #(
    parameter FLOW_ID_WIDTH = 12
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                s_hit_valid,
    input logic                                s_hit_start,
    input logic                                s_hit_switch,
    input logic [                         1:0] m_sr_valid,
    input logic [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] m_sr0,
    input logic [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] m_sr1
);

  wire [`TJW_FLAG_W-1:0] flags0 = m_sr0[`TJW_SR_FLAGS(FLOW_ID_WIDTH)];
  wire [`TJW_FLAG_W-1:0] flags1 = m_sr1[`TJW_SR_FLAGS(FLOW_ID_WIDTH)];

  c_two_score_records :
  cover property (@(posedge clk) disable iff (!rst_n) m_sr_valid == 2'b11);

  c_two_records_two_flows :
  cover property (@(posedge clk) disable iff (!rst_n) m_sr_valid == 2'b11 && m_sr0[
  `TJW_SR_FLOW(FLOW_ID_WIDTH)
  ] != m_sr1[
  `TJW_SR_FLOW(FLOW_ID_WIDTH)
  ]);

  c_record_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_sr_valid[0] && flags0[`TJW_FLAG_SATURATED] || m_sr_valid[1] && flags1[`TJW_FLAG_SATURATED]);

  c_segment_start_spacing :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_hit_valid && (s_hit_start || s_hit_switch) ##2 s_hit_valid && (s_hit_start || s_hit_switch));

endmodule

bind tjw_score tjw_score_cover #(
    .FLOW_ID_WIDTH(FLOW_ID_WIDTH)
) u_score_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_hit_valid (s_hit_valid),
    .s_hit_start (s_hit_start),
    .s_hit_switch(s_hit_switch),
    .m_sr_valid  (m_sr_valid),
    .m_sr0       (m_sr0),
    .m_sr1       (m_sr1)
);
