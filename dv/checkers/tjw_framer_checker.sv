// Assertions on the framer's byte beats

`include "tjw_defs.vh"

module tjw_framer_checker #(
    parameter FLOW_ID_WIDTH = 12
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire                                  s_seg_ready,
    input wire                                  m_byte_valid,
    input wire                                  m_byte_ready,
    input wire [               `TJW_DATA_W-1:0] m_byte_data,
    input wire [           `TJW_BEAT_BYTES-1:0] m_byte_keep,
    input wire [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] m_byte_section,
    input wire [           `TJW_BEAT_BYTES-1:0] m_byte_plus,
    input wire [           `TJW_BEAT_BYTES-1:0] m_byte_image,
    input wire [           `TJW_BEAT_BYTES-1:0] m_byte_no_dict,
    input wire [              `TJW_MARKERS-1:0] m_byte_mark_valid,
    input wire [    `TJW_MARKERS*`TJW_MK_W-1:0] m_byte_mark,
    input wire [             FLOW_ID_WIDTH-1:0] m_byte_flow,
    input wire                                  m_byte_first,
    input wire                                  m_byte_last,
    input wire                                  m_byte_init,
    input wire                                  m_byte_close
);

  wire out_fire = m_byte_valid && m_byte_ready;

  // Segment tracking on the output
  reg  segment_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      segment_open_reg <= 1'b0;
    end else if (out_fire) begin
      segment_open_reg <= !m_byte_last;
    end
  end

  // Reset and handshake
  property p_ready_low_in_reset;
    @(posedge clk) !rst_n |-> !s_seg_ready;
  endproperty
  a_ready_low_in_reset :
  assert property (p_ready_low_in_reset);

  // The output register clears at the first reset edge, so check from the
  // edge after it. The flag covers the first edge of the simulation, where
  // $past has no history.
  logic reset_edge_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_edge_seen <= 1'b1;

  property p_valid_low_in_reset;
    @(posedge clk) !rst_n && !$past(
        rst_n
    ) && reset_edge_seen |-> !m_byte_valid;
  endproperty
  a_valid_low_in_reset :
  assert property (p_valid_low_in_reset);

  property p_output_held;
    @(posedge clk) disable iff (!rst_n) m_byte_valid && !m_byte_ready |=> m_byte_valid && $stable(
        {
          m_byte_data,
          m_byte_keep,
          m_byte_section,
          m_byte_plus,
          m_byte_image,
          m_byte_no_dict,
          m_byte_mark_valid,
          m_byte_mark,
          m_byte_flow,
          m_byte_first,
          m_byte_last,
          m_byte_init,
          m_byte_close
        }
    );
  endproperty
  a_output_held :
  assert property (p_output_held);

  // One first and one last per segment
  property p_first_opens;
    @(posedge clk) disable iff (!rst_n) m_byte_valid && m_byte_first |-> !segment_open_reg;
  endproperty
  a_first_opens :
  assert property (p_first_opens);

  property p_inside_segment;
    @(posedge clk) disable iff (!rst_n) m_byte_valid && !m_byte_first |-> segment_open_reg;
  endproperty
  a_inside_segment :
  assert property (p_inside_segment);

  property p_init_on_first;
    @(posedge clk) disable iff (!rst_n) m_byte_valid && m_byte_init |-> m_byte_first;
  endproperty
  a_init_on_first :
  assert property (p_init_on_first);

  property p_close_on_last;
    @(posedge clk) disable iff (!rst_n) m_byte_valid && m_byte_close |-> m_byte_last;
  endproperty
  a_close_on_last :
  assert property (p_close_on_last);

  // Markers dense, sorted and within the beat
  genvar slot;
  generate
    for (slot = 0; slot < `TJW_MARKERS; slot = slot + 1) begin : g_mark
      wire [`TJW_POS_W-1:0] position = m_byte_mark[slot*`TJW_MK_W+:`TJW_POS_W];

      property p_within_beat;
        @(posedge clk) disable iff (!rst_n)
        m_byte_valid && m_byte_mark_valid[slot] |-> position <= `TJW_BEAT_BYTES;
      endproperty
      a_within_beat :
      assert property (p_within_beat);

      if (slot > 0) begin : g_order
        wire [`TJW_POS_W-1:0] previous = m_byte_mark[(slot-1)*`TJW_MK_W+:`TJW_POS_W];

        property p_dense;
          @(posedge clk) disable iff (!rst_n)
          m_byte_valid && m_byte_mark_valid[slot] |-> m_byte_mark_valid[slot-1];
        endproperty
        a_dense :
        assert property (p_dense);

        property p_sorted;
          @(posedge clk) disable iff (!rst_n)
          m_byte_valid && m_byte_mark_valid[slot] |-> previous <= position;
        endproperty
        a_sorted :
        assert property (p_sorted);
      end
    end
  endgenerate

  // Kept bytes carry a byte section
  genvar lane;
  generate
    for (lane = 0; lane < `TJW_BEAT_BYTES; lane = lane + 1) begin : g_lane
      property p_section_valid;
        @(posedge clk) disable iff (!rst_n)
        m_byte_valid && m_byte_keep[lane] |->
            m_byte_section[lane*`TJW_SEC_W+:`TJW_SEC_W] <= `TJW_SEC_BODY;
      endproperty
      a_section_valid :
      assert property (p_section_valid);
    end
  endgenerate

endmodule

bind tjw_framer tjw_framer_checker #(
    .FLOW_ID_WIDTH(FLOW_ID_WIDTH)
) u_framer_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_seg_ready      (s_seg_ready),
    .m_byte_valid     (m_byte_valid),
    .m_byte_ready     (m_byte_ready),
    .m_byte_data      (m_byte_data),
    .m_byte_keep      (m_byte_keep),
    .m_byte_section   (m_byte_section),
    .m_byte_plus      (m_byte_plus),
    .m_byte_image     (m_byte_image),
    .m_byte_no_dict   (m_byte_no_dict),
    .m_byte_mark_valid(m_byte_mark_valid),
    .m_byte_mark      (m_byte_mark),
    .m_byte_flow      (m_byte_flow),
    .m_byte_first     (m_byte_first),
    .m_byte_last      (m_byte_last),
    .m_byte_init      (m_byte_init),
    .m_byte_close     (m_byte_close)
);
