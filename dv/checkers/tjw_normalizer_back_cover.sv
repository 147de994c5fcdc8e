// Cover points on the sequences, held tails and stalls of the normalizer's back half

`include "tjw_defs.vh"

module tjw_normalizer_back_cover #(
    parameter IN_LANES = 40
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [           `TJW_NORM_W-1:0] norm_ctrl,
    input logic                              k_load,
    input logic                              k_move,
    input logic [         IN_LANES*10*8-1:0] chunk_window,
    input logic [              IN_LANES-1:0] chunk_decode,
    input logic [                9*10*8-1:0] tail_window,
    input logic [                       8:0] tail_decode,
    input logic [                       3:0] tail_length,
    input logic                              tail_pending,
    input logic [            `TJW_SEC_W-1:0] tail_section,
    input logic [            `TJW_SEC_W-1:0] first_section,
    input logic [            `TJW_POS_W-1:0] k_count,
    input logic                              k_mark_zero,
    input logic                              k_last,
    input logic                              k_close,
    input logic                              k_hold,
    input logic [            `TJW_SEC_W-1:0] k_hold_section,
    input logic [                       3:0] state_length,
    input logic [                       3:0] next_length,
    input logic [          `TJW_MARKERS-1:0] k_mark_valid,
    input logic [`TJW_MARKERS*`TJW_MK_W-1:0] k_mark,
    input logic                              ev_norm_stall
);

  localparam TAIL = 9;
  localparam WINDOW = 10;

  // Sequence kinds
  localparam LT = 0;
  localparam GT = 1;
  localparam AMP = 2;
  localparam QUOT = 3;
  localparam APOS = 4;
  localparam DECIMAL = 5;
  localparam HEX = 6;
  localparam OVERLONG_TWO = 7;
  localparam OVERLONG_THREE = 8;
  localparam OVERLONG_FOUR = 9;
  localparam KINDS = 10;

  // Run ends that flush a held tail
  localparam BY_MARKER = 0;
  localparam BY_CLOSE = 1;
  localparam BY_SECTION = 2;

  function automatic int kind(input logic [31:0] head);
    logic [7:0] b0, b1, b2;
    b0   = head[7:0];
    b1   = head[15:8];
    b2   = head[23:16];
    kind = -1;
    if (b0 == 8'hC0 || b0 == 8'hC1) kind = OVERLONG_TWO;
    if (b0 == 8'hE0) kind = OVERLONG_THREE;
    if (b0 == 8'hF0) kind = OVERLONG_FOUR;
    if (b0 == "&") begin
      case (b1)
        "l": kind = LT;
        "g": kind = GT;
        "q": kind = QUOT;
        "a": kind = (b2 == "m") ? AMP : APOS;
        "#": kind = (b2 == "x" || b2 == "X") ? HEX : DECIMAL;
        default: kind = -1;
      endcase
    end
  endfunction

  logic [KINDS-1:0] decoded;
  logic [KINDS-1:0] decoded_from_tail;

  always_comb begin
    decoded = '0;
    decoded_from_tail = '0;
    for (int l = 0; l < IN_LANES; l++) begin
      if (k_load && chunk_decode[l] && kind(chunk_window[l*WINDOW*8+:32]) >= 0) begin
        decoded[kind(chunk_window[l*WINDOW*8+:32])] = 1'b1;
      end
    end
    for (int l = 0; l < TAIL; l++) begin
      if (k_move && tail_decode[l] && kind(tail_window[l*WINDOW*8+:32]) >= 0) begin
        decoded[kind(tail_window[l*WINDOW*8+:32])] = 1'b1;
        decoded_from_tail[kind(tail_window[l*WINDOW*8+:32])] = 1'b1;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < KINDS; g++) begin : g_kind
      c_decoded :
      cover property (@(posedge clk) disable iff (!rst_n) decoded[g]);

      c_decoded_from_tail :
      cover property (@(posedge clk) disable iff (!rst_n) decoded_from_tail[g]);
    end
  endgenerate

  // Held tails ended by each kind of run end, at each length
  wire flushed = k_move && (tail_length != 0) && !tail_pending;
  // A section change is seen in the chunk's first lane, or behind an empty
  // chunk in the bytes the front half holds back
  wire [2:0] flush_cause = {
    !k_mark_zero && ((k_count != 0 && first_section != tail_section) ||
                     (k_count == 0 && k_hold && k_hold_section != tail_section)),
    !k_mark_zero && k_count == 0 && k_last && k_close,
    k_mark_zero
  };

  genvar length;
  genvar cause;
  generate
    for (length = 1; length <= TAIL; length++) begin : g_length
      for (cause = 0; cause < 3; cause++) begin : g_cause
        c_tail_flushed :
        cover property (@(posedge clk) disable iff (!rst_n)
            flushed && tail_length == length && flush_cause[cause]);
      end
    end
  endgenerate

  // Check markers with bytes held behind them, in either half or both
  logic k_check;

  always_comb begin
    k_check = 1'b0;
    for (int m = 0; m < `TJW_MARKERS; m++) begin
      if (k_mark_valid[m] && k_mark[m*`TJW_MK_W+`TJW_MK_CHECK]) k_check = 1'b1;
    end
  end

  c_check_front_tail :
  cover property (@(posedge clk) disable iff (!rst_n) k_move && k_check && k_hold);

  c_check_back_tail :
  cover property (@(posedge clk) disable iff (!rst_n) k_move && k_check && next_length != 0);

  c_check_both_tails :
  cover property (@(posedge clk) disable iff (!rst_n)
      k_move && k_check && k_hold && next_length != 0);

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ev_norm_stall);

  c_overlong_toggled_with_tail :
  cover property (@(posedge clk) disable iff (!rst_n) state_length != 0 && $changed(
      norm_ctrl[`TJW_NORM_UTF8_OVERLONG]
  ));

  c_entity_toggled_with_tail :
  cover property (@(posedge clk) disable iff (!rst_n) state_length != 0 && $changed(
      norm_ctrl[`TJW_NORM_HTML_ENTITY]
  ));

endmodule

bind tjw_normalizer_back tjw_normalizer_back_cover #(
    .IN_LANES(IN_LANES)
) u_back_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .norm_ctrl     (norm_ctrl),
    .k_load        (k_load),
    .k_move        (k_move),
    .chunk_window  (in_window),
    .chunk_decode  (in_decode),
    .tail_window   (tail_window),
    .tail_decode   (tail_decode),
    .tail_length   (tail_length),
    .tail_pending  (tail_still_pending),
    .tail_section  (tail_section),
    .first_section (k_section_reg[2:0]),
    .k_count       (k_count_reg),
    .k_mark_zero   (k_mark_zero_reg),
    .k_last        (k_last_reg),
    .k_close       (k_close_reg),
    .k_hold        (k_hold_reg),
    .k_hold_section(k_hold_section_reg),
    .state_length  (state_reg[75:72]),
    .next_length   (state_next[75:72]),
    .k_mark_valid  (k_mark_valid_reg),
    .k_mark        (k_mark_reg),
    .ev_norm_stall (ev_norm_stall)
);
