// Cover points on the verdict port and the payload port of the top

`include "tjw_defs.vh"

module tjw_waf_cover #(
    parameter FLOW_ID_WIDTH = 12
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_axis_seg_tvalid,
    input logic                      s_axis_seg_tready,
    input logic                      m_axis_verdict_tvalid,
    input logic                      m_axis_verdict_tready,
    input logic [`TJW_VERDICT_W-1:0] m_axis_verdict_tdata
);

  wire verdict_fire = m_axis_verdict_tvalid && m_axis_verdict_tready;
  wire [`TJW_FLAG_W-1:0] flags = m_axis_verdict_tdata[`TJW_VD_FLAGS];
  wire [2:0] class_won = m_axis_verdict_tdata[`TJW_VD_CLASS];
  wire attack = m_axis_verdict_tdata[`TJW_VD_ATTACK];
  wire [`TJW_VH_W-1:0] vh = m_axis_verdict_tdata[`TJW_VD_VH];

  covergroup cg_attack_class @(posedge clk);
    cp_class: coverpoint class_won iff (rst_n && verdict_fire && attack) {
      bins xss = {1};
      bins sql_injection = {2};
      bins ldap_injection = {3};
      bins xpath_injection = {4};
      bins path_traversal = {5};
      bins command_execution = {6};
      bins ssi = {7};
    }
  endgroup

  cg_attack_class attack_class = new();

  // Verdict flags
  c_flag_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_fire && flags[`TJW_FLAG_TRUNCATED]);

  c_flag_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_fire && flags[`TJW_FLAG_ABORTED]);

  c_flag_expired :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_fire && flags[`TJW_FLAG_EXPIRED]);

  c_flag_malformed_line :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_fire && flags[`TJW_FLAG_MALFORMED_LINE]);

  c_flag_malformed_chunk :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_fire && flags[`TJW_FLAG_MALFORMED_CHUNK]);

  c_flag_malformed_length :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_fire && flags[`TJW_FLAG_MALFORMED_LENGTH]);

  c_flag_dict_error :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_fire && flags[`TJW_FLAG_DICT_ERROR]);

  c_flag_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_fire && flags[`TJW_FLAG_SATURATED]);

  c_flag_no_dict :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_fire && flags[`TJW_FLAG_NO_DICT]);

  c_flag_early :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_fire && flags[`TJW_FLAG_EARLY]);

  c_flag_early_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_fire && flags[`TJW_FLAG_EARLY] && flags[`TJW_FLAG_SATURATED]);

  c_flag_vhost_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_fire && flags[`TJW_FLAG_VHOST_MISMATCH]);

  c_flag_host_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_fire && flags[`TJW_FLAG_HOST_DUPLICATE]);

  c_flag_vhost_absent :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_fire && flags[`TJW_FLAG_VHOST_ABSENT]);

  c_flag_early_host_seen :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_fire && flags[`TJW_FLAG_EARLY] && vh[`TJW_VH_SEEN]);

  // Host keys and vhosts
  c_host_matched :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_fire && vh[`TJW_VH_MATCH]);

  c_host_unmatched :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_fire && vh[`TJW_VH_SEEN] && !vh[`TJW_VH_MATCH]);

  c_vhost_fifteen :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_fire && vh[`TJW_VH_USED] == 4'd15);

  c_verdict_valid_class :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_fire && !attack && class_won == 0);

  // Backpressure
  c_verdict_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_verdict_tvalid && !m_axis_verdict_tready);

  c_backpressure_reaches_input :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_verdict_tvalid && !m_axis_verdict_tready && s_axis_seg_tvalid && !s_axis_seg_tready);

  c_beat_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n && s_axis_seg_tvalid && s_axis_seg_tready);

endmodule

bind tjw_waf tjw_waf_cover #(
    .FLOW_ID_WIDTH(FLOW_ID_WIDTH)
) u_waf_cover (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axis_seg_tvalid    (s_axis_seg_tvalid),
    .s_axis_seg_tready    (s_axis_seg_tready),
    .m_axis_verdict_tvalid(m_axis_verdict_tvalid),
    .m_axis_verdict_tready(m_axis_verdict_tready),
    .m_axis_verdict_tdata (m_axis_verdict_tdata)
);
