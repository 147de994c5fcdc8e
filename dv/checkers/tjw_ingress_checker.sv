// Assertions on the ingress handshakes and the framing of its output

`include "tjw_defs.vh"

module tjw_ingress_checker #(
    parameter FLOW_ID_WIDTH = 12
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_axis_seg_tvalid,
    input logic                       s_axis_seg_tready,
    input logic [    `TJW_DATA_W-1:0] s_axis_seg_tdata,
    input logic [`TJW_BEAT_BYTES-1:0] s_axis_seg_tkeep,
    input logic [  FLOW_ID_WIDTH+4:0] s_axis_seg_tuser,
    input logic                       m_seg_valid,
    input logic                       m_seg_ready,
    input logic [    `TJW_DATA_W-1:0] m_seg_data,
    input logic [`TJW_BEAT_BYTES-1:0] m_seg_keep,
    input logic [  FLOW_ID_WIDTH-1:0] m_seg_flow,
    input logic                       m_seg_first,
    input logic                       m_seg_last,
    input logic                       m_seg_init,
    input logic                       m_seg_close,
    input logic                       m_seg_abort,
    input logic                       m_seg_expire,
    input logic                       release_start,
    input logic                       release_busy
);

  wire                      out_fire = m_seg_valid && m_seg_ready;

  // Output segment state
  logic                     in_segment_reg;
  logic [FLOW_ID_WIDTH-1:0] segment_flow_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_segment_reg <= 1'b0;
    end else if (out_fire) begin
      in_segment_reg <= !m_seg_last;
      if (m_seg_first) begin
        segment_flow_reg <= m_seg_flow;
      end
    end
  end

  // Reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_seg_tready)
  else $error("s_axis_seg_tready high in reset");

  a_no_output_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_seg_valid)
  else $error("m_seg_valid high in reset");

  a_ready_after_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> s_axis_seg_tready)
  else $error("s_axis_seg_tready low in the first cycle after reset");

  // Handshakes
  a_input_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_seg_tvalid && !s_axis_seg_tready |=> s_axis_seg_tvalid &&
      $stable(
      s_axis_seg_tdata
  ) && $stable(
      s_axis_seg_tkeep
  ) && $stable(
      s_axis_seg_tuser
  ))
  else $error("input beat changed or dropped while stalled");

  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_seg_valid && !m_seg_ready |=> m_seg_valid && $stable(
      m_seg_data
  ) && $stable(
      m_seg_keep
  ) && $stable(
      m_seg_flow
  ) && $stable(
      {m_seg_first, m_seg_last, m_seg_init, m_seg_close, m_seg_abort, m_seg_expire}
  ))
  else $error("output beat changed or dropped while stalled");

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_seg_valid |-> !$isunknown(
      {
        m_seg_keep,
        m_seg_flow,
        m_seg_first,
        m_seg_last,
        m_seg_init,
        m_seg_close,
        m_seg_abort,
        m_seg_expire
      }
  ))
  else $error("unknown control bits on an output beat");

  // Output framing
  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire && !in_segment_reg |-> m_seg_first)
  else $error("beat outside a segment without first");

  a_no_first_inside :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire && in_segment_reg |-> !m_seg_first)
  else $error("second first beat inside a segment");

  a_one_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && in_segment_reg |-> m_seg_flow == segment_flow_reg)
  else $error("beat of flow %0d inside a segment of flow %0d", m_seg_flow, segment_flow_reg);

  a_init_on_first :
  assert property (@(posedge clk) disable iff (!rst_n) m_seg_valid && m_seg_init |-> m_seg_first)
  else $error("init without first");

  a_close_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_seg_valid && m_seg_close |-> m_seg_last)
  else $error("close without last");

  a_abort_closes :
  assert property (@(posedge clk) disable iff (!rst_n) m_seg_valid && m_seg_abort |-> m_seg_close)
  else $error("abort without close");

  // Expire beats stand alone between segments
  a_expire_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_seg_valid && m_seg_expire |-> m_seg_first && m_seg_last && m_seg_keep == '0 &&
      !m_seg_init && !m_seg_close)
  else $error("expire beat with payload or other flags");

  a_expire_between :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire && m_seg_expire |-> !in_segment_reg)
  else $error("expire beat inside a segment");

  // Release sweep
  a_sweep_starts :
  assert property (@(posedge clk) disable iff (!rst_n) release_start && !release_busy |=> release_busy)
  else $error("release_start did not start a sweep");

endmodule

bind tjw_ingress tjw_ingress_checker #(
    .FLOW_ID_WIDTH(FLOW_ID_WIDTH)
) u_ingress_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_seg_tvalid(s_axis_seg_tvalid),
    .s_axis_seg_tready(s_axis_seg_tready),
    .s_axis_seg_tdata (s_axis_seg_tdata),
    .s_axis_seg_tkeep (s_axis_seg_tkeep),
    .s_axis_seg_tuser (s_axis_seg_tuser),
    .m_seg_valid      (m_seg_valid),
    .m_seg_ready      (m_seg_ready),
    .m_seg_data       (m_seg_data),
    .m_seg_keep       (m_seg_keep),
    .m_seg_flow       (m_seg_flow),
    .m_seg_first      (m_seg_first),
    .m_seg_last       (m_seg_last),
    .m_seg_init       (m_seg_init),
    .m_seg_close      (m_seg_close),
    .m_seg_abort      (m_seg_abort),
    .m_seg_expire     (m_seg_expire),
    .release_start    (release_start),
    .release_busy     (release_busy)
);
