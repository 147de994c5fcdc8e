// Eight bytes of the per-byte CRC chains, and the end captures that fall in them

`include "tjw_defs.vh"

module tjw_hash_chain #(
    parameter BASE = 0
) (
    input  wire [                          63:0] data_in,
    input  wire [                           7:0] start_in,
    input  wire [                           7:0] state_live,
    input  wire [                          63:0] source_live,
    input  wire [                          63:0] restart_live,
    input  wire [         `TJW_BYTE_COUNT_W-1:0] byte_count,
    input  wire [`TJW_TOKEN_ENDS*`TJW_POS_W-1:0] end_pos,
    input  wire [                          63:0] chain_in,
    input  wire                                  anchored_in,
    input  wire [        `TJW_TOKEN_ENDS*64-1:0] slot_in,
    input  wire [           `TJW_TOKEN_ENDS-1:0] slot_anchored_in,
    input  wire [                          63:0] last_in,
    input  wire                                  last_anchored_in,
    output wire [                          63:0] chain_out,
    output wire                                  anchored_out,
    output reg  [        `TJW_TOKEN_ENDS*64-1:0] slot_out,
    output reg  [           `TJW_TOKEN_ENDS-1:0] slot_anchored_out,
    output reg  [                          63:0] last_out,
    output reg                                   last_anchored_out
);

  // Chains: low half CRC-32, high half CRC-32C
  wire [255:0] crc32_states;
  wire [255:0] crc32c_states;

  tjw_hash_lookahead #(
      .POLY(32'hEDB88320)
  ) u_crc32 (
      .state_in    (chain_in[31:0]),
      .data_in     (data_in),
      .restart     (start_in),
      .state_live  (state_live),
      .source_live (source_live),
      .restart_live(restart_live),
      .state_out   (crc32_states)
  );

  tjw_hash_lookahead #(
      .POLY(32'h82F63B78)
  ) u_crc32c (
      .state_in    (chain_in[63:32]),
      .data_in     (data_in),
      .restart     (start_in),
      .state_live  (state_live),
      .source_live (source_live),
      .restart_live(restart_live),
      .state_out   (crc32c_states)
  );

  wire [63:0] chain[0:8];
  wire [8:0] anchored;
  assign chain[0]    = chain_in;
  assign anchored[0] = anchored_in;

  genvar lane;
  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_lane
      assign chain[lane+1]    = {crc32c_states[lane*32+:32], crc32_states[lane*32+:32]};
      assign anchored[lane+1] = anchored[lane] || start_in[lane];
    end
  endgenerate

  assign chain_out    = chain[8];
  assign anchored_out = anchored[8];

  // An end at position p takes the state after byte p - 1
  localparam [31:0] BASE_POS = BASE + 1;
  localparam [`TJW_POS_W-1:0] FIRST_POS = BASE_POS[`TJW_POS_W-1:0];

  integer slot;
  integer index;
  always @(*) begin
    slot_out          = slot_in;
    slot_anchored_out = slot_anchored_in;
    last_out          = last_in;
    last_anchored_out = last_anchored_in;
    for (index = 0; index < 8; index = index + 1) begin
      for (slot = 0; slot < `TJW_TOKEN_ENDS; slot = slot + 1) begin
        if (end_pos[slot*`TJW_POS_W+:`TJW_POS_W] == FIRST_POS + index[`TJW_POS_W-1:0]) begin
          slot_out[slot*64+:64]   = chain[index+1];
          slot_anchored_out[slot] = anchored[index+1];
        end
      end
      if (byte_count == FIRST_POS + index[`TJW_POS_W-1:0]) begin
        last_out          = chain[index+1];
        last_anchored_out = anchored[index+1];
      end
    end
  end

endmodule
