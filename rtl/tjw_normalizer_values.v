// Decoded bytes, dead lanes and escape counts of one beat's own escapes,
// ahead of the decode stage. An escape writes its byte to its first lane and
// kills the lanes of its other bytes. The last eight lanes of the beat are
// picked out here too, because that is where a held tail can start.

`include "tjw_defs.vh"
`include "tjw_normalizer.vh"

module tjw_normalizer_values (
    input wire [               `TJW_DATA_W-1:0] in_data,
    input wire [`TJW_BEAT_BYTES*`TJW_TAG_W-1:0] in_tag,
    input wire [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] in_section,
    input wire [           `TJW_BEAT_BYTES-1:0] in_image,
    input wire [           `TJW_BEAT_BYTES-1:0] in_no_dict,
    input wire [                `TJW_POS_W-1:0] in_count,
    input wire [           `TJW_BEAT_BYTES-1:0] in_run_break,
    input wire [             `TJW_BEAT_BYTES:0] in_mark_at,
    input wire [           `TJW_BEAT_BYTES-1:0] in_escape_one,
    input wire [           `TJW_BEAT_BYTES-1:0] in_escape_two,
    input wire [              `TJW_MARKERS-1:0] in_mark_valid,
    input wire [    `TJW_MARKERS*`TJW_MK_W-1:0] in_mark,

    output reg  [                   `TJW_DATA_W-1:0] out_data,
    output reg  [               `TJW_BEAT_BYTES-1:0] out_alive,
    output wire [(`TJW_BEAT_BYTES+1)*`TJW_POS_W-1:0] out_before,
    output reg  [                           8*4-1:0] out_first_value,
    output wire [                           8*8-1:0] out_window_data,
    output wire [                  8*`TJW_TAG_W-1:0] out_window_tag,
    output wire [                             8-1:0] out_window_break,
    output wire [                    `TJW_SEC_W-1:0] out_last_section,
    output wire                                      out_last_image,
    output wire                                      out_last_no_dict,
    output wire                                      out_mark_at_end,
    output reg  [                  `TJW_MARKERS-1:0] out_mark_encoded,
    output reg                                       out_encoded_after
);

  localparam BYTES = `TJW_BEAT_BYTES;
  localparam SEC_W = `TJW_SEC_W;
  localparam POS_W = `TJW_POS_W;
  localparam MK_W = `TJW_MK_W;
  localparam MARKERS = `TJW_MARKERS;
  localparam POS_LANES = 1 << POS_W;
  localparam TAG_W = `TJW_TAG_W;
  localparam TAIL = 8;
  localparam PAD = 8;

  /* verilator lint_off UNUSEDSIGNAL */
  // Hex digits differ in bits 6 and 3:0 only
  function [3:0] hex_value;
    input [7:0] value;
    begin
      hex_value = value[3:0] + (value[6] ? 4'd9 : 4'd0);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire    [    (BYTES+PAD)*8-1:0] data = {{(PAD * 8) {1'b0}}, in_data};
  wire    [(BYTES+PAD)*TAG_W-1:0] tag = {{(PAD * TAG_W) {1'b0}}, in_tag};
  wire    [        BYTES+PAD-1:0] one = {{PAD{1'b0}}, in_escape_one};
  reg     [        BYTES+PAD-1:0] two;
  reg     [    (BYTES+PAD)*4-1:0] value;
  reg     [            BYTES-1:0] dead;
  reg     [                  3:0] high;
  reg     [                  3:0] low;
  integer                         k;

  // Value of the level-1 byte at each lane, read where it is a hex digit
  always @* begin
    two   = {{PAD{1'b0}}, in_escape_two};
    value = {((BYTES + PAD) * 4) {1'b0}};
    for (k = 0; k < BYTES; k = k + 1) begin
      if (one[k]) begin
        value[k*4+:4] = data[(k+2)*8+:4] + (tag[(k+1)*TAG_W+`TJW_TAG_THREE] ? 4'd0 : 4'd9);
      end else begin
        value[k*4+:4] = hex_value(data[k*8+:8]);
      end
    end
    for (k = 0; k < TAIL; k = k + 1) begin
      out_first_value[k*4+:4] = value[k*4+:4];
    end
  end

  // Decoded bytes and dead lanes
  always @* begin
    for (k = 0; k < BYTES; k = k + 1) begin
      high = one[k] ? value[(k+3)*4+:4] : value[(k+1)*4+:4];
      case ({
        one[k], one[k] ? one[k+3] : one[k+1]
      })
        2'b00:   low = value[(k+2)*4+:4];
        2'b01:   low = value[(k+4)*4+:4];
        2'b10:   low = value[(k+4)*4+:4];
        default: low = value[(k+6)*4+:4];
      endcase
      if (two[k]) begin
        out_data[k*8+:8] = {high, low};
      end else if (one[k]) begin
        out_data[k*8+:8] = {hex_value(data[(k+1)*8+:8]), hex_value(data[(k+2)*8+:8])};
      end else begin
        out_data[k*8+:8] = data[k*8+:8];
      end

      dead[k] = ((k >= 1) && one[k-1]) || ((k >= 2) && one[k-2]);
      if (k >= 1) begin
        dead[k] = dead[k] || (two[k-1] && !one[k-1]);
      end
      if (k >= 2) begin
        dead[k] = dead[k] || (two[k-2] && !one[k-2] && !one[k-1]);
      end
      if (k >= 3) begin
        dead[k] = dead[k] || (two[k-3] && one[k-3]);
      end
      if (k >= 4) begin
        dead[k] = dead[k] || (two[k-4] && (one[k-4] ? !one[k-1] : one[k-3]));
      end
      if (k >= 6) begin
        dead[k] = dead[k] || (two[k-6] && one[k-6] && one[k-3]);
      end
      out_alive[k] = (k < in_count) && !dead[k];
    end
  end

  // Escapes before each lane, both levels, each one killing two lanes
  reg [2*BYTES-1:0] escapes;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the counts at whole lanes are read
  wire [(2*BYTES+1)*POS_W-1:0] escapes_before;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (k = 0; k < BYTES; k = k + 1) begin
      escapes[2*k]   = in_escape_one[k];
      escapes[2*k+1] = in_escape_two[k];
    end
  end

  tjw_normalizer_count #(
      .LANES(2 * BYTES)
  ) u_escapes (
      .mask  (escapes),
      .prefix(escapes_before)
  );

  genvar lane;
  generate
    for (lane = 0; lane <= BYTES; lane = lane + 1) begin : g_before
      assign out_before[lane*POS_W+:POS_W] = escapes_before[2*lane*POS_W+:POS_W];
    end
  endgenerate

  // Last eight lanes, used when the beat holds at least eight bytes
  wire [POS_W-1:0] window_start = in_count - TAIL[POS_W-1:0];
  wire [4:0] last_lane = in_count[4:0] - 1'b1;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low eight lanes of each shift are read
  wire [BYTES*8-1:0] data_shifted = in_data >> (window_start * 8);
  wire [BYTES*TAG_W-1:0] tag_shifted = in_tag >> (window_start * TAG_W);
  wire [BYTES-1:0] break_shifted = in_run_break >> window_start;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [POS_LANES-1:0] mark_at_pad = {{(POS_LANES - BYTES - 1) {1'b0}}, in_mark_at};

  assign out_window_data  = data_shifted[TAIL*8-1:0];
  assign out_window_tag   = tag_shifted[TAIL*TAG_W-1:0];
  assign out_window_break = break_shifted[TAIL-1:0];
  assign out_last_section = in_section[last_lane*SEC_W+:SEC_W];
  assign out_last_image   = in_image[last_lane];
  assign out_last_no_dict = in_no_dict[last_lane];
  assign out_mark_at_end  = mark_at_pad[in_count];

  // Level-2 escapes of each request up to each marker, and of the one left
  // open. A check marker leaves the request open, so only request ends move
  // the start.
  reg [BYTES-1:0] below;
  reg [BYTES-1:0] below_last;
  reg [POS_W-1:0] mark_pos;
  integer m;

  always @* begin
    below_last = {BYTES{1'b0}};
    for (m = 0; m < MARKERS; m = m + 1) begin
      mark_pos = in_mark[m*MK_W+:POS_W];
      for (k = 0; k < BYTES; k = k + 1) begin
        below[k] = k < mark_pos;
      end
      out_mark_encoded[m] = |(in_escape_two & below & ~below_last);
      if (in_mark_valid[m] && !in_mark[m*MK_W+`TJW_MK_CHECK]) begin
        below_last = below;
      end
    end
    out_encoded_after = |(in_escape_two & ~below_last);
  end

endmodule
