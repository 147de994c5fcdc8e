// Handshake and beat-format checks on the normalizer

`include "tjw_defs.vh"

module tjw_normalizer_checker #(
    parameter FLOW_ID_WIDTH = 12
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              s_byte_valid,
    input logic                              s_byte_ready,
    input logic [          `TJW_MARKERS-1:0] s_byte_mark_valid,
    input logic [`TJW_MARKERS*`TJW_MK_W-1:0] s_byte_mark,
    input logic                              s_byte_first,
    input logic                              s_byte_last,
    input logic                              m_norm_valid,
    input logic                              m_norm_ready,
    input logic [           `TJW_DATA_W-1:0] m_norm_data,
    input logic [       `TJW_BEAT_BYTES-1:0] m_norm_keep,
    input logic [          `TJW_MARKERS-1:0] m_norm_mark_valid,
    input logic [`TJW_MARKERS*`TJW_MK_W-1:0] m_norm_mark,
    input logic [         FLOW_ID_WIDTH-1:0] m_norm_flow,
    input logic                              m_norm_first,
    input logic                              m_norm_last,
    input logic                              m_norm_init,
    input logic                              m_norm_close
);

  localparam MARKERS = `TJW_MARKERS;
  localparam MK_W = `TJW_MK_W;
  localparam POS_W = `TJW_POS_W;
  localparam RING = 64;

  wire in_fire = s_byte_valid && s_byte_ready;
  wire out_fire = m_norm_valid && m_norm_ready;

  // Reset
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_byte_ready);

  a_ready_after_reset :
  assert property (@(posedge clk) $past(!rst_n) && rst_n |-> s_byte_ready);

  // The first edge of the simulation has no history for $past
  logic reset_edge_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_edge_seen <= 1'b1;

  a_valid_low_after_reset :
  assert property (@(posedge clk) $past(!rst_n) && reset_edge_seen |-> !m_norm_valid);

  // Output handshake
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_norm_valid && !m_norm_ready |=> m_norm_valid && $stable(
      m_norm_data
  ) && $stable(
      m_norm_keep
  ) && $stable(
      m_norm_mark_valid
  ) && $stable(
      m_norm_mark
  ) && $stable(
      m_norm_flow
  ) && $stable(
      {m_norm_first, m_norm_last, m_norm_init, m_norm_close}
  ));

  // Dense beats
  a_keep_thermometer :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_norm_valid |-> ((m_norm_keep & (m_norm_keep + 1'b1)) == '0));

  a_marks_dense :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_norm_valid |-> ((m_norm_mark_valid & (m_norm_mark_valid + 1'b1)) == '0));

  logic marks_ordered;
  always_comb begin
    marks_ordered = 1'b1;
    for (int m = 0; m < MARKERS; m++) begin
      if (m_norm_mark_valid[m]) begin
        if (m_norm_mark[m*MK_W+:POS_W] > $countones(m_norm_keep)) marks_ordered = 1'b0;
        if ((m > 0) && (m_norm_mark[m*MK_W+:POS_W] < m_norm_mark[(m-1)*MK_W+:POS_W])) begin
          marks_ordered = 1'b0;
        end
      end
    end
  end

  a_mark_positions :
  assert property (@(posedge clk) disable iff (!rst_n) m_norm_valid |-> marks_ordered);

  a_init_on_first :
  assert property (@(posedge clk) disable iff (!rst_n) m_norm_valid && m_norm_init |-> m_norm_first);

  a_close_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_norm_valid && m_norm_close |-> m_norm_last);

  // One first and one last per segment, one flow per segment
  logic                     out_open_reg;
  logic [FLOW_ID_WIDTH-1:0] out_flow_reg;
  logic                     in_open_reg;
  logic [             15:0] segments_in_reg;
  logic [             15:0] segments_out_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_open_reg     <= 1'b0;
      in_open_reg      <= 1'b0;
      segments_in_reg  <= '0;
      segments_out_reg <= '0;
    end else begin
      if (out_fire) begin
        out_open_reg <= !m_norm_last;
        if (m_norm_first) out_flow_reg <= m_norm_flow;
        if (m_norm_first) segments_out_reg <= segments_out_reg + 1'b1;
      end
      if (in_fire) begin
        in_open_reg <= !s_byte_last;
        if (s_byte_first) segments_in_reg <= segments_in_reg + 1'b1;
      end
    end
  end

  a_first_starts_segment :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> (m_norm_first == !out_open_reg));

  a_one_flow_per_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_fire && out_open_reg |-> (m_norm_flow == out_flow_reg));

  a_input_framing :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |-> (s_byte_first == !in_open_reg));

  a_segments_not_invented :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_fire && m_norm_first |-> (segments_out_reg < segments_in_reg));

  // Markers leave in the order they came, unchanged apart from the position
  a_input_marks_dense :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_byte_valid |-> ((s_byte_mark_valid & (s_byte_mark_valid + 1'b1)) == '0));

  logic [MK_W-POS_W-1:0] ring        [RING];
  logic [           6:0] ring_wr_reg;
  logic [           6:0] ring_rd_reg;
  logic                  marks_match;
  logic [           6:0] wr_next;
  logic [           6:0] rd_next;

  always_comb begin
    marks_match = 1'b1;
    rd_next = ring_rd_reg;
    for (int m = 0; m < MARKERS; m++) begin
      if (out_fire && m_norm_mark_valid[m]) begin
        if (rd_next == ring_wr_reg) marks_match = 1'b0;
        else if (ring[rd_next[5:0]] != m_norm_mark[m*MK_W+POS_W+:MK_W-POS_W]) marks_match = 1'b0;
        rd_next = rd_next + 1'b1;
      end
    end
  end

  always_comb begin
    wr_next = ring_wr_reg;
    for (int m = 0; m < MARKERS; m++) begin
      if (in_fire && s_byte_mark_valid[m]) wr_next = wr_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < MARKERS; m++) begin
      if (in_fire && s_byte_mark_valid[m]) begin
        ring[6'(ring_wr_reg+7'(m))] <= s_byte_mark[m*MK_W+POS_W+:MK_W-POS_W];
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

  // Progress
  c_two_segments_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) out_fire && m_norm_last ##1 out_fire && m_norm_first);

endmodule

bind tjw_normalizer tjw_normalizer_checker #(
    .FLOW_ID_WIDTH(FLOW_ID_WIDTH)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_byte_valid     (s_byte_valid),
    .s_byte_ready     (s_byte_ready),
    .s_byte_mark_valid(s_byte_mark_valid),
    .s_byte_mark      (s_byte_mark),
    .s_byte_first     (s_byte_first),
    .s_byte_last      (s_byte_last),
    .m_norm_valid     (m_norm_valid),
    .m_norm_ready     (m_norm_ready),
    .m_norm_data      (m_norm_data),
    .m_norm_keep      (m_norm_keep),
    .m_norm_mark_valid(m_norm_mark_valid),
    .m_norm_mark      (m_norm_mark),
    .m_norm_flow      (m_norm_flow),
    .m_norm_first     (m_norm_first),
    .m_norm_last      (m_norm_last),
    .m_norm_init      (m_norm_init),
    .m_norm_close     (m_norm_close)
);
