// Percent-decoding and case folding of one compacted beat.
// We put the held bytes of an unfinished escape in front of the beat, so an
// escape decodes the same wherever a beat or segment end cuts it. Every '%'
// followed by two hex digits of one run is an escape, and a '%' that may still
// become one at the end of the beat is held back for the next beat.

`include "tjw_defs.vh"

module tjw_normalizer_decode #(
    parameter HOLD_W = 15
) (
    input  wire [                   `TJW_DATA_W-1:0] in_data,
    input  wire [    `TJW_BEAT_BYTES*`TJW_SEC_W-1:0] in_section,
    input  wire [               `TJW_BEAT_BYTES-1:0] in_image,
    input  wire [               `TJW_BEAT_BYTES-1:0] in_no_dict,
    input  wire [                    `TJW_POS_W-1:0] in_count,
    input  wire [             `TJW_BEAT_BYTES*2-1:0] in_kind,
    input  wire [                 `TJW_BEAT_BYTES:0] in_break,
    input  wire [                 `TJW_BEAT_BYTES:0] in_mark_at,
    input  wire [        `TJW_MARKERS*`TJW_MK_W-1:0] in_mark,
    input  wire                                      flush,
    input  wire [                        HOLD_W-1:0] hold_in,
    output reg  [         (`TJW_BEAT_BYTES+2)*8-1:0] out_data,
    output wire [(`TJW_BEAT_BYTES+2)*`TJW_SEC_W-1:0] out_section,
    output wire [             `TJW_BEAT_BYTES+2-1:0] out_image,
    output wire [             `TJW_BEAT_BYTES+2-1:0] out_no_dict,
    output reg  [             `TJW_BEAT_BYTES+2-1:0] out_alive,
    output wire                                      out_front_escape,
    output reg  [        `TJW_MARKERS*`TJW_MK_W-1:0] out_mark,
    output reg  [                        HOLD_W-1:0] hold_out
);

  localparam BYTES = `TJW_BEAT_BYTES;
  localparam LANES = BYTES + 2;
  localparam SEC_W = `TJW_SEC_W;
  localparam POS_W = `TJW_POS_W;
  localparam MK_W = `TJW_MK_W;
  localparam POS_LANES = 1 << POS_W;
  localparam PERCENT = 8'h25;

  // Held escape fields
  localparam HOLD_COUNT = 0;
  localparam HOLD_DIGIT = 2;
  localparam HOLD_SECTION = 10;
  localparam HOLD_IMAGE = 13;
  localparam HOLD_NO_DICT = 14;

  function is_hex;
    input [7:0] value;
    begin
      is_hex = ((value >= 8'h30) && (value <= 8'h39)) || ((value >= 8'h41) && (value <= 8'h46)) ||
          ((value >= 8'h61) && (value <= 8'h66));
    end
  endfunction

  function [3:0] hex_value;
    input [7:0] value;
    begin
      if (value <= 8'h39) begin
        hex_value = value[3:0];
      end else begin
        hex_value = value[3:0] + 4'd9;
      end
    end
  endfunction

  wire [1:0] hold_count = hold_in[HOLD_COUNT+:2];
  wire [7:0] hold_digit = hold_in[HOLD_DIGIT+:8];
  wire [SEC_W-1:0] hold_section = hold_in[HOLD_SECTION+:SEC_W];
  wire [31:0] hold_wide = {30'd0, hold_count};

  reg [LANES*8-1:0] lane_data;
  reg [LANES*SEC_W-1:0] lane_section;
  reg [LANES-1:0] lane_image;
  reg [LANES-1:0] lane_no_dict;
  reg [LANES-1:0] lane_hex;
  reg [LANES-1:0] lane_pct;
  wire [31:0] count_wide = {{(32 - POS_W) {1'b0}}, in_count};
  reg [LANES+1:0] before_end;
  wire [POS_LANES-1:0] mark_at_pad = {{(POS_LANES - BYTES - 1) {1'b0}}, in_mark_at};
  wire mark_at_end = mark_at_pad[in_count];
  reg [POS_W-1:0] out_mark_pos;
  reg [LANES-1:0] run_break;
  reg [LANES-1:0] escape;
  reg [LANES-1:0] consumed;
  reg [LANES-1:0] tail_one;
  reg [LANES-1:0] tail_two;
  reg hold_one;
  reg hold_two;
  integer k;
  integer m;

  // Beat lanes moved behind the held bytes. Shifts keep every read in range.
  wire [LANES*8-1:0] beat_data = {{(2 * 8) {1'b0}}, in_data} << (hold_count * 8);
  wire [LANES*SEC_W-1:0] beat_section = {{(2 * SEC_W) {1'b0}}, in_section} << (hold_count * SEC_W);
  wire [LANES-1:0] beat_image = {2'b00, in_image} << hold_count;
  wire [LANES-1:0] beat_no_dict = {2'b00, in_no_dict} << hold_count;
  wire [LANES*2-1:0] beat_kind = {4'b0000, in_kind} << (hold_count * 2);
  wire [LANES-1:0] beat_break = {1'b0, in_break} << hold_count;

  // Held bytes go in front of the beat
  always @* begin
    lane_data    = beat_data;
    lane_section = beat_section;
    lane_image   = beat_image;
    lane_no_dict = beat_no_dict;
    for (k = 0; k < LANES; k = k + 1) begin
      if (k < hold_wide) begin
        lane_data[k*8+:8]            = (k == 0) ? PERCENT : hold_digit;
        lane_section[k*SEC_W+:SEC_W] = hold_section;
        lane_image[k]                = hold_in[HOLD_IMAGE];
        lane_no_dict[k]              = hold_in[HOLD_NO_DICT];
      end
    end
  end

  // Run breaks (a section change or a request end between two lanes) and
  // digit and percent flags. Those of the beat's own lanes come precomputed
  // and only move behind the held bytes.
  always @* begin
    for (k = 0; k < LANES; k = k + 1) begin
      if (k < hold_wide) begin
        lane_hex[k] = (k != 0) && is_hex(hold_digit);
        lane_pct[k] = (k == 0) || (hold_digit == PERCENT);
      end else begin
        lane_hex[k] = beat_kind[k*2];
        lane_pct[k] = beat_kind[k*2+1];
      end
      run_break[k] = (k == 0) || beat_break[k] ||
          ((k == hold_wide) && (in_section[0+:SEC_W] != hold_section));
    end
  end

  // Lanes before the end of the chunk. We compare each lane with the beat's
  // own count for every held length, rather than add the two first, to keep
  // the held length a plain select in the held-escape loop.
  always @* begin
    for (k = 0; k <= LANES + 1; k = k + 1) begin
      case (hold_count)
        2'd1:    before_end[k] = (k < 1) || (k - 1 < count_wide);
        2'd2:    before_end[k] = (k < 2) || (k - 2 < count_wide);
        default: before_end[k] = (k < count_wide);
      endcase
    end
  end

  // Escapes, and a possible escape at the tail
  always @* begin
    escape   = {LANES{1'b0}};
    tail_one = {LANES{1'b0}};
    tail_two = {LANES{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      if (lane_pct[k] && (lane_section[k*SEC_W+:SEC_W] != `TJW_SEC_SEP)) begin
        if (k + 2 < LANES) begin
          escape[k] = before_end[k+2] && lane_hex[k+1] && lane_hex[k+2] && !run_break[k+1] &&
              !run_break[k+2];
        end
        if (k + 1 < LANES) begin
          tail_two[k] = before_end[k+1] && !before_end[k+2] && lane_hex[k+1] && !run_break[k+1];
        end
        tail_one[k] = before_end[k] && !before_end[k+1];
      end
    end
    hold_one = !flush && !mark_at_end && (|tail_one);
    hold_two = !flush && !mark_at_end && (|tail_two);
    consumed = {escape[LANES-3:0], 2'b00} | {escape[LANES-2:0], 1'b0};
    for (k = 0; k < LANES; k = k + 1) begin
      out_alive[k] = before_end[k] && !consumed[k] && !(hold_one && !before_end[k+1]) &&
          !(hold_two && !before_end[k+2]);
    end
  end

  // Decoded and folded values
  always @* begin
    for (k = 0; k < LANES; k = k + 1) begin
      out_data[k*8+:8] = lane_data[k*8+:8];
      if ((k + 2 < LANES) && escape[k]) begin
        out_data[k*8+:8] = {hex_value(lane_data[(k+1)*8+:8]), hex_value(lane_data[(k+2)*8+:8])};
      end
      if ((lane_section[k*SEC_W+:SEC_W] != `TJW_SEC_SEP) && (out_data[k*8+:8] >= 8'h41) &&
          (out_data[k*8+:8] <= 8'h5A)) begin
        out_data[k*8+5] = 1'b1;
      end
    end
  end

  // Markers move behind the held bytes
  always @* begin
    out_mark = in_mark;
    for (m = 0; m < `TJW_MARKERS; m = m + 1) begin
      out_mark_pos = in_mark[m*MK_W+:POS_W] + {{(POS_W - 2) {1'b0}}, hold_count};
      if (out_mark_pos > LANES[POS_W-1:0]) begin
        out_mark_pos = LANES[POS_W-1:0];
      end
      out_mark[m*MK_W+:POS_W] = out_mark_pos;
    end
  end

  assign out_section = lane_section;
  assign out_front_escape = escape[0];
  assign out_image = lane_image;
  assign out_no_dict = lane_no_dict;

  // Next held escape. At most one lane can start it, so the lanes are merged
  // with an OR rather than a priority chain.
  always @* begin
    hold_out = {HOLD_W{1'b0}};
    hold_out[HOLD_COUNT+:2] = {hold_two, hold_one};
    for (k = 0; k < LANES; k = k + 1) begin
      if (k + 1 < LANES) begin
        hold_out[HOLD_DIGIT+:8] = hold_out[HOLD_DIGIT+:8] |
            (lane_data[(k+1)*8+:8] & {8{hold_two && tail_two[k]}});
      end
      hold_out[HOLD_SECTION+:SEC_W] = hold_out[HOLD_SECTION+:SEC_W] |
          (lane_section[k*SEC_W+:SEC_W] & {SEC_W{(hold_two && tail_two[k]) || (hold_one && tail_one[k])}});
      hold_out[HOLD_IMAGE] = hold_out[HOLD_IMAGE] |
          (lane_image[k] && ((hold_two && tail_two[k]) || (hold_one && tail_one[k])));
      hold_out[HOLD_NO_DICT] = hold_out[HOLD_NO_DICT] |
          (lane_no_dict[k] && ((hold_two && tail_two[k]) || (hold_one && tail_one[k])));
    end
  end

endmodule
