// Cover points on the decision unit's skipped records, credits and releases

`include "tjw_defs.vh"

module tjw_decision_cover #(
    parameter FLOW_ID_WIDTH = 12
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [                         1:0] s_sr_valid,
    input logic [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] s_sr0,
    input logic [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] s_sr1,
    input logic [    `TJW_CREDIT_RETURN_W-1:0] credit_return,
    input logic [           `TJW_RELEASES-1:0] img_release,
    input logic [                         1:0] ev_early_ended,
    input logic                                fall_through
);

  wire [`TJW_FLAG_W-1:0] flags0 = s_sr0[`TJW_SR_FLAGS(FLOW_ID_WIDTH)];
  wire [`TJW_FLAG_W-1:0] flags1 = s_sr1[`TJW_SR_FLAGS(FLOW_ID_WIDTH)];
  wire [1:0] skip = s_sr_valid & {s_sr1[
  `TJW_SR_SKIP(FLOW_ID_WIDTH)
  ], s_sr0[
  `TJW_SR_SKIP(FLOW_ID_WIDTH)
  ]};
  wire [1:0] skip_end = skip & {s_sr1[
  `TJW_SR_END(FLOW_ID_WIDTH)
  ], s_sr0[
  `TJW_SR_END(FLOW_ID_WIDTH)
  ]};

  // Ends after an early verdict, by the way the request ended
  c_skipped_end_truncated :
  cover property (@(posedge clk) disable iff (!rst_n)
      skip_end[0] && flags0[`TJW_FLAG_TRUNCATED] || skip_end[1] && flags1[`TJW_FLAG_TRUNCATED]);

  c_skipped_end_aborted :
  cover property (@(posedge clk) disable iff (!rst_n)
      skip_end[0] && flags0[`TJW_FLAG_ABORTED] || skip_end[1] && flags1[`TJW_FLAG_ABORTED]);

  c_skipped_end_expired :
  cover property (@(posedge clk) disable iff (!rst_n)
      skip_end[0] && flags0[`TJW_FLAG_EXPIRED] || skip_end[1] && flags1[`TJW_FLAG_EXPIRED]);

  c_skipped_end_malformed_line :
  cover property (@(posedge clk) disable iff (!rst_n)
      skip_end[0] && flags0[`TJW_FLAG_MALFORMED_LINE] ||
      skip_end[1] && flags1[`TJW_FLAG_MALFORMED_LINE]);

  c_skipped_end_plain :
  cover property (@(posedge clk) disable iff (!rst_n)
      skip_end[0] && flags0[5:0] == 6'd0 || skip_end[1] && flags1[5:0] == 6'd0);

  // Skipped records beside verdicts
  c_two_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) skip == 2'b11);

  c_skip_then_fall_through :
  cover property (@(posedge clk) disable iff (!rst_n) skip == 2'b01 && s_sr_valid[1] && fall_through);

  c_three_credits :
  cover property (@(posedge clk) disable iff (!rst_n) credit_return == 2'd3);

  c_three_releases :
  cover property (@(posedge clk) disable iff (!rst_n) img_release == 3'b111);

  c_two_early_ended :
  cover property (@(posedge clk) disable iff (!rst_n) ev_early_ended == 2'd2);

endmodule

bind tjw_decision tjw_decision_cover #(
    .FLOW_ID_WIDTH(FLOW_ID_WIDTH)
) u_decision_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_sr_valid    (s_sr_valid),
    .s_sr0         (s_sr0),
    .s_sr1         (s_sr1),
    .credit_return (credit_return),
    .img_release   (img_release),
    .ev_early_ended(ev_early_ended),
    .fall_through  (fall_through)
);
