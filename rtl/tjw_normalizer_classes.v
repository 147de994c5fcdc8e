// Byte classes of a row of lanes, for the escape tests

`include "tjw_normalizer.vh"

module tjw_normalizer_classes #(
    parameter LANES = 32
) (
    input  wire [         LANES*8-1:0] data,
    output reg  [LANES*`TJW_TAG_W-1:0] tag
);

  localparam TAG_W = `TJW_TAG_W;

  reg     [7:0] value;
  integer       k;

  always @* begin
    for (k = 0; k < LANES; k = k + 1) begin
      value = data[k*8+:8];
      tag[k*TAG_W+`TJW_TAG_PERCENT] = value == 8'h25;
      tag[k*TAG_W+`TJW_TAG_HEX] = ((value >= 8'h30) && (value <= 8'h39)) ||
          ((value >= 8'h41) && (value <= 8'h46)) || ((value >= 8'h61) && (value <= 8'h66));
      tag[k*TAG_W+`TJW_TAG_TWO] = value == 8'h32;
      tag[k*TAG_W+`TJW_TAG_FIVE] = value == 8'h35;
      tag[k*TAG_W+`TJW_TAG_THREE] = value == 8'h33;
      tag[k*TAG_W+`TJW_TAG_FOUR_SIX] = (value == 8'h34) || (value == 8'h36);
      tag[k*TAG_W+`TJW_TAG_DECIMAL] = (value >= 8'h30) && (value <= 8'h39);
      tag[k*TAG_W+`TJW_TAG_ONE_SIX] = (value >= 8'h31) && (value <= 8'h36);
    end
  end

endmodule
