// Assertions on the hash engine's handshakes, input buffer and slice use

`include "tjw_defs.vh"

module tjw_hash_checker #(
    parameter FLOW_ID_WIDTH   = 12,
    parameter DICT_ADDR_WIDTH = 11
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              s_tok_valid,
    input logic                              s_tok_ready,
    input logic [       `TJW_BEAT_BYTES-1:0] s_tok_keep,
    input logic [       `TJW_BEAT_BYTES-1:0] s_tok_start,
    input logic [       `TJW_TOKEN_ENDS-1:0] s_tok_end_valid,
    input logic [          `TJW_MARKERS-1:0] s_tok_mark_valid,
    input logic [`TJW_MARKERS*`TJW_MK_W-1:0] s_tok_mark,
    input logic                              m_rec_valid,
    input logic                              m_rec_ready,
    input logic [       `TJW_TOKEN_ENDS-1:0] m_rec_slot_valid,
    input logic [         FLOW_ID_WIDTH-1:0] m_rec_flow,
    input logic [          `TJW_MARKERS-1:0] m_rec_mark_valid,
    input logic [`TJW_MARKERS*`TJW_MK_W-1:0] m_rec_mark,
    input logic                              head_valid_reg,
    input logic                              spare_valid_reg,
    input logic                              store_pending_reg,
    input logic                              advance,
    input logic                              lookup_valid,
    input logic                              lookup_ready
);

  wire [`TJW_BEAT_BYTES:0] keep_plus_one = {1'b0, s_tok_keep} + 1'b1;
  wire [`TJW_TOKEN_ENDS:0] ends_plus_one = {1'b0, s_tok_end_valid} + 1'b1;

  // Input beat shape
  a_keep_thermometer :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tok_valid |-> (keep_plus_one[`TJW_BEAT_BYTES-1:0] & s_tok_keep) == '0)
  else $error("s_tok_keep is not a thermometer");

  a_start_kept :
  assert property (@(posedge clk) disable iff (!rst_n) s_tok_valid |-> (s_tok_start & ~s_tok_keep) == '0)
  else $error("token start on a byte that is not kept");

  a_ends_dense :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tok_valid |-> (ends_plus_one[`TJW_TOKEN_ENDS-1:0] & s_tok_end_valid) == '0)
  else $error("token end valid bits not dense");

  // Handshakes
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_tok_ready)
  else $error("s_tok_ready high during reset");

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_slot_valid
  ) && $stable(
      m_rec_flow
  ))
  else $error("record beat dropped or changed while not ready");

  // Input buffer
  a_buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tok_valid && s_tok_ready |-> !(head_valid_reg && spare_valid_reg))
  else $error("beat taken into a full input buffer");

  a_spare_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid_reg |-> head_valid_reg)
  else $error("spare entry valid with an empty head");

  // Slice
  a_lookup_before_advance :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid && !lookup_ready |-> !advance)
  else $error("beat moved past a lookup that was not taken");

  a_store_after_advance :
  assert property (@(posedge clk) disable iff (!rst_n) store_pending_reg |-> $past(advance))
  else $error("store without a segment end processed");

  // Markers leave whole and in the order they came, check markers included.
  // Nothing in the engine reads a marker, so every bit is compared.
  localparam MARKERS = `TJW_MARKERS;
  localparam MK_W = `TJW_MK_W;

  logic [MK_W-1:0] marks_queue[$];
  logic marks_match;
  logic check_out;

  always_comb begin
    int read;
    marks_match = 1'b1;
    check_out = 1'b0;
    read = 0;
    for (int m = 0; m < MARKERS; m++) begin
      if (m_rec_valid && m_rec_ready && m_rec_mark_valid[m]) begin
        if (read >= marks_queue.size()) marks_match = 1'b0;
        else if (marks_queue[read] != m_rec_mark[m*MK_W+:MK_W]) marks_match = 1'b0;
        if (m_rec_mark[m*MK_W+`TJW_MK_CHECK]) check_out = 1'b1;
        read++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marks_queue.delete();
    end else begin
      for (int m = 0; m < MARKERS; m++) begin
        if (m_rec_valid && m_rec_ready && m_rec_mark_valid[m] && marks_queue.size() != 0) begin
          void'(marks_queue.pop_front());
        end
      end
      for (int m = 0; m < MARKERS; m++) begin
        if (s_tok_valid && s_tok_ready && s_tok_mark_valid[m]) begin
          marks_queue.push_back(s_tok_mark[m*MK_W+:MK_W]);
        end
      end
    end
  end

  a_markers_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) marks_match)
  else $error("marker changed, lost or reordered in the hash engine");

  c_check_marker_passes :
  cover property (@(posedge clk) disable iff (!rst_n) check_out && marks_match);

endmodule

bind tjw_hash tjw_hash_checker #(
    .FLOW_ID_WIDTH  (FLOW_ID_WIDTH),
    .DICT_ADDR_WIDTH(DICT_ADDR_WIDTH)
) u_tjw_hash_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_tok_valid      (s_tok_valid),
    .s_tok_ready      (s_tok_ready),
    .s_tok_keep       (s_tok_keep),
    .s_tok_start      (s_tok_start),
    .s_tok_end_valid  (s_tok_end_valid),
    .s_tok_mark_valid (s_tok_mark_valid),
    .s_tok_mark       (s_tok_mark),
    .m_rec_valid      (m_rec_valid),
    .m_rec_ready      (m_rec_ready),
    .m_rec_slot_valid (m_rec_slot_valid),
    .m_rec_flow       (m_rec_flow),
    .m_rec_mark_valid (m_rec_mark_valid),
    .m_rec_mark       (m_rec_mark),
    .head_valid_reg   (head_valid_reg),
    .spare_valid_reg  (spare_valid_reg),
    .store_pending_reg(store_pending_reg),
    .advance          (advance),
    .lookup_valid     (lookup_valid),
    .lookup_ready     (lookup_ready)
);
