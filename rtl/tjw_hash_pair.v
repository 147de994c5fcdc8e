// Bigram hashes of the hash engine's last stage. Every slot's token hash is
// turned into its share as first and as second token of a pair, straight from
// the final chain state and the length, and a bigram slot xors the share of
// the token before it with that of the kept token before that one. The
// second token's slot is fixed, and the first is picked by one-hot selects
// registered a stage ahead, from the slots of the beat or from the working
// registers, which hold the last kept tokens of the beats before.

`include "tjw_defs.vh"

module tjw_hash_pair #(
    parameter ADDR_WIDTH = 11
) (
    input wire clk,
    input wire advance,

    input wire [`TJW_TOKEN_ENDS-1:0] end_valid5,
    input wire [`TJW_TOKEN_ENDS*`TJW_TE_W-1:0] end5,
    input wire use_ctx5,
    input wire use_work5,
    input wire [2*ADDR_WIDTH-1:0] ctx_terms5,

    input wire valid6,
    input wire [`TJW_TOKEN_ENDS*64-1:0] final_state,
    input wire [`TJW_TOKEN_ENDS*`TJW_TE_W-1:0] end6,

    output wire [`TJW_TOKEN_ENDS*2*ADDR_WIDTH-1:0] pair_hash,
    output wire [                2*ADDR_WIDTH-1:0] last_terms
);

  localparam ENDS = `TJW_TOKEN_ENDS;
  localparam TERMS_W = 2 * ADDR_WIDTH;

  // Kept tokens of the beat in stage 5
  reg [ENDS-1:0] token5;
  integer kept;
  always @(*) begin
    for (kept = 0; kept < ENDS; kept = kept + 1) begin
      token5[kept] = end_valid5[kept] && end5[kept*`TJW_TE_W+`TJW_TE_KEEP] &&
          !end5[kept*`TJW_TE_W+`TJW_TE_BIGRAM];
    end
  end

  // First-token selects. Bit 16k + j picks slot j for a bigram in slot k,
  // and bit 16k + k - 1 the working register when no kept token lies in
  // slots 0 to k - 2 (slot k - 1 itself is the second token).
  reg [ENDS*ENDS-1:0] pick;
  reg [ENDS-1:0] last_pick;
  reg [ENDS-1:0] before_pick;
  reg found;
  reg found_two;
  integer bigram;
  integer slot;
  always @(*) begin
    pick = {(ENDS * ENDS) {1'b0}};
    for (bigram = 1; bigram < ENDS; bigram = bigram + 1) begin
      found = 1'b0;
      for (slot = bigram - 2; slot >= 0; slot = slot - 1) begin
        pick[bigram*ENDS+slot] = token5[slot] && !found;
        found = found || token5[slot];
      end
      pick[bigram*ENDS+bigram-1] = !found;
    end

    found = 1'b0;
    found_two = 1'b0;
    for (slot = ENDS - 1; slot >= 0; slot = slot - 1) begin
      last_pick[slot]   = token5[slot] && !found;
      before_pick[slot] = token5[slot] && found && !found_two;
      found_two         = found_two || (found && token5[slot]);
      found             = found || token5[slot];
    end
  end

  reg [ENDS*ENDS-1:0] pick_reg;
  reg [     ENDS-1:0] last_pick_reg;
  reg [     ENDS-1:0] before_pick_reg;
  reg                 any_token_reg;
  reg                 two_tokens_reg;
  reg                 use_ctx_reg;
  reg                 use_work_reg;
  reg [  TERMS_W-1:0] ctx_terms_reg;

  always @(posedge clk) begin
    if (advance) begin
      pick_reg        <= pick;
      last_pick_reg   <= last_pick;
      before_pick_reg <= before_pick;
      any_token_reg   <= |token5;
      two_tokens_reg  <= |before_pick;
      use_ctx_reg     <= use_ctx5;
      use_work_reg    <= use_work5;
      ctx_terms_reg   <= ctx_terms5;
    end
  end

  // Shares of every slot, low half CRC-32, high half CRC-32C
  wire [ENDS*TERMS_W-1:0] first_terms;
  wire [ENDS*TERMS_W-1:0] second_terms;

  genvar share;
  generate
    for (share = 0; share < ENDS; share = share + 1) begin : g_share
      // Only the length is read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`TJW_TE_W-1:0] slot_end = end6[share*`TJW_TE_W+:`TJW_TE_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [`TJW_TOKEN_LEN_W-1:0] length = slot_end[`TJW_TE_LEN];

      tjw_hash_pair_terms #(
          .POLY (32'hEDB88320),
          .WIDTH(ADDR_WIDTH)
      ) u_crc32 (
          .state (final_state[share*64+:32]),
          .length(length),
          .first (first_terms[share*TERMS_W+:ADDR_WIDTH]),
          .second(second_terms[share*TERMS_W+:ADDR_WIDTH])
      );

      tjw_hash_pair_terms #(
          .POLY (32'h82F63B78),
          .WIDTH(ADDR_WIDTH)
      ) u_crc32c (
          .state (final_state[share*64+32+:32]),
          .length(length),
          .first (first_terms[share*TERMS_W+ADDR_WIDTH+:ADDR_WIDTH]),
          .second(second_terms[share*TERMS_W+ADDR_WIDTH+:ADDR_WIDTH])
      );
    end
  endgenerate

  // Working registers: shares of the last kept token, and the first-token
  // share of the one before it for a bigram in slot 0. A segment's first
  // beat takes the last share from the slice unless its flow's previous
  // beat just left, and a flow's first segment starts from zero.
  reg [TERMS_W-1:0] last_first_reg;
  reg [TERMS_W-1:0] last_second_reg;
  reg [TERMS_W-1:0] before_first_reg;

  wire [TERMS_W-1:0] carried = ({TERMS_W{use_ctx_reg}} & ctx_terms_reg) |
                               ({TERMS_W{use_work_reg}} & last_first_reg);

  // Bigram slots
  reg [TERMS_W-1:0] first_pick[0:ENDS-1];
  reg [TERMS_W-1:0] last_first_next;
  reg [TERMS_W-1:0] last_second_next;
  reg [TERMS_W-1:0] before_first_next;
  integer target;
  integer source;
  always @(*) begin
    first_pick[0] = before_first_reg;
    for (target = 1; target < ENDS; target = target + 1) begin
      first_pick[target] = {TERMS_W{pick_reg[target*ENDS+target-1]}} & carried;
      for (source = 0; source + 1 < target; source = source + 1) begin
        first_pick[target] = first_pick[target] |
            ({TERMS_W{pick_reg[target*ENDS+source]}} & first_terms[source*TERMS_W+:TERMS_W]);
      end
    end

    last_first_next   = {TERMS_W{!any_token_reg}} & carried;
    last_second_next  = {TERMS_W{!any_token_reg}} & last_second_reg;
    before_first_next = {TERMS_W{!two_tokens_reg}} & (any_token_reg ? carried : before_first_reg);
    for (source = 0; source < ENDS; source = source + 1) begin
      last_first_next = last_first_next |
          ({TERMS_W{last_pick_reg[source]}} & first_terms[source*TERMS_W+:TERMS_W]);
      last_second_next = last_second_next |
          ({TERMS_W{last_pick_reg[source]}} & second_terms[source*TERMS_W+:TERMS_W]);
      before_first_next = before_first_next |
          ({TERMS_W{before_pick_reg[source]}} & first_terms[source*TERMS_W+:TERMS_W]);
    end
  end

  always @(posedge clk) begin
    if (advance && valid6) begin
      last_first_reg   <= last_first_next;
      last_second_reg  <= last_second_next;
      before_first_reg <= before_first_next;
    end
  end

  assign last_terms = last_first_reg;

  genvar output_slot;
  generate
    for (output_slot = 0; output_slot < ENDS; output_slot = output_slot + 1) begin : g_pair
      if (output_slot == 0) begin : g_carried
        assign pair_hash[0+:TERMS_W] = first_pick[0] ^ last_second_reg;
      end else begin : g_in_beat
        assign pair_hash[output_slot*TERMS_W+:TERMS_W] =
            first_pick[output_slot] ^ second_terms[(output_slot-1)*TERMS_W+:TERMS_W];
      end
    end
  endgenerate

endmodule
