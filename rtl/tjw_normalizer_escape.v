// Level-1 and level-2 percent escapes that start in a row of lanes. A level-1
// escape needs the two lanes after its '%'. A level-2 escape starts at a
// level-1 '%' and takes the next two level-1 bytes, each one raw byte or one
// level-1 escape, so its digits lie at one of four offsets and we check all
// four. The level-1 results of the six lanes behind the row come from outside.

`include "tjw_normalizer.vh"

module tjw_normalizer_escape #(
    parameter LANES = 32
) (
    input wire [(LANES+2)*`TJW_TAG_W-1:0] tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // A lane's own break never stops the escape that starts there
    input wire [LANES+`TJW_NORM_NEXT-1:0] run_break,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [               LANES-1:0] open,
    input wire                            nested,
    input wire [      `TJW_NORM_NEXT-1:0] next_one,
    input wire [      `TJW_NORM_NEXT-1:0] next_one_hex,

    output wire [LANES-1:0] level_one,
    output wire [LANES-1:0] level_one_hex,
    output reg  [LANES-1:0] level_two
);

  localparam TAG_W = `TJW_TAG_W;

  reg     [               LANES-1:0] one_percent;
  reg     [LANES+`TJW_NORM_NEXT-1:0] one;
  reg     [LANES+`TJW_NORM_NEXT-1:0] one_hex;
  integer                            k;

  // Level 1
  always @* begin
    one     = {next_one, {LANES{1'b0}}};
    one_hex = {next_one_hex, {LANES{1'b0}}};
    for (k = 0; k < LANES; k = k + 1) begin
      one[k] = tag[k*TAG_W+`TJW_TAG_PERCENT] && open[k] && tag[(k+1)*TAG_W+`TJW_TAG_HEX] &&
          tag[(k+2)*TAG_W+`TJW_TAG_HEX] && !run_break[k+1] && !run_break[k+2];
      one_hex[k] = one[k] ?
          ((tag[(k+1)*TAG_W+`TJW_TAG_THREE] && tag[(k+2)*TAG_W+`TJW_TAG_DECIMAL]) ||
          (tag[(k+1)*TAG_W+`TJW_TAG_FOUR_SIX] && tag[(k+2)*TAG_W+`TJW_TAG_ONE_SIX])) :
          tag[k*TAG_W+`TJW_TAG_HEX];
      one_percent[k] = tag[k*TAG_W+`TJW_TAG_PERCENT] &&
          (!one[k] || (tag[(k+1)*TAG_W+`TJW_TAG_TWO] && tag[(k+2)*TAG_W+`TJW_TAG_FIVE]));
    end
  end

  assign level_one     = one[LANES-1:0];
  assign level_one_hex = one_hex[LANES-1:0];

  // Level 2, by where the first level-1 byte and the second one end
  always @* begin
    for (k = 0; k < LANES; k = k + 1) begin
      level_two[k] = 1'b0;
      if (nested && one_percent[k] && open[k]) begin
        if (!one[k]) begin
          if (!one[k+1]) begin
            level_two[k] = one_hex[k+1] && one_hex[k+2] && !run_break[k+1] && !run_break[k+2];
          end else begin
            level_two[k] = one_hex[k+1] && one_hex[k+4] && !run_break[k+1] && !run_break[k+4];
          end
        end else begin
          if (!one[k+3]) begin
            level_two[k] = one_hex[k+3] && one_hex[k+4] && !run_break[k+3] && !run_break[k+4];
          end else begin
            level_two[k] = one_hex[k+3] && one_hex[k+6] && !run_break[k+3] && !run_break[k+6];
          end
        end
      end
    end
  end

endmodule
