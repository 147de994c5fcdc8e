// Handshake and token-beat checks on the tokenizer

`include "tjw_defs.vh"

module tjw_tokenizer_checker #(
    parameter FLOW_ID_WIDTH = 12
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 s_norm_valid,
    input logic                                 s_norm_ready,
    input logic [             `TJW_MARKERS-1:0] s_norm_mark_valid,
    input logic [   `TJW_MARKERS*`TJW_MK_W-1:0] s_norm_mark,
    input logic                                 s_norm_first,
    input logic                                 m_tok_valid,
    input logic                                 m_tok_ready,
    input logic [              `TJW_DATA_W-1:0] m_tok_data,
    input logic [          `TJW_BEAT_BYTES-1:0] m_tok_keep,
    input logic [          `TJW_BEAT_BYTES-1:0] m_tok_member,
    input logic [          `TJW_BEAT_BYTES-1:0] m_tok_start,
    input logic [          `TJW_TOKEN_ENDS-1:0] m_tok_end_valid,
    input logic [`TJW_TOKEN_ENDS*`TJW_TE_W-1:0] m_tok_end,
    input logic [             `TJW_MARKERS-1:0] m_tok_mark_valid,
    input logic [   `TJW_MARKERS*`TJW_MK_W-1:0] m_tok_mark,
    input logic [            FLOW_ID_WIDTH-1:0] m_tok_flow,
    input logic                                 m_tok_first,
    input logic                                 m_tok_last,
    input logic                                 m_tok_init,
    input logic                                 m_tok_close
);

  localparam MARKERS = `TJW_MARKERS;
  localparam MK_W = `TJW_MK_W;
  localparam POS_W = `TJW_POS_W;
  localparam SLOTS = `TJW_TOKEN_ENDS;
  localparam TE_W = `TJW_TE_W;

  wire out_fire = m_tok_valid && m_tok_ready;

  tjw_stream_checker #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .KEEP_W       (`TJW_BEAT_BYTES),
      .PAYLOAD_W    (`TJW_DATA_W + 3 * `TJW_BEAT_BYTES + SLOTS * (TE_W + 1))
  ) u_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_norm_valid),
      .s_ready     (s_norm_ready),
      .s_mark_valid(s_norm_mark_valid),
      .s_mark      (s_norm_mark),
      .s_first     (s_norm_first),
      .m_valid     (m_tok_valid),
      .m_ready     (m_tok_ready),
      .m_payload   ({m_tok_data, m_tok_member, m_tok_start, m_tok_end_valid, m_tok_end}),
      .m_keep      (m_tok_keep),
      .m_mark_valid(m_tok_mark_valid),
      .m_mark      (m_tok_mark),
      .m_flow      (m_tok_flow),
      .m_first     (m_tok_first),
      .m_last      (m_tok_last),
      .m_init      (m_tok_init),
      .m_close     (m_tok_close)
  );

  // Written forward from a sampled reset cycle, so the first clock edge,
  // which still sees the random start state, is never judged.
  a_valid_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_tok_valid);

  // Token starts and ends
  a_start_in_member :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tok_valid |-> ((m_tok_start & ~m_tok_member) == '0) && ((m_tok_member & ~m_tok_keep) == '0));

  a_ends_dense :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tok_valid |-> ((m_tok_end_valid & (m_tok_end_valid + 1'b1)) == '0));

  logic ends_ordered;
  logic marks_ordered;
  always_comb begin
    ends_ordered = 1'b1;
    for (int j = 0; j < SLOTS; j++) begin
      if (m_tok_end_valid[j]) begin
        if (m_tok_end[j*TE_W+:POS_W] > $countones(m_tok_keep)) ends_ordered = 1'b0;
        if ((j > 0) && (m_tok_end[j*TE_W+:POS_W] < m_tok_end[(j-1)*TE_W+:POS_W])) begin
          ends_ordered = 1'b0;
        end
      end
    end
    marks_ordered = 1'b1;
    for (int m = 0; m < MARKERS; m++) begin
      if (m_tok_mark_valid[m]) begin
        if (m_tok_mark[m*MK_W+:POS_W] > $countones(m_tok_end_valid)) marks_ordered = 1'b0;
        if ((m > 0) && (m_tok_mark[m*MK_W+:POS_W] < m_tok_mark[(m-1)*MK_W+:POS_W])) begin
          marks_ordered = 1'b0;
        end
      end
    end
  end

  a_end_positions :
  assert property (@(posedge clk) disable iff (!rst_n) m_tok_valid |-> ends_ordered);

  a_mark_positions :
  assert property (@(posedge clk) disable iff (!rst_n) m_tok_valid |-> marks_ordered);

  // Slow path seen
  c_split_beat :
  cover property (@(posedge clk) disable iff (!rst_n) out_fire && !m_tok_last ##1 out_fire && !m_tok_first
      && ($countones(
      m_tok_end_valid
  ) > 0));

endmodule

bind tjw_tokenizer tjw_tokenizer_checker #(
    .FLOW_ID_WIDTH(FLOW_ID_WIDTH)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_norm_valid     (s_norm_valid),
    .s_norm_ready     (s_norm_ready),
    .s_norm_mark_valid(s_norm_mark_valid),
    .s_norm_mark      (s_norm_mark),
    .s_norm_first     (s_norm_first),
    .m_tok_valid      (m_tok_valid),
    .m_tok_ready      (m_tok_ready),
    .m_tok_data       (m_tok_data),
    .m_tok_keep       (m_tok_keep),
    .m_tok_member     (m_tok_member),
    .m_tok_start      (m_tok_start),
    .m_tok_end_valid  (m_tok_end_valid),
    .m_tok_end        (m_tok_end),
    .m_tok_mark_valid (m_tok_mark_valid),
    .m_tok_mark       (m_tok_mark),
    .m_tok_flow       (m_tok_flow),
    .m_tok_first      (m_tok_first),
    .m_tok_last       (m_tok_last),
    .m_tok_init       (m_tok_init),
    .m_tok_close      (m_tok_close)
);
