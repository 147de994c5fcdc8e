// Percent-decoding where a beat meets the bytes its flow left unfinished.
// The held tail sits right-aligned in eight lanes in front of the beat, so
// tail and beat form one row of lanes with no shift. We decode the escapes
// that start in the tail, and find the new tail among the last eight lanes of
// the row: the bytes from the first '%' whose escape, at either level, more
// bytes of the run could still complete or change.

`include "tjw_defs.vh"
`include "tjw_normalizer.vh"

module tjw_normalizer_decode #(
    parameter HOLD_W = 74
) (
    input wire [HOLD_W-1:0] hold_in,
    input wire              nested,
    input wire              flush,

    input wire [    `TJW_POS_W-1:0] in_count,
    input wire [           8*8-1:0] in_data,
    input wire [  8*`TJW_TAG_W-1:0] in_tag,
    input wire [    `TJW_SEC_W-1:0] in_first_section,
    input wire [             8-1:0] in_run_break,
    input wire [             8-1:0] in_escape_one,
    input wire [`TJW_NORM_NEXT-1:0] in_level_one_hex,
    input wire [           8*4-1:0] in_value,
    input wire [           8*8-1:0] in_window_data,
    input wire [  8*`TJW_TAG_W-1:0] in_window_tag,
    input wire [             8-1:0] in_window_break,
    input wire [    `TJW_SEC_W-1:0] in_last_section,
    input wire                      in_last_image,
    input wire                      in_last_no_dict,
    input wire [  `TJW_MARKERS-1:0] in_mark_end,
    input wire [  `TJW_MARKERS-1:0] in_mark_encoded,
    input wire                      in_encoded_after,

    output reg        [         8*8-1:0] tail_data,
    output reg        [           8-1:0] tail_alive,
    output wire       [  `TJW_SEC_W-1:0] tail_section,
    output wire                          tail_image,
    output wire                          tail_no_dict,
    output reg signed [             4:0] tail_shift,
    output reg        [             3:0] held_length,
    output wire                          held_in_tail,
    output reg        [`TJW_MARKERS-1:0] out_mark_encoded,
    output reg        [      HOLD_W-1:0] hold_out
);

  localparam SEC_W = `TJW_SEC_W;
  localparam POS_W = `TJW_POS_W;
  localparam TAIL = 8;
  localparam ROW = 2 * TAIL;
  localparam TAG_W = `TJW_TAG_W;

  // Held tail fields
  localparam HOLD_DATA = 0;
  localparam HOLD_LENGTH = HOLD_DATA + TAIL * 8;
  localparam HOLD_SECTION = HOLD_LENGTH + 4;
  localparam HOLD_IMAGE = HOLD_SECTION + SEC_W;
  localparam HOLD_NO_DICT = HOLD_IMAGE + 1;
  localparam HOLD_ENCODED = HOLD_NO_DICT + 1;

  /* verilator lint_off UNUSEDSIGNAL */
  // Hex digits differ in bits 6 and 3:0 only
  function [3:0] hex_value;
    input [7:0] value;
    begin
      hex_value = value[3:0] + (value[6] ? 4'd9 : 4'd0);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [3:0] hold_length = hold_in[HOLD_LENGTH+:4];
  wire [SEC_W-1:0] hold_section = hold_in[HOLD_SECTION+:SEC_W];
  wire hold_encoded = hold_in[HOLD_ENCODED];
  wire hold_open = hold_section != `TJW_SEC_SEP;
  wire beat_empty = in_count == {POS_W{1'b0}};

  // An empty beat that ends no run leaves the tail as it is, so that a
  // change of NORM_CTRL never lets an expire beat carry bytes
  wire keep = beat_empty && !flush;

  // Classes of the held bytes
  wire [TAIL*TAG_W-1:0] hold_tag;

  tjw_normalizer_classes #(
      .LANES(TAIL)
  ) u_classes (
      .data(hold_in[HOLD_DATA+:TAIL*8]),
      .tag (hold_tag)
  );

  // Row of tail and beat lanes
  reg [ROW*8-1:0] row_data;
  reg [ROW*TAG_W-1:0] row_tag;
  reg [ROW-1:0] row_break;
  reg [TAIL-1:0] tail_valid;
  integer t;

  always @* begin
    row_data = {in_data, hold_in[HOLD_DATA+:TAIL*8]};
    row_tag = {in_tag, {(TAIL * TAG_W) {1'b0}}};
    row_break = {in_run_break[TAIL-1:1], 1'b0, {TAIL{1'b0}}};
    row_break[TAIL] = in_run_break[0] || (in_first_section != hold_section);
    for (t = 0; t < TAIL; t = t + 1) begin
      tail_valid[t] = ({1'b0, t[3:0]} + {1'b0, hold_length}) >= TAIL;
      if (tail_valid[t]) begin
        row_tag[t*TAG_W+:TAG_W] = hold_tag[t*TAG_W+:TAG_W];
      end
    end
  end

  // Escapes that start in the tail. The beat's level-1 results come from the
  // scan stage.
  wire [TAIL-1:0] tail_one;
  /* verilator lint_off UNUSEDSIGNAL */
  // Level-1 hex flags only feed the level-2 test
  wire [TAIL-1:0] tail_one_hex;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TAIL-1:0] two;

  tjw_normalizer_escape #(
      .LANES(TAIL)
  ) u_escape (
      .tag          (row_tag[(TAIL+2)*TAG_W-1:0]),
      .run_break    (row_break[TAIL+`TJW_NORM_NEXT-1:0]),
      .open         ({TAIL{hold_open}}),
      .nested       (nested),
      .next_one     (in_escape_one[`TJW_NORM_NEXT-1:0]),
      .next_one_hex (in_level_one_hex),
      .level_one    (tail_one),
      .level_one_hex(tail_one_hex),
      .level_two    (two)
  );

  // Level-1 values of the row, and the tail's decoded bytes
  reg [ROW+8-1:0] one;
  reg [(ROW+8)*4-1:0] value;
  reg [TAIL-1:0] consumed;
  reg [3:0] high;
  reg [3:0] low;

  always @* begin
    one   = {8'd0, in_escape_one, tail_one};
    value = {32'd0, in_value, {(TAIL * 4) {1'b0}}};
    for (t = 0; t < TAIL; t = t + 1) begin
      if (one[t]) begin
        value[t*4+:4] = row_data[(t+2)*8+:4] + (row_tag[(t+1)*TAG_W+`TJW_TAG_THREE] ? 4'd0 : 4'd9);
      end else begin
        value[t*4+:4] = hex_value(row_data[t*8+:8]);
      end
    end
  end

  always @* begin
    consumed = {TAIL{1'b0}};
    for (t = 0; t < TAIL; t = t + 1) begin
      high = one[t] ? value[(t+3)*4+:4] : value[(t+1)*4+:4];
      case ({
        one[t], one[t] ? one[t+3] : one[t+1]
      })
        2'b00:   low = value[(t+2)*4+:4];
        2'b01:   low = value[(t+4)*4+:4];
        2'b10:   low = value[(t+4)*4+:4];
        default: low = value[(t+6)*4+:4];
      endcase
      if (two[t]) begin
        tail_data[t*8+:8] = {high, low};
      end else if (one[t]) begin
        tail_data[t*8+:8] = {hex_value(row_data[(t+1)*8+:8]), hex_value(row_data[(t+2)*8+:8])};
      end else begin
        tail_data[t*8+:8] = row_data[t*8+:8];
      end

      if (one[t]) begin
        if (t + 1 < TAIL) consumed[t+1] = 1'b1;
        if (t + 2 < TAIL) consumed[t+2] = 1'b1;
      end
      if (two[t]) begin
        case ({
          one[t], one[t] ? one[t+3] : one[t+1]
        })
          2'b00: begin
            if (t + 1 < TAIL) consumed[t+1] = 1'b1;
            if (t + 2 < TAIL) consumed[t+2] = 1'b1;
          end
          2'b01: begin
            if (t + 1 < TAIL) consumed[t+1] = 1'b1;
            if (t + 4 < TAIL) consumed[t+4] = 1'b1;
          end
          2'b10: begin
            if (t + 3 < TAIL) consumed[t+3] = 1'b1;
            if (t + 4 < TAIL) consumed[t+4] = 1'b1;
          end
          default: begin
            if (t + 3 < TAIL) consumed[t+3] = 1'b1;
            if (t + 6 < TAIL) consumed[t+6] = 1'b1;
          end
        endcase
      end
    end
  end

  // Last eight lanes of the row. A beat of fewer than eight bytes mixes
  // them from the tail and the beat.
  wire short_beat = in_count < TAIL;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low eight lanes of each shift are read
  wire [ROW*8-1:0] mixed_data = row_data >> (in_count[2:0] * 8);
  wire [ROW*TAG_W-1:0] mixed_tag = row_tag >> (in_count[2:0] * TAG_W);
  wire [ROW-1:0] mixed_break = row_break >> in_count[2:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TAIL*8-1:0] window_data = short_beat ? mixed_data[TAIL*8-1:0] : in_window_data;
  wire [TAIL*TAG_W-1:0] window_tag = short_beat ? mixed_tag[TAIL*TAG_W-1:0] : in_window_tag;
  wire [TAIL-1:0] window_break = short_beat ? mixed_break[TAIL-1:0] : in_window_break;
  wire [SEC_W-1:0] last_section = beat_empty ? hold_section : in_last_section;
  wire last_image = beat_empty ? hold_in[HOLD_IMAGE] : in_last_image;
  wire last_no_dict = beat_empty ? hold_in[HOLD_NO_DICT] : in_last_no_dict;

  // Pending sequences in the window. Lane 8 is the end of the row.
  reg [2*TAIL-1:0] w_percent;
  reg [2*TAIL-1:0] w_hex;
  reg [2*TAIL-1:0] w_two;
  reg [2*TAIL-1:0] w_five;
  reg [2*TAIL-1:0] w_three;
  reg [2*TAIL-1:0] w_four_six;
  reg [2*TAIL-1:0] w_decimal;
  reg [2*TAIL-1:0] w_one_six;
  reg [2*TAIL-1:0] w_one;
  reg [2*TAIL-1:0] w_complete_hex;
  reg [2*TAIL-1:0] w_open;
  reg [TAIL-1:0] in_last_run;
  reg [TAIL-1:0] pending;
  reg w_decided_percent;
  reg [3:0] first;
  reg [3:0] second;
  integer w;

  always @* begin
    w_percent  = {(2 * TAIL) {1'b0}};
    w_hex      = {(2 * TAIL) {1'b0}};
    w_two      = {(2 * TAIL) {1'b0}};
    w_five     = {(2 * TAIL) {1'b0}};
    w_three    = {(2 * TAIL) {1'b0}};
    w_four_six = {(2 * TAIL) {1'b0}};
    w_decimal  = {(2 * TAIL) {1'b0}};
    w_one_six  = {(2 * TAIL) {1'b0}};
    for (w = 0; w < TAIL; w = w + 1) begin
      w_percent[w]  = window_tag[w*TAG_W+`TJW_TAG_PERCENT];
      w_hex[w]      = window_tag[w*TAG_W+`TJW_TAG_HEX];
      w_two[w]      = window_tag[w*TAG_W+`TJW_TAG_TWO];
      w_five[w]     = window_tag[w*TAG_W+`TJW_TAG_FIVE];
      w_three[w]    = window_tag[w*TAG_W+`TJW_TAG_THREE];
      w_four_six[w] = window_tag[w*TAG_W+`TJW_TAG_FOUR_SIX];
      w_decimal[w]  = window_tag[w*TAG_W+`TJW_TAG_DECIMAL];
      w_one_six[w]  = window_tag[w*TAG_W+`TJW_TAG_ONE_SIX];
    end

    // Level-1 byte at each lane: complete escape, could still be hex, or
    // the row's end
    w_one          = {(2 * TAIL) {1'b0}};
    w_complete_hex = {(2 * TAIL) {1'b0}};
    w_open         = {(2 * TAIL) {1'b0}};
    w_open[TAIL]   = 1'b1;
    for (w = 0; w < TAIL; w = w + 1) begin
      w_one[w] = w_percent[w] && w_hex[w+1] && w_hex[w+2] && (w + 2 < TAIL);
      w_complete_hex[w] = w_one[w] ? ((w_three[w+1] && w_decimal[w+2]) ||
          (w_four_six[w+1] && w_one_six[w+2])) : w_hex[w];
      w_open[w] = w_percent[w] &&
          ((w == TAIL - 1) || ((w == TAIL - 2) && (w_three[w+1] || w_four_six[w+1])));
    end

    for (w = 0; w < TAIL; w = w + 1) begin
      in_last_run[w] = 1'b1;
      for (t = w + 1; t < TAIL; t = t + 1) begin
        if (window_break[t]) in_last_run[w] = 1'b0;
      end

      if (w + 2 < TAIL) begin
        w_decided_percent = w_percent[w] && (!w_one[w] || (w_two[w+1] && w_five[w+2]));
      end else if (w + 2 == TAIL) begin
        w_decided_percent = w_percent[w] && !w_hex[w+1];
      end else begin
        w_decided_percent = 1'b0;
      end
      first = w[3:0] + (w_one[w] ? 4'd3 : 4'd1);
      second = first + (((first < TAIL) && w_one[first]) ? 4'd3 : 4'd1);

      pending[w] = in_last_run[w] && (last_section != `TJW_SEC_SEP) && w_percent[w] &&
          ((w == TAIL - 1) || ((w == TAIL - 2) && w_hex[w+1]) || (nested && w_decided_percent &&
          (w_open[first] || (w_complete_hex[first] && (first < TAIL) && w_open[second]))));
    end
  end

  // New tail length
  reg [3:0] pending_length;

  always @* begin
    pending_length = 4'd0;
    for (w = TAIL - 1; w >= 0; w = w - 1) begin
      if (pending[w]) pending_length = TAIL[3:0] - w[3:0];
    end
    if (keep) begin
      held_length = hold_length;
    end else if (flush) begin
      held_length = 4'd0;
    end else begin
      held_length = pending_length;
    end
  end

  // Surviving tail lanes and the net lanes the tail adds in front of the beat
  wire [POS_W:0] held_over = {3'b000, held_length} - {1'b0, in_count};
  assign held_in_tail = !held_over[POS_W] && (held_over != {(POS_W + 1) {1'b0}});

  reg [3:0] tail_escapes;

  always @* begin
    tail_escapes = 4'd0;
    for (t = 0; t < TAIL; t = t + 1) begin
      tail_alive[t] = tail_valid[t] && !consumed[t] &&
          !(held_in_tail && (({1'b0, t[3:0]} + {1'b0, held_over[3:0]}) >= TAIL));
      tail_escapes = tail_escapes + {3'b000, one[t]} + {3'b000, two[t]};
    end
    tail_shift = $signed({1'b0, hold_length}) - $signed({tail_escapes, 1'b0});
  end

  assign tail_section = hold_section;
  assign tail_image   = hold_in[HOLD_IMAGE];
  assign tail_no_dict = hold_in[HOLD_NO_DICT];

  // ENCODED of each marker and of the request left open. The held state
  // belongs to every marker up to the first request end, checks included.
  // A tail that stays as it was decodes nothing.
  wire tail_encoded = !keep && (|two);
  reg ended;
  integer m;

  always @* begin
    ended = 1'b0;
    for (m = 0; m < `TJW_MARKERS; m = m + 1) begin
      out_mark_encoded[m] = in_mark_encoded[m] || (!ended && (hold_encoded || tail_encoded));
      ended = ended || in_mark_end[m];
    end

    hold_out = {HOLD_W{1'b0}};
    hold_out[HOLD_DATA+:TAIL*8] = window_data;
    hold_out[HOLD_LENGTH+:4] = held_length;
    hold_out[HOLD_SECTION+:SEC_W] = last_section;
    hold_out[HOLD_IMAGE] = last_image;
    hold_out[HOLD_NO_DICT] = last_no_dict;
    hold_out[HOLD_ENCODED] = in_encoded_after || (!ended && (hold_encoded || tail_encoded));
    if (keep) begin
      hold_out = hold_in;
    end
  end

endmodule
