// Winning class of one score record under the class thresholds

`include "tjw_defs.vh"

module tjw_winner (
    input  wire [`TJW_SCORES_W-1:0] scores,
    input  wire [`TJW_SCORES_W-1:0] thresh,
    output reg  [ `TJW_CLASSES-1:0] winner,
    output reg  [              2:0] winner_class
);

  localparam CLASSES = `TJW_CLASSES;
  localparam SCORE_W = `TJW_SCORE_W;
  localparam PAIRS = CLASSES * (CLASSES - 1) / 2;

  // Index of the compare of classes high > low in the pair vector
  function integer pair;
    input integer high;
    input integer low;
    begin
      pair = high * (high - 1) / 2 + low;
    end
  endfunction

  // Score compares built from byte compares. Area recovery would otherwise
  // turn each into a 32-bit ripple, which is too slow in front of the skip
  // decision and the verdict FIFO's write enables.
  function [3:0] byte_greater;
    input [SCORE_W-1:0] left;
    input [SCORE_W-1:0] right;
    integer part;
    begin
      for (part = 0; part < 4; part = part + 1) begin
        byte_greater[part] = left[part*8+:8] > right[part*8+:8];
      end
    end
  endfunction

  function [3:0] byte_equal;
    input [SCORE_W-1:0] left;
    input [SCORE_W-1:0] right;
    integer part;
    begin
      for (part = 0; part < 4; part = part + 1) begin
        byte_equal[part] = left[part*8+:8] == right[part*8+:8];
      end
    end
  endfunction

  function at_least;
    input [SCORE_W-1:0] left;
    input [SCORE_W-1:0] right;
    reg [3:0] greater;
    reg [3:0] equal;
    begin
      greater = byte_greater(left, right);
      equal = byte_equal(left, right);
      at_least = greater[3] || equal[3] && (greater[2] || equal[2] &&
          (greater[1] || equal[1] && (greater[0] || equal[0])));
    end
  endfunction

  function above;
    input [SCORE_W-1:0] left;
    input [SCORE_W-1:0] right;
    begin
      above = !at_least(right, left);
    end
  endfunction

  // Thresholds and pairwise compares side by side on the raw scores
  wire [CLASSES-1:0] passed;
  wire [  PAIRS-1:0] raw_greater;

  genvar high;
  genvar low;
  generate
    for (high = 0; high < CLASSES; high = high + 1) begin : g_threshold
      assign passed[high] = at_least(scores[high*SCORE_W+:SCORE_W], thresh[high*SCORE_W+:SCORE_W]);
    end

    for (high = 1; high < CLASSES; high = high + 1) begin : g_high
      for (low = 0; low < high; low = low + 1) begin : g_low
        localparam PAIR = pair(high, low);

        assign raw_greater[PAIR] = above(
            scores[high*SCORE_W+:SCORE_W], scores[low*SCORE_W+:SCORE_W]
        );
      end
    end
  endgenerate

  // Compare of the effective scores, where a score below its threshold
  // counts as zero
  wire [PAIRS-1:0] greater;

  generate
    for (high = 1; high < CLASSES; high = high + 1) begin : g_effective_high
      wire nonzero = |scores[high*SCORE_W+:SCORE_W];

      for (low = 0; low < high; low = low + 1) begin : g_effective_low
        localparam PAIR = pair(high, low);

        assign greater[PAIR] = passed[high] && nonzero && (!passed[low] || raw_greater[PAIR]);
      end
    end
  endgenerate

  // A class wins when it beats every lower class and no higher class beats it
  integer candidate;
  integer other;

  always @(*) begin
    for (candidate = 0; candidate < CLASSES; candidate = candidate + 1) begin
      winner[candidate] = 1'b1;
      for (other = 0; other < CLASSES; other = other + 1) begin
        if (other < candidate) begin
          winner[candidate] = winner[candidate] && greater[pair(candidate, other)];
        end else if (other > candidate) begin
          winner[candidate] = winner[candidate] && !greater[pair(other, candidate)];
        end
      end
    end
    winner_class = 3'd0;
    for (candidate = 0; candidate < CLASSES; candidate = candidate + 1) begin
      if (winner[candidate]) begin
        winner_class = winner_class | candidate[2:0];
      end
    end
  end

endmodule
