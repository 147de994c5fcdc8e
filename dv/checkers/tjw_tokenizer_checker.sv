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
  localparam RING = 64;

  wire in_fire = s_norm_valid && s_norm_ready;
  wire out_fire = m_tok_valid && m_tok_ready;

  // Reset
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_norm_ready);

  a_ready_after_reset :
  assert property (@(posedge clk) $past(!rst_n) && rst_n |-> s_norm_ready);

  a_valid_low_after_reset :
  assert property (@(posedge clk) $past(!rst_n) |-> !m_tok_valid);

  // Output handshake
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tok_valid && !m_tok_ready |=> m_tok_valid && $stable(
      m_tok_data
  ) && $stable(
      m_tok_keep
  ) && $stable(
      m_tok_member
  ) && $stable(
      m_tok_start
  ) && $stable(
      m_tok_end_valid
  ) && $stable(
      m_tok_end
  ) && $stable(
      m_tok_mark_valid
  ) && $stable(
      m_tok_mark
  ) && $stable(
      m_tok_flow
  ) && $stable(
      {m_tok_first, m_tok_last, m_tok_init, m_tok_close}
  ));

  // Beat format
  a_keep_thermometer :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tok_valid |-> ((m_tok_keep & (m_tok_keep + 1'b1)) == '0));

  a_start_in_member :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tok_valid |-> ((m_tok_start & ~m_tok_member) == '0) && ((m_tok_member & ~m_tok_keep) == '0));

  a_ends_dense :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tok_valid |-> ((m_tok_end_valid & (m_tok_end_valid + 1'b1)) == '0));

  a_marks_dense :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tok_valid |-> ((m_tok_mark_valid & (m_tok_mark_valid + 1'b1)) == '0));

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

  a_init_on_first :
  assert property (@(posedge clk) disable iff (!rst_n) m_tok_valid && m_tok_init |-> m_tok_first);

  a_close_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_tok_valid && m_tok_close |-> m_tok_last);

  // One first and one last per segment, one flow per segment
  logic                     out_open_reg;
  logic [FLOW_ID_WIDTH-1:0] out_flow_reg;
  logic [             15:0] segments_in_reg;
  logic [             15:0] segments_out_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_open_reg     <= 1'b0;
      segments_in_reg  <= '0;
      segments_out_reg <= '0;
    end else begin
      if (out_fire) begin
        out_open_reg <= !m_tok_last;
        if (m_tok_first) out_flow_reg <= m_tok_flow;
        if (m_tok_first) segments_out_reg <= segments_out_reg + 1'b1;
      end
      if (in_fire && s_norm_first) segments_in_reg <= segments_in_reg + 1'b1;
    end
  end

  a_first_starts_segment :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> (m_tok_first == !out_open_reg));

  a_one_flow_per_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_fire && out_open_reg |-> (m_tok_flow == out_flow_reg));

  a_segments_not_invented :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_fire && m_tok_first |-> (segments_out_reg < segments_in_reg));

  // Markers leave in the order they came, unchanged apart from the position
  logic [MK_W-POS_W-1:0] ring        [RING];
  logic [           6:0] ring_wr_reg;
  logic [           6:0] ring_rd_reg;
  logic [           6:0] wr_next;
  logic [           6:0] rd_next;
  logic                  marks_match;

  always_comb begin
    marks_match = 1'b1;
    rd_next = ring_rd_reg;
    for (int m = 0; m < MARKERS; m++) begin
      if (out_fire && m_tok_mark_valid[m]) begin
        if (rd_next == ring_wr_reg) marks_match = 1'b0;
        else if (ring[rd_next[5:0]] != m_tok_mark[m*MK_W+POS_W+:MK_W-POS_W]) marks_match = 1'b0;
        rd_next = rd_next + 1'b1;
      end
    end
    wr_next = ring_wr_reg;
    for (int m = 0; m < MARKERS; m++) begin
      if (in_fire && s_norm_mark_valid[m]) wr_next = wr_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < MARKERS; m++) begin
      if (in_fire && s_norm_mark_valid[m]) begin
        ring[6'(ring_wr_reg+7'(m))] <= s_norm_mark[m*MK_W+POS_W+:MK_W-POS_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_wr_reg <= '0;
      ring_rd_reg <= '0;
    end else begin
      ring_wr_reg <= wr_next;
      ring_rd_reg <= rd_next;
    end
  end

  a_marker_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> marks_match);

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
