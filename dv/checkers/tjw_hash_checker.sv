// Assertions on the hash engine's handshakes, input buffer, slice use and bigram slots

`include "tjw_defs.vh"

module tjw_hash_checker #(
    parameter FLOW_ID_WIDTH   = 12,
    parameter DICT_ADDR_WIDTH = 11
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  s_tok_valid,
    input logic                                                  s_tok_ready,
    input logic [                           `TJW_BEAT_BYTES-1:0] s_tok_keep,
    input logic [                           `TJW_BEAT_BYTES-1:0] s_tok_start,
    input logic [                           `TJW_TOKEN_ENDS-1:0] s_tok_end_valid,
    input logic [                 `TJW_TOKEN_ENDS*`TJW_TE_W-1:0] s_tok_end,
    input logic [                             FLOW_ID_WIDTH-1:0] s_tok_flow,
    input logic                                                  s_tok_first,
    input logic [                              `TJW_MARKERS-1:0] s_tok_mark_valid,
    input logic [                    `TJW_MARKERS*`TJW_MK_W-1:0] s_tok_mark,
    input logic                                                  m_rec_valid,
    input logic                                                  m_rec_ready,
    input logic [                           `TJW_TOKEN_ENDS-1:0] m_rec_slot_valid,
    input logic [`TJW_TOKEN_ENDS*`TJW_TR_W(DICT_ADDR_WIDTH)-1:0] m_rec_slot,
    input logic                                                  m_rec_first,
    input logic [                             FLOW_ID_WIDTH-1:0] m_rec_flow,
    input logic [                              `TJW_MARKERS-1:0] m_rec_mark_valid,
    input logic [                    `TJW_MARKERS*`TJW_MK_W-1:0] m_rec_mark,
    input logic                                                  head_valid_reg,
    input logic                                                  spare_valid_reg,
    input logic                                                  store_pending_reg,
    input logic                                                  advance,
    input logic                                                  lookup_valid,
    input logic                                                  lookup_ready,
    input logic                                                  pair_store_pending_reg,
    input logic                                                  pair_lookup_valid,
    input logic                                                  pair_lookup_ready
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

  a_pair_lookup_before_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_lookup_valid && !pair_lookup_ready |-> !advance)
  else $error("beat moved past a bigram share lookup that was not taken");

  a_pair_lookup_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lookup_valid && lookup_ready) || (pair_lookup_valid && pair_lookup_ready) |-> advance)
  else $error("slice lookup taken without the beat moving on");

  a_pair_store_after_advance :
  assert property (@(posedge clk) disable iff (!rst_n) pair_store_pending_reg |-> $past(advance))
  else $error("bigram share store without a segment end processed");

  // Bigram slots. A kept bigram slot follows a kept token slot, in the slot
  // before or in slot 15 of the flow's previous beat of the same segment.
  localparam ENDS = `TJW_TOKEN_ENDS;
  localparam TE_W = `TJW_TE_W;
  localparam TR_W = `TJW_TR_W(DICT_ADDR_WIDTH);
  localparam TR_BIGRAM = `TJW_TR_BIGRAM(DICT_ADDR_WIDTH);

  function automatic logic kept_token(input logic valid, input logic [TE_W-1:0] slot);
    return valid && slot[`TJW_TE_KEEP] && !slot[`TJW_TE_BIGRAM];
  endfunction

  logic in_order;
  logic out_order;
  logic in_last_token_reg;
  logic [FLOW_ID_WIDTH-1:0] in_flow_reg;
  logic out_last_token_reg;
  logic [FLOW_ID_WIDTH-1:0] out_flow_reg;

  always_comb begin
    in_order = 1'b1;
    for (int k = 0; k < ENDS; k++) begin
      if (s_tok_end_valid[k] && s_tok_end[k*TE_W+`TJW_TE_BIGRAM] && s_tok_end[k*TE_W+`TJW_TE_KEEP]) begin
        if (k == 0) begin
          if (s_tok_first || !in_last_token_reg || in_flow_reg != s_tok_flow) in_order = 1'b0;
        end else if (!kept_token(s_tok_end_valid[k-1], s_tok_end[(k-1)*TE_W+:TE_W])) begin
          in_order = 1'b0;
        end
      end
    end
    out_order = 1'b1;
    for (int k = 0; k < ENDS; k++) begin
      if (m_rec_slot_valid[k] && m_rec_slot[k*TR_W+TR_BIGRAM]) begin
        if (k == 0) begin
          if (m_rec_first || !out_last_token_reg || out_flow_reg != m_rec_flow) out_order = 1'b0;
        end else if (!m_rec_slot_valid[k-1] || m_rec_slot[(k-1)*TR_W+TR_BIGRAM]) begin
          out_order = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_last_token_reg  <= 1'b0;
      out_last_token_reg <= 1'b0;
    end else begin
      if (s_tok_valid && s_tok_ready) begin
        in_last_token_reg <= kept_token(s_tok_end_valid[ENDS-1], s_tok_end[(ENDS-1)*TE_W+:TE_W]);
        in_flow_reg <= s_tok_flow;
      end
      if (m_rec_valid && m_rec_ready) begin
        out_last_token_reg <= m_rec_slot_valid[ENDS-1] && !m_rec_slot[(ENDS-1)*TR_W+TR_BIGRAM];
        out_flow_reg <= m_rec_flow;
      end
    end
  end

  a_bigram_input_order :
  assert property (@(posedge clk) disable iff (!rst_n) s_tok_valid && s_tok_ready |-> in_order)
  else $error("kept bigram slot not right after a kept token slot of its segment");

  a_bigram_record_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid && m_rec_ready |-> out_order)
  else $error("bigram record not right after a token record of its segment");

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
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_tok_valid           (s_tok_valid),
    .s_tok_ready           (s_tok_ready),
    .s_tok_keep            (s_tok_keep),
    .s_tok_start           (s_tok_start),
    .s_tok_end_valid       (s_tok_end_valid),
    .s_tok_end             (s_tok_end),
    .s_tok_flow            (s_tok_flow),
    .s_tok_first           (s_tok_first),
    .s_tok_mark_valid      (s_tok_mark_valid),
    .s_tok_mark            (s_tok_mark),
    .m_rec_valid           (m_rec_valid),
    .m_rec_ready           (m_rec_ready),
    .m_rec_slot_valid      (m_rec_slot_valid),
    .m_rec_slot            (m_rec_slot),
    .m_rec_first           (m_rec_first),
    .m_rec_flow            (m_rec_flow),
    .m_rec_mark_valid      (m_rec_mark_valid),
    .m_rec_mark            (m_rec_mark),
    .head_valid_reg        (head_valid_reg),
    .spare_valid_reg       (spare_valid_reg),
    .store_pending_reg     (store_pending_reg),
    .advance               (advance),
    .lookup_valid          (lookup_valid),
    .lookup_ready          (lookup_ready),
    .pair_store_pending_reg(pair_store_pending_reg),
    .pair_lookup_valid     (pair_lookup_valid),
    .pair_lookup_ready     (pair_lookup_ready)
);
