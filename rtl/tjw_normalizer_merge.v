// Chunk assembly: the tail's surviving bytes first, then the beat's bytes,
// already packed among themselves, moved down by the lanes the tail's
// escapes took from the beat or up by the tail bytes that survived.

`include "tjw_defs.vh"

module tjw_normalizer_merge (
    input wire        [                       8*8-1:0] tail_data,
    input wire        [                         8-1:0] tail_alive,
    input wire        [                `TJW_SEC_W-1:0] tail_section,
    input wire                                         tail_image,
    input wire                                         tail_no_dict,
    input wire signed [                           4:0] tail_shift,
    input wire                                         held_in_tail,
    input wire        [                           3:0] held_length,
    input wire        [         `TJW_BEAT_BYTES*8-1:0] beat_data,
    input wire        [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] beat_section,
    input wire        [           `TJW_BEAT_BYTES-1:0] beat_image,
    input wire        [           `TJW_BEAT_BYTES-1:0] beat_no_dict,
    input wire        [              9*`TJW_POS_W-1:0] beat_kept,
    input wire        [   `TJW_MARKERS*`TJW_POS_W-1:0] mark_kept,

    output reg [                   40*8-1:0] out_data,
    output reg [          40*`TJW_SEC_W-1:0] out_section,
    output reg [                     40-1:0] out_image,
    output reg [                     40-1:0] out_no_dict,
    output reg [             `TJW_POS_W-1:0] out_count,
    output reg [`TJW_MARKERS*`TJW_POS_W-1:0] out_mark_pos
);

  localparam BYTES = `TJW_BEAT_BYTES;
  localparam SEC_W = `TJW_SEC_W;
  localparam POS_W = `TJW_POS_W;
  localparam TAIL = 8;
  localparam LANES = BYTES + TAIL;

  // Tail survivors packed to the front
  reg     [TAIL*8-1:0] packed_data;
  reg     [       3:0] tail_count;
  reg     [       3:0] ahead;
  integer              i;
  integer              t;
  integer              r;
  integer              m;

  always @* begin
    packed_data = {(TAIL * 8) {1'b0}};
    ahead = 4'd0;
    for (t = 0; t < TAIL; t = t + 1) begin
      for (i = 0; i < TAIL; i = i + 1) begin
        if (tail_alive[t] && (ahead == i[3:0])) begin
          packed_data[i*8+:8] = tail_data[t*8+:8];
        end
      end
      ahead = ahead + {3'b000, tail_alive[t]};
    end
    tail_count = ahead;
  end

  // Beat bytes behind them
  always @* begin
    out_data    = {(LANES * 8) {1'b0}};
    out_section = {(LANES * SEC_W) {1'b0}};
    out_image   = {LANES{1'b0}};
    out_no_dict = {LANES{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      if (i < tail_count) begin
        out_data[i*8+:8]            = (i < TAIL) ? packed_data[(i%TAIL)*8+:8] : 8'd0;
        out_section[i*SEC_W+:SEC_W] = tail_section;
        out_image[i]                = tail_image;
        out_no_dict[i]              = tail_no_dict;
      end else begin
        for (r = -TAIL; r <= TAIL; r = r + 1) begin
          if ((tail_shift == r[4:0]) && (i - r >= 0) && (i - r < BYTES)) begin
            out_data[i*8+:8]            = beat_data[(i-r)*8+:8];
            out_section[i*SEC_W+:SEC_W] = beat_section[(i-r)*SEC_W+:SEC_W];
            out_image[i]                = beat_image[i-r];
            out_no_dict[i]              = beat_no_dict[i-r];
          end
        end
      end
    end
  end

  // Count and marker positions
  wire signed [POS_W+1:0] shift_wide = {{(POS_W - 3) {tail_shift[4]}}, tail_shift};
  reg [POS_W-1:0] beat_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // A count or position is never negative and never above 40
  reg signed [POS_W+1:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    beat_count = {POS_W{1'b0}};
    for (i = 0; i <= TAIL; i = i + 1) begin
      if (held_length == i[3:0]) beat_count = beat_kept[i*POS_W+:POS_W];
    end
    sum = shift_wide + $signed({2'b00, beat_count});
    out_count = held_in_tail ? {{(POS_W - 4) {1'b0}}, tail_count} : sum[POS_W-1:0];
    for (m = 0; m < `TJW_MARKERS; m = m + 1) begin
      sum = shift_wide + $signed({2'b00, mark_kept[m*POS_W+:POS_W]});
      out_mark_pos[m*POS_W+:POS_W] = sum[POS_W-1:0];
    end
  end

endmodule
