// Cover points on the scoring unit's score records

`include "tjw_defs.vh"

module tjw_score_cover #(
    parameter FLOW_ID_WIDTH = 12,
    parameter LANES         = 8,
    parameter PIECES        = 5
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                s_hit_valid,
    input logic                                s_hit_start,
    input logic                                s_hit_switch,
    input logic [                         1:0] m_sr_valid,
    input logic [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] m_sr0,
    input logic [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] m_sr1,
    input logic                                valid2_reg,
    input logic [                   LANES-1:0] count2_reg,
    input logic [                   LANES-1:0] bigram2_reg,
    input logic [            LANES*PIECES-1:0] piece2_reg,
    input logic                                lookup_valid,
    input logic                                lookup_bank,
    input logic                                slice_waiting,
    input logic                                slice_waiting_bank,
    input logic                                slice_late_hit,
    input logic                                number_lookup_valid,
    input logic                                number_lookup_bank,
    input logic                                number_waiting,
    input logic                                number_waiting_bank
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

  // Bigram lanes summed into a piece, alone and beside token lanes
  logic [PIECES-1:0] piece_bigram;
  logic [PIECES-1:0] piece_mixed;
  always_comb begin
    for (int piece = 0; piece < PIECES; piece++) begin
      piece_bigram[piece] = |(piece2_reg[piece*LANES+:LANES] & count2_reg & bigram2_reg);
      piece_mixed[piece] = piece_bigram[piece] &&
          |(piece2_reg[piece*LANES+:LANES] & count2_reg & ~bigram2_reg);
    end
  end

  c_bigram_in_piece :
  cover property (@(posedge clk) disable iff (!rst_n) valid2_reg && piece_bigram != 0);

  c_bigram_and_token_in_piece :
  cover property (@(posedge clk) disable iff (!rst_n) valid2_reg && piece_mixed != 0);

  c_bigram_in_both_heads :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid2_reg && piece_bigram[0] && piece_bigram[2]);

  c_record_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_sr_valid[0] && flags0[`TJW_FLAG_SATURATED] || m_sr_valid[1] && flags1[`TJW_FLAG_SATURATED]);

  // Checks, and the end of a checked request in the same group, the next
  // group and the group after
  localparam TAG_W = FLOW_ID_WIDTH + 16;

  wire [TAG_W-1:0] tag0 = {
    m_sr0[`TJW_SR_FLOW(FLOW_ID_WIDTH)], m_sr0[`TJW_SR_REQNUM(FLOW_ID_WIDTH)]
  };
  wire [TAG_W-1:0] tag1 = {
    m_sr1[`TJW_SR_FLOW(FLOW_ID_WIDTH)], m_sr1[`TJW_SR_REQNUM(FLOW_ID_WIDTH)]
  };
  wire [1:0] check = m_sr_valid & ~{m_sr1[
  `TJW_SR_END(FLOW_ID_WIDTH)
  ], m_sr0[
  `TJW_SR_END(FLOW_ID_WIDTH)
  ]};
  wire [1:0] ended = m_sr_valid & {m_sr1[
  `TJW_SR_END(FLOW_ID_WIDTH)
  ], m_sr0[
  `TJW_SR_END(FLOW_ID_WIDTH)
  ]};
  wire [1:0] skip = {m_sr1[`TJW_SR_SKIP(FLOW_ID_WIDTH)], m_sr0[`TJW_SR_SKIP(FLOW_ID_WIDTH)]};

  logic [1:0] checked_reg;
  logic [TAG_W-1:0] checked_tag_reg[0:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked_reg <= 2'b00;
    end else begin
      checked_reg <= {checked_reg[0], |check};
    end
    checked_tag_reg[0] <= check[1] ? tag1 : tag0;
    checked_tag_reg[1] <= checked_tag_reg[0];
  end

  c_check_fires :
  cover property (@(posedge clk) disable iff (!rst_n)
      check[0] && flags0[`TJW_FLAG_EARLY] || check[1] && flags1[`TJW_FLAG_EARLY]);

  c_check_held :
  cover property (@(posedge clk) disable iff (!rst_n) |(check & skip));

  c_check_end_same_group :
  cover property (@(posedge clk) disable iff (!rst_n) check[0] && ended[1] && tag0 == tag1);

  c_check_end_next_group :
  cover property (@(posedge clk) disable iff (!rst_n)
      checked_reg[0] && (ended[0] && tag0 == checked_tag_reg[0] ||
      ended[1] && tag1 == checked_tag_reg[0]));

  c_check_end_group_after :
  cover property (@(posedge clk) disable iff (!rst_n)
      checked_reg[1] && (ended[0] && tag0 == checked_tag_reg[1] ||
      ended[1] && tag1 == checked_tag_reg[1]));

  c_skipped_end_after_fire_same_group :
  cover property (@(posedge clk) disable iff (!rst_n)
      check[0] && flags0[`TJW_FLAG_EARLY] && ended[1] && skip[1] && tag0 == tag1);

  c_two_checks_one_group :
  cover property (@(posedge clk) disable iff (!rst_n) check == 2'b11 && tag0 == tag1);

  // Segment starts back to back, a switch right after a start, five in a row
  wire segment_start = s_hit_valid && (s_hit_start || s_hit_switch);

  c_consecutive_starts :
  cover property (@(posedge clk) disable iff (!rst_n) segment_start ##1 segment_start);

  c_start_then_switch :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_hit_valid && s_hit_start ##1 s_hit_valid && s_hit_switch);

  c_five_starts :
  cover property (@(posedge clk) disable iff (!rst_n) segment_start [* 5]);

  // Slice lookups while a store waits in the write buffer, on its bank too,
  // and a result that takes a store from the cycle after its lookup
  c_lookup_store_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_valid && slice_waiting);

  c_lookup_store_waiting_same_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && slice_waiting && slice_waiting_bank == lookup_bank);

  c_number_lookup_store_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) number_lookup_valid && number_waiting);

  c_number_lookup_store_waiting_same_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      number_lookup_valid && number_waiting && number_waiting_bank == number_lookup_bank);

  c_late_store_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n) slice_late_hit);

endmodule

bind tjw_score tjw_score_cover #(
    .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
    .LANES        (LANES),
    .PIECES       (PIECES)
) u_score_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_hit_valid        (s_hit_valid),
    .s_hit_start        (s_hit_start),
    .s_hit_switch       (s_hit_switch),
    .m_sr_valid         (m_sr_valid),
    .m_sr0              (m_sr0),
    .m_sr1              (m_sr1),
    .valid2_reg         (valid2_reg),
    .count2_reg         (count2_reg),
    .bigram2_reg        (bigram2_reg),
    .piece2_reg         (piece2_reg),
    .lookup_valid       (lookup1_reg),
    .lookup_bank        (lookup_ctx1_reg[0]),
    .slice_waiting      (u_slice.entry0_valid_reg),
    .slice_waiting_bank (u_slice.entry0_flow_reg[0]),
    .slice_late_hit     (u_slice.fresh_reg && u_slice.late_store_hit),
    .number_lookup_valid(number_lookup1_reg),
    .number_lookup_bank (number_flow1_reg[0]),
    .number_waiting     (u_number_slice.entry0_valid_reg),
    .number_waiting_bank(u_number_slice.entry0_flow_reg[0])
);
