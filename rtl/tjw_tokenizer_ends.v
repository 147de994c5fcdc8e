// Token ends of one beat against the carried open token, and the end slots of one output beat.
// Everything that does not depend on the carried token (ends inside the beat,
// their count, token spans and keep flags) arrives precomputed. Here we only
// decide whether byte 0 continues the carried token, and then pick 16 slots out
// of the inner ends with a one-slot shift for the end at position 0. A beat
// with more ends is cut after its 16th end and finished in further cycles.

`include "tjw_defs.vh"

module tjw_tokenizer_ends #(
    parameter CARRY_W = 22
) (
    input  wire [                   `TJW_DATA_W-1:0] in_data,
    input  wire [                    `TJW_POS_W-1:0] in_count,
    input  wire [               `TJW_BEAT_BYTES-1:0] in_token,
    input  wire [               `TJW_BEAT_BYTES-1:0] in_link,
    input  wire                                      in_boundary,
    input  wire [    `TJW_BEAT_BYTES*`TJW_SEC_W-1:0] in_section,
    input  wire [               `TJW_BEAT_BYTES-1:0] in_image,
    input  wire [               `TJW_BEAT_BYTES-1:0] in_no_dict,
    input  wire [                  `TJW_MARKERS-1:0] in_mark_valid,
    input  wire [        `TJW_MARKERS*`TJW_MK_W-1:0] in_mark,
    input  wire [                       CARRY_W-1:0] carry_in,
    input  wire [                   `TJW_MASK_W-1:0] cfg_section_mask,
    input  wire [                 `TJW_BEAT_BYTES:0] in_listed,
    input  wire [(`TJW_BEAT_BYTES+2)*`TJW_POS_W-1:0] in_prefix,
    input  wire [    `TJW_BEAT_BYTES*`TJW_POS_W-1:0] in_span,
    input  wire [               `TJW_BEAT_BYTES-1:0] in_span_keep,
    input  wire [               `TJW_BEAT_BYTES-1:0] in_first_run,
    input  wire [                    `TJW_POS_W-1:0] in_run,
    input  wire [                  `TJW_MARKERS-1:0] in_mark_on_end,
    input  wire [       `TJW_MARKERS*`TJW_POS_W-1:0] in_mark_count,
    input  wire                                      in_tail_open,
    input  wire [                    `TJW_SEC_W-1:0] in_tail_section,
    input  wire                                      in_tail_image,
    input  wire                                      in_tail_no_dict,
    input  wire [                    `TJW_POS_W-1:0] in_tail_span,
    input  wire                                      in_tail_first,
    input  wire [              `TJW_TOKEN_LEN_W-1:0] cfg_min_len,
    input  wire [                    `TJW_POS_W-1:0] skip,
    input  wire [                               2:0] piece,
    input  wire [                 `TJW_BEAT_BYTES:0] in_piece_now,
    input  wire [                 `TJW_BEAT_BYTES:0] in_piece_before,
    input  wire [                               2:0] marks_done,
    output reg  [                   `TJW_DATA_W-1:0] out_data,
    output reg  [               `TJW_BEAT_BYTES-1:0] out_keep,
    output reg  [               `TJW_BEAT_BYTES-1:0] out_member,
    output reg  [               `TJW_BEAT_BYTES-1:0] out_start,
    output reg  [               `TJW_TOKEN_ENDS-1:0] out_end_valid,
    output reg  [     `TJW_TOKEN_ENDS*`TJW_TE_W-1:0] out_end,
    output reg  [                  `TJW_MARKERS-1:0] out_mark_valid,
    output reg  [        `TJW_MARKERS*`TJW_MK_W-1:0] out_mark,
    output wire                                      more,
    output wire [                    `TJW_POS_W-1:0] next_skip,
    output reg  [                               2:0] next_marks_done,
    output reg  [                       CARRY_W-1:0] carry_out
);

  localparam BYTES = `TJW_BEAT_BYTES;
  localparam SEC_W = `TJW_SEC_W;
  localparam POS_W = `TJW_POS_W;
  localparam MK_W = `TJW_MK_W;
  localparam TE_W = `TJW_TE_W;
  localparam LEN_W = `TJW_TOKEN_LEN_W;
  localparam SLOTS = `TJW_TOKEN_ENDS;
  localparam MARKERS = `TJW_MARKERS;
  localparam TE_LEN = 6;

  // Carried token fields
  localparam C_OPEN = 0;
  localparam C_SECTION = 1;
  localparam C_IMAGE = 4;
  localparam C_NO_DICT = 5;
  localparam C_LENGTH = 6;

  function masked_in;
    input [SEC_W-1:0] section;
    input [`TJW_MASK_W-1:0] mask;
    begin
      case (section)
        `TJW_SEC_LINE:  masked_in = mask[`TJW_MASK_LINE];
        `TJW_SEC_URI:   masked_in = mask[`TJW_MASK_URI];
        `TJW_SEC_QUERY: masked_in = mask[`TJW_MASK_QUERY];
        `TJW_SEC_HDR:   masked_in = mask[`TJW_MASK_HDR];
        `TJW_SEC_BODY:  masked_in = mask[`TJW_MASK_BODY];
        default:        masked_in = 1'b0;
      endcase
    end
  endfunction

  wire                          carry_open = carry_in[C_OPEN];
  wire    [          SEC_W-1:0] carry_section = carry_in[C_SECTION+:SEC_W];
  wire    [          LEN_W-1:0] carry_length = carry_in[C_LENGTH+:LEN_W];

  reg                           continues;
  reg     [          BYTES-1:0] starts;
  reg                           end_zero;
  reg                           listed_zero;
  reg     [            LEN_W:0] run_sum;
  reg     [          LEN_W-1:0] run_length;
  reg                           run_keep;
  reg     [      (SLOTS+1)-1:0] pick_valid;
  reg     [(SLOTS+1)*POS_W-1:0] pick_pos;
  reg     [          POS_W-1:0] cut_shifted;
  reg     [          POS_W-1:0] cut_plain;
  reg     [(SLOTS+1)*LEN_W-1:0] pick_length;
  reg     [      (SLOTS+1)-1:0] pick_keep;
  reg     [      (SLOTS+1)-1:0] pick_image;
  reg     [      (SLOTS+1)-1:0] pick_no_dict;
  reg     [      (SLOTS+1)-1:0] pick_first;
  reg     [          POS_W-1:0] pick_span;
  reg     [          POS_W-1:0] cut;
  reg     [    `TJW_DATA_W-1:0] shifted_data;
  reg     [          BYTES-1:0] shifted_member;
  reg     [          BYTES-1:0] shifted_start;
  reg     [          POS_W-1:0] mark_ends;
  reg                           mark_on_end;
  reg     [        MARKERS-1:0] mark_fit;
  reg     [   MARKERS*MK_W-1:0] mark_word;
  reg     [          POS_W-1:0] slot_position;
  reg     [          LEN_W-1:0] slot_length;
  reg                           slot_keep;
  integer                       i;
  integer                       p;
  integer                       k;
  integer                       j;
  integer                       m;

  // Byte 0 against the carried token
  always @* begin
    continues   = in_link[0] && carry_open && (in_section[0+:SEC_W] == carry_section);
    starts      = in_token & ~in_link;
    starts[0]   = in_token[0] && !continues;
    end_zero    = carry_open && ((in_count == 0) ? in_boundary : !continues);
    listed_zero = end_zero && masked_in(carry_section, cfg_section_mask);
  end

  // Length of the carried token where it stops
  always @* begin
    run_sum = {1'b0, carry_length} + {{(LEN_W + 1 - POS_W) {1'b0}}, in_run};
    run_length = run_sum[LEN_W] ? {LEN_W{1'b1}} : run_sum[LEN_W-1:0];
    run_keep = (run_length >= cfg_min_len);
  end

  // Output piece q lists ends 16q to 16q + 15, and candidate k holds the inner
  // end numbered 16q + k - 1. In piece 0, candidate 0 is the end at position 0.
  // There are at most 33 ends, so three pieces. The upper bits of an end's
  // number are matched against the piece a cycle ahead, and here only the low
  // four bits against the constant of each candidate.
  always @* begin
    pick_valid   = {(SLOTS + 1) {1'b0}};
    pick_pos     = {((SLOTS + 1) * POS_W) {1'b0}};
    cut_shifted  = {POS_W{1'b0}};
    cut_plain    = {POS_W{1'b0}};
    pick_length  = {((SLOTS + 1) * LEN_W) {1'b0}};
    pick_keep    = {(SLOTS + 1) {1'b0}};
    pick_image   = {(SLOTS + 1) {1'b0}};
    pick_no_dict = {(SLOTS + 1) {1'b0}};
    pick_first   = {(SLOTS + 1) {1'b0}};
    pick_span    = {POS_W{1'b0}};
    for (k = 0; k <= SLOTS; k = k + 1) begin
      for (p = 1; p <= BYTES; p = p + 1) begin
        if (in_listed[p] && (k == 0 ? in_piece_before[p] : in_piece_now[p]) &&
            (in_prefix[p*POS_W+:4] == k[3:0] - 1'b1)) begin
          pick_valid[k]            = 1'b1;
          pick_pos[k*POS_W+:POS_W] = p[POS_W-1:0];
          if (k == SLOTS - 1) begin
            cut_shifted = p[POS_W-1:0];
          end
          if (k == SLOTS) begin
            cut_plain = p[POS_W-1:0];
          end
          pick_span                   = in_span[(p-1)*POS_W+:POS_W];
          pick_length[k*LEN_W+:LEN_W] = {{(LEN_W - POS_W) {1'b0}}, pick_span};
          pick_keep[k]                = in_span_keep[p-1];
          pick_first[k]               = in_first_run[p-1];
          pick_image[k]               = in_image[p-1];
          pick_no_dict[k]             = in_no_dict[p-1];
        end
      end
    end
    if (piece[0]) begin
      pick_valid[0]         = 1'b1;
      pick_pos[0+:POS_W]    = {POS_W{1'b0}};
      pick_length[0+:LEN_W] = carry_length;
      pick_keep[0]          = (carry_length >= cfg_min_len);
      pick_first[0]         = 1'b0;
      pick_image[0]         = carry_in[C_IMAGE];
      pick_no_dict[0]       = carry_in[C_NO_DICT];
    end
  end

  wire [POS_W-1:0] total = in_prefix[(BYTES+1)*POS_W+:POS_W] + {{(POS_W - 1) {1'b0}}, listed_zero};
  assign more = (piece[0] && (total > SLOTS[POS_W-1:0])) ||
      (piece[1] && (total > 2 * SLOTS[POS_W-1:0]));
  wire [POS_W-1:0] ends_done = piece[1] ? SLOTS[POS_W-1:0] :
                               piece[2] ? 2 * SLOTS[POS_W-1:0] : {POS_W{1'b0}};

  // End slots of this output beat, shifted by one when the end at position 0 is listed
  always @* begin
    out_end_valid = {SLOTS{1'b0}};
    out_end       = {(SLOTS * TE_W) {1'b0}};
    cut           = in_count;
    for (j = 0; j < SLOTS; j = j + 1) begin
      k = listed_zero ? j : j + 1;
      slot_position = pick_pos[k*POS_W+:POS_W] - skip;
      if (pick_first[k] && continues) begin
        slot_length = run_length;
        slot_keep   = run_keep;
      end else begin
        slot_length = pick_length[k*LEN_W+:LEN_W];
        slot_keep   = pick_keep[k];
      end
      if (pick_valid[k]) begin
        out_end_valid[j]                = 1'b1;
        out_end[j*TE_W+:POS_W]          = slot_position;
        out_end[j*TE_W+TE_LEN+:LEN_W]   = slot_length;
        out_end[j*TE_W+`TJW_TE_KEEP]    = slot_keep;
        out_end[j*TE_W+`TJW_TE_IMAGE]   = pick_image[k];
        out_end[j*TE_W+`TJW_TE_NO_DICT] = pick_no_dict[k];
      end
    end
    if (more) begin
      cut = listed_zero ? cut_shifted : cut_plain;
    end
  end

  assign next_skip = cut;

  // Bytes of this output beat, shifted down by skip. With more ends to come, a
  // byte stays in this piece when the ends up to it fit, which we work out for
  // both values of the late end at position 0 and shift along with the bytes.
  localparam LANE_W = 13;
  reg [BYTES*LANE_W-1:0] lane;
  reg [       POS_W-1:0] fit_limit;
  reg [       BYTES-1:0] shifted_by_count;
  reg [       BYTES-1:0] shifted_fit;
  reg [       BYTES-1:0] shifted_fit_shifted;

  always @* begin
    fit_limit = piece[0] ? SLOTS[POS_W-1:0] - 1'b1 : 2 * SLOTS[POS_W-1:0] - 1'b1;
    for (i = 0; i < BYTES; i = i + 1) begin
      lane[i*LANE_W+:LANE_W] = {
        in_prefix[(i+1)*POS_W+:POS_W] < fit_limit,
        in_prefix[(i+1)*POS_W+:POS_W] <= fit_limit,
        i < in_count,
        starts[i] && masked_in(in_section[i*SEC_W+:SEC_W], cfg_section_mask),
        in_token[i] && masked_in(in_section[i*SEC_W+:SEC_W], cfg_section_mask),
        in_data[i*8+:8]
      };
    end
    for (k = 0; k < POS_W - 1; k = k + 1) begin
      if (skip[k]) begin
        lane = lane >> ((1 << k) * LANE_W);
      end
    end
    if (skip[POS_W-1]) begin
      lane = {(BYTES * LANE_W) {1'b0}};
    end
    for (i = 0; i < BYTES; i = i + 1) begin
      shifted_data[i*8+:8]   = lane[i*LANE_W+:8];
      shifted_member[i]      = lane[i*LANE_W+8];
      shifted_start[i]       = lane[i*LANE_W+9];
      shifted_by_count[i]    = lane[i*LANE_W+10];
      shifted_fit[i]         = lane[i*LANE_W+11];
      shifted_fit_shifted[i] = lane[i*LANE_W+12];
    end
  end

  // Lanes of this piece
  always @* begin
    if (!more) begin
      out_keep = shifted_by_count;
    end else if (listed_zero) begin
      out_keep = shifted_fit_shifted;
    end else begin
      out_keep = shifted_fit;
    end
    for (i = 0; i < BYTES; i = i + 1) begin
      out_data[i*8+:8] = shifted_data[i*8+:8] & {8{out_keep[i]}};
    end
    out_member = shifted_member & out_keep;
    out_start  = shifted_start & out_keep;
  end

  // Markers of this output beat, placed after the ends before them. A marker
  // belongs to this piece when the ends up to its position fit in it. Marker
  // positions are sorted, so the markers of a piece are a run starting after
  // those already sent, and the late fit only gates a fixed selection.
  always @* begin
    for (m = 0; m < MARKERS; m = m + 1) begin
      mark_ends = in_mark_count[m*POS_W+:POS_W] + {{(POS_W - 1) {1'b0}}, listed_zero};
      if (in_mark[m*MK_W+:POS_W] == 0) begin
        mark_on_end = listed_zero;
      end else begin
        mark_on_end = in_mark_on_end[m];
      end
      mark_fit[m] = in_mark_valid[m] && (!more || (mark_ends < ends_done + SLOTS[POS_W-1:0]) ||
          ((mark_ends == ends_done + SLOTS[POS_W-1:0]) && mark_on_end));
      mark_word[m*MK_W+:MK_W] = {in_mark[m*MK_W+POS_W+:MK_W-POS_W], mark_ends - ends_done};
    end
    out_mark_valid  = {MARKERS{1'b0}};
    out_mark        = {(MARKERS * MK_W) {1'b0}};
    next_marks_done = marks_done;
    for (j = 0; j < MARKERS; j = j + 1) begin
      for (m = j; m < MARKERS; m = m + 1) begin
        if ((m - j == {29'd0, marks_done}) && mark_fit[m]) begin
          out_mark_valid[j]      = 1'b1;
          out_mark[j*MK_W+:MK_W] = mark_word[m*MK_W+:MK_W];
        end
      end
    end
    for (m = 0; m < MARKERS; m = m + 1) begin
      if ((m >= marks_done) && mark_fit[m]) begin
        next_marks_done = next_marks_done + 3'd1;
      end
    end
  end

  // Token left open at the end of the beat
  always @* begin
    carry_out = {CARRY_W{1'b0}};
    if (in_count == 0) begin
      if (carry_open && !end_zero) begin
        carry_out = carry_in;
      end
    end else if (in_tail_open) begin
      carry_out[C_OPEN]           = 1'b1;
      carry_out[C_SECTION+:SEC_W] = in_tail_section;
      carry_out[C_IMAGE]          = in_tail_image;
      carry_out[C_NO_DICT]        = in_tail_no_dict;
      if (in_tail_first && continues) begin
        carry_out[C_LENGTH+:LEN_W] = run_length;
      end else begin
        carry_out[C_LENGTH+:LEN_W] = {{(LEN_W - POS_W) {1'b0}}, in_tail_span};
      end
    end
  end

endmodule
