// Run breaks and the escapes that lie wholly inside one compacted beat.
// Level-1 escapes are found from the byte classes alone. A level-2 escape
// starts at a level-1 '%' and takes the next two level-1 bytes, each one raw
// byte or one level-1 escape, so its digits lie at one of four offsets and
// we check all four at every lane. Escapes that a beat end cuts are left to
// the decode stage, which sees the held bytes.

`include "tjw_defs.vh"

module tjw_normalizer_scan (
    input  wire [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] in_section,
    input  wire [         `TJW_BEAT_BYTES*8-1:0] in_tag,
    input  wire [              `TJW_MARKERS-1:0] in_mark_valid,
    input  wire [    `TJW_MARKERS*`TJW_MK_W-1:0] in_mark,
    input  wire                                  nested,
    output reg  [             `TJW_BEAT_BYTES:0] mark_at,
    output reg  [           `TJW_BEAT_BYTES-1:0] run_break,
    output reg  [           `TJW_BEAT_BYTES-1:0] escape_one,
    output reg  [           `TJW_BEAT_BYTES-1:0] escape_two,
    output reg  [                         8-1:0] level_one_hex
);

  localparam BYTES = `TJW_BEAT_BYTES;
  localparam SEC_W = `TJW_SEC_W;
  localparam POS_W = `TJW_POS_W;
  localparam MK_W = `TJW_MK_W;
  localparam TAG_W = 8;
  localparam PAD = 8;

  // Byte classes
  localparam TAG_PERCENT = 0;
  localparam TAG_HEX = 1;
  localparam TAG_TWO = 2;
  localparam TAG_FIVE = 3;
  localparam TAG_THREE = 4;
  localparam TAG_FOUR_SIX = 5;
  localparam TAG_DECIMAL = 6;
  localparam TAG_ONE_SIX = 7;

  reg     [(BYTES+PAD)*TAG_W-1:0] tag;
  reg     [        BYTES+PAD-1:0] broken;
  reg     [        BYTES+PAD-1:0] one;
  reg     [        BYTES+PAD-1:0] one_hex;
  reg     [            BYTES-1:0] one_percent;
  reg     [            POS_W-1:0] mark_pos;
  reg                             decoded_hex;
  reg                             decoded_percent;
  integer                         k;
  integer                         m;

  // Lanes past the beat read as no byte and a break
  always @* begin
    tag = {{(PAD * TAG_W) {1'b0}}, in_tag};

    mark_at = {(BYTES + 1) {1'b0}};
    for (m = 0; m < `TJW_MARKERS; m = m + 1) begin
      mark_pos = in_mark[m*MK_W+:POS_W];
      if (in_mark_valid[m] && (mark_pos <= BYTES[POS_W-1:0])) begin
        mark_at[mark_pos] = 1'b1;
      end
    end

    broken = {(BYTES + PAD) {1'b1}};
    broken[0] = mark_at[0];
    for (k = 1; k < BYTES; k = k + 1) begin
      broken[k] = (in_section[k*SEC_W+:SEC_W] != in_section[(k-1)*SEC_W+:SEC_W]) || mark_at[k];
    end
    run_break = broken[BYTES-1:0];
  end

  // Level 1
  always @* begin
    one     = {(BYTES + PAD) {1'b0}};
    one_hex = {(BYTES + PAD) {1'b0}};
    for (k = 0; k < BYTES; k = k + 1) begin
      one[k] = tag[k*TAG_W+TAG_PERCENT] && (in_section[k*SEC_W+:SEC_W] != `TJW_SEC_SEP) &&
          tag[(k+1)*TAG_W+TAG_HEX] && tag[(k+2)*TAG_W+TAG_HEX] && !broken[k+1] && !broken[k+2];
      decoded_hex = (tag[(k+1)*TAG_W+TAG_THREE] && tag[(k+2)*TAG_W+TAG_DECIMAL]) ||
          (tag[(k+1)*TAG_W+TAG_FOUR_SIX] && tag[(k+2)*TAG_W+TAG_ONE_SIX]);
      decoded_percent = tag[(k+1)*TAG_W+TAG_TWO] && tag[(k+2)*TAG_W+TAG_FIVE];
      one_hex[k] = one[k] ? decoded_hex : tag[k*TAG_W+TAG_HEX];
      one_percent[k] = tag[k*TAG_W+TAG_PERCENT] && (!one[k] || decoded_percent);
    end
    escape_one    = one[BYTES-1:0];
    level_one_hex = one_hex[7:0];
  end

  // Level 2, by where the first level-1 byte and the second one end
  always @* begin
    for (k = 0; k < BYTES; k = k + 1) begin
      escape_two[k] = 1'b0;
      if (nested && one_percent[k] && (in_section[k*SEC_W+:SEC_W] != `TJW_SEC_SEP)) begin
        if (!one[k]) begin
          if (!one[k+1]) begin
            escape_two[k] = one_hex[k+1] && one_hex[k+2] && !broken[k+1] && !broken[k+2];
          end else begin
            escape_two[k] = one_hex[k+1] && one_hex[k+4] && !broken[k+1] && !broken[k+4];
          end
        end else begin
          if (!one[k+3]) begin
            escape_two[k] = one_hex[k+3] && one_hex[k+4] && !broken[k+3] && !broken[k+4];
          end else begin
            escape_two[k] = one_hex[k+3] && one_hex[k+6] && !broken[k+3] && !broken[k+6];
          end
        end
      end
    end
  end

endmodule
