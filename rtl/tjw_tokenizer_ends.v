// Token ends of one beat against the carried open token, and the end slots of one output beat.
// Everything that does not depend on the carried token (ends inside the beat,
// their count, token spans and keep flags) arrives precomputed. Here we only
// decide whether byte 0 continues the carried token, and then pick 16 slots out
// of the inner ends with a one-slot shift for the end at position 0. A beat
// with more ends is cut after its 16th end and finished in further cycles.
// A bigram slot follows its token's slot, so the end at position 0 shifts the
// slots by zero, one or two, and the pair flags only take the chain state in.
// A key candidate before the beat's first request end gets KEY only when the
// carried state says the request has no key yet. A piece may also end before
// a key, and then slot numbers restart at that key without the shift of the
// end at position 0.

`include "tjw_defs.vh"

module tjw_tokenizer_ends #(
    parameter CARRY_W = 27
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
    input  wire [                 `TJW_BEAT_BYTES:0] in_key,
    input  wire [                 `TJW_BEAT_BYTES:0] in_key_open,
    input  wire                                      in_host_last,
    input  wire                                      in_request_end,
    input  wire                                      in_first_masked,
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
    input  wire [           2*`TJW_BIGRAM_OPT_W-1:0] cfg_bigram,
    input  wire [                 `TJW_BEAT_BYTES:0] in_reserve,
    input  wire [                 `TJW_BEAT_BYTES:0] in_able,
    input  wire [                 `TJW_BEAT_BYTES:0] in_chain_a,
    input  wire [                 `TJW_BEAT_BYTES:0] in_chain_b,
    input  wire [                               1:0] in_chain_all,
    input  wire                                      in_first_end,
    input  wire                                      in_first_keep,
    input  wire                                      in_first_able,
    input  wire                                      in_first_bigram,
    input  wire [              `TJW_TOKEN_LEN_W-1:0] in_keep_need,
    input  wire [         `TJW_BIGRAM_MIN_LEN_W-1:0] in_floor_need,
    input  wire                                      in_byte_zero,
    input  wire [                    `TJW_SEC_W-1:0] in_last_section,
    input  wire [                    `TJW_POS_W-1:0] skip,
    input  wire                                      first_piece,
    input  wire                                      keyed,
    input  wire                                      key_pending,
    input  wire [                    `TJW_POS_W-1:0] key_slot,
    input  wire [                    `TJW_POS_W-1:0] key_skip,
    input  wire [               `TJW_BEAT_BYTES-1:0] key_lanes,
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
    output wire                                      key_cut,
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
  localparam OPT_W = `TJW_BIGRAM_OPT_W;
  localparam CANDIDATES = SLOTS + 2;

  // Carried token fields
  localparam C_OPEN = 0;
  localparam C_SECTION = 1;
  localparam C_IMAGE = 4;
  localparam C_NO_DICT = 5;
  localparam C_LENGTH = 6;
  localparam C_CHAIN = 22;
  localparam C_LAST = 23;
  localparam C_KEY = 26;

  `include "tjw_tokenizer.vh"

  // A byte is hashed when its token is in a kept section or is a HOST token,
  // which may be the key
  function hashed;
    input [SEC_W-1:0] section;
    input [`TJW_MASK_W-1:0] mask;
    begin
      hashed = section_bit(section, host_as_header(mask)) || (section == `TJW_SEC_HOST);
    end
  endfunction

  wire carry_open = carry_in[C_OPEN];
  wire [SEC_W-1:0] carry_section = carry_in[C_SECTION+:SEC_W];
  wire carry_image = carry_in[C_IMAGE];
  wire carry_no_dict = carry_in[C_NO_DICT];
  wire [LEN_W-1:0] carry_length = carry_in[C_LENGTH+:LEN_W];
  wire carry_chain = carry_in[C_CHAIN];
  wire [SEC_W-1:0] carry_last = carry_in[C_LAST+:SEC_W];
  wire carry_key = carry_in[C_KEY];
  wire carry_host = carry_section == `TJW_SEC_HOST;
  // Bits 7:5 of an option word are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OPT_W-1:0] carry_option = carry_image ? cfg_bigram[OPT_W+:OPT_W] : cfg_bigram[0+:OPT_W];
  /* verilator lint_on UNUSEDSIGNAL */

  reg continues;
  reg [BYTES-1:0] starts;
  reg end_zero;
  reg masked_zero;
  reg key_zero;
  reg key_taken;
  reg listed_zero;
  reg [LEN_W:0] run_sum;
  reg [LEN_W-1:0] run_length;
  reg run_keep;
  reg run_able;
  reg keep_zero;
  reg able_zero;
  reg reserve_zero;
  reg shift_one;
  reg shift_two;
  reg [POS_W-1:0] shift;
  reg pair_zero;
  reg chain_zero;
  reg chain_y;
  reg first_keep;
  reg first_able;
  reg pair_first;
  reg chain_z;
  reg [CANDIDATES-1:0] pick_valid;
  reg [CANDIDATES*POS_W-1:0] pick_pos;
  reg [CANDIDATES*LEN_W-1:0] pick_length;
  reg [CANDIDATES-1:0] pick_keep;
  reg [CANDIDATES-1:0] pick_image;
  reg [CANDIDATES-1:0] pick_no_dict;
  reg [CANDIDATES-1:0] pick_first;
  reg [CANDIDATES-1:0] pick_bigram;
  reg [CANDIDATES-1:0] pick_key;
  reg [CANDIDATES-1:0] pick_key_open;
  reg [CANDIDATES-1:0] pick_zero;
  reg [CANDIDATES-1:0] pick_able;
  reg [CANDIDATES-1:0] pick_chain_a;
  reg [CANDIDATES-1:0] pick_chain_b;
  reg token_hit;
  reg bigram_hit;
  reg hit;
  reg [POS_W-1:0] cut;
  reg [`TJW_DATA_W-1:0] shifted_data;
  reg [BYTES-1:0] shifted_member;
  reg [BYTES-1:0] shifted_start;
  reg [POS_W-1:0] mark_ends;
  reg mark_on_end;
  reg [MARKERS-1:0] mark_fit;
  reg [MARKERS*MK_W-1:0] mark_word;
  reg [POS_W-1:0] slot_position;
  reg [LEN_W-1:0] slot_length;
  reg slot_keep;
  reg slot_key;
  integer i;
  integer p;
  integer k;
  integer j;
  integer m;

  // Byte 0 against the carried token
  always @* begin
    continues   = in_link[0] && carry_open && (in_section[0+:SEC_W] == carry_section);
    starts      = in_token & ~in_link;
    starts[0]   = in_token[0] && !continues;
    end_zero    = carry_open && ((in_count == 0) ? in_boundary : !continues);
    masked_zero = section_bit(carry_section, host_as_header(cfg_section_mask));
    key_zero    = end_zero && carry_host && !carry_key;
    key_taken   = carry_key || (end_zero && carry_host);
    listed_zero = end_zero && (masked_zero || key_zero);
  end

  // Length of the carried token where it stops. The keep and pair flags
  // compare the carried length against thresholds less the run, worked out a
  // stage ahead, rather than waiting for the sum.
  always @* begin
    run_sum = {1'b0, carry_length} + {{(LEN_W + 1 - POS_W) {1'b0}}, in_run};
    run_length = run_sum[LEN_W] ? {LEN_W{1'b1}} : run_sum[LEN_W-1:0];
    run_keep = in_first_masked && (carry_length >= in_keep_need);
    run_able = run_keep && in_first_bigram &&
        (carry_length >= {{(LEN_W - `TJW_BIGRAM_MIN_LEN_W) {1'b0}}, in_floor_need});
  end

  // Carried token as the end at position 0, with its bigram slot when it can pair
  always @* begin
    keep_zero = masked_zero && (carry_length >= cfg_min_len);
    able_zero = keep_zero && (carry_length >= `TJW_BIGRAM_MIN_FLOOR) &&
        (carry_length >= {{(LEN_W - `TJW_BIGRAM_MIN_LEN_W) {1'b0}}, carry_option[`TJW_BIGRAM_MIN_LEN]}) &&
        section_bit(carry_section, host_as_header(carry_option[`TJW_BIGRAM_MASK])) &&
        !carry_no_dict;
    reserve_zero = listed_zero && able_zero;
    shift_two = reserve_zero && !keyed;
    shift_one = listed_zero && !reserve_zero && !keyed;
    shift = {{(POS_W - 2) {1'b0}}, shift_two, shift_one};
  end

  // Chain state: through the end at position 0 and into byte 0 (y), then past
  // the end of the first run's token (z), whose keep flag needs the carry
  always @* begin
    pair_zero = able_zero && carry_chain;
    chain_zero = (listed_zero && keep_zero) ? able_zero : carry_chain;
    chain_y    = chain_zero && ((in_count == 0) ||
        (in_byte_zero && (carry_last == in_section[0+:SEC_W])));
    first_keep = continues ? run_keep : in_first_keep;
    first_able = continues ? run_able : in_first_able;
    pair_first = first_able && chain_y;
    chain_z = (in_first_end && first_keep) ? first_able : chain_y;
  end

  // Candidate k holds slot k - 2 of the inner ends' slots as numbered for this
  // piece, where a reserved end has its token slot and then its bigram slot. In
  // piece 0, candidates 0 and 1 are the slots of the end at position 0 instead.
  // The upper bits of a slot number are matched a cycle ahead, and here only
  // the low four bits against the constant of each candidate.
  always @* begin
    pick_valid    = {CANDIDATES{1'b0}};
    pick_pos      = {(CANDIDATES * POS_W) {1'b0}};
    pick_length   = {(CANDIDATES * LEN_W) {1'b0}};
    pick_keep     = {CANDIDATES{1'b0}};
    pick_image    = {CANDIDATES{1'b0}};
    pick_no_dict  = {CANDIDATES{1'b0}};
    pick_first    = {CANDIDATES{1'b0}};
    pick_bigram   = {CANDIDATES{1'b0}};
    pick_key      = {CANDIDATES{1'b0}};
    pick_key_open = {CANDIDATES{1'b0}};
    pick_zero     = {CANDIDATES{1'b0}};
    pick_able     = {CANDIDATES{1'b0}};
    pick_chain_a  = {CANDIDATES{1'b0}};
    pick_chain_b  = {CANDIDATES{1'b0}};
    for (k = 0; k < CANDIDATES; k = k + 1) begin
      for (p = 1; p <= BYTES; p = p + 1) begin
        token_hit = in_listed[p] && (k < 2 ? in_piece_before[p] : in_piece_now[p]) &&
            (in_prefix[p*POS_W+:4] == k[3:0] - 4'd2);
        bigram_hit = in_reserve[p] && (k < 3 ? in_piece_before[p] : in_piece_now[p]) &&
            (in_prefix[p*POS_W+:4] == k[3:0] - 4'd3);
        hit = token_hit || bigram_hit;
        pick_valid[k] = pick_valid[k] || hit;
        pick_pos[k*POS_W+:POS_W] = pick_pos[k*POS_W+:POS_W] | ({POS_W{hit}} & p[POS_W-1:0]);
        pick_length[k*LEN_W+:LEN_W] = pick_length[k*LEN_W+:LEN_W] |
            ({LEN_W{token_hit}} & {{(LEN_W - POS_W) {1'b0}}, in_span[(p-1)*POS_W+:POS_W]});
        pick_keep[k] = pick_keep[k] || (token_hit && in_span_keep[p-1]);
        pick_image[k] = pick_image[k] || (hit && in_image[p-1]);
        pick_no_dict[k] = pick_no_dict[k] || (hit && in_no_dict[p-1]);
        pick_first[k] = pick_first[k] || (hit && in_first_run[p-1]);
        pick_bigram[k] = pick_bigram[k] || bigram_hit;
        pick_key[k] = pick_key[k] || (token_hit && in_key[p]);
        pick_key_open[k] = pick_key_open[k] || (token_hit && in_key_open[p]);
        pick_able[k] = pick_able[k] || (bigram_hit && in_able[p]);
        pick_chain_a[k] = pick_chain_a[k] || (bigram_hit && in_chain_a[p]);
        pick_chain_b[k] = pick_chain_b[k] || (bigram_hit && in_chain_b[p]);
      end
    end
    if (first_piece) begin
      for (k = 0; k < 2; k = k + 1) begin
        pick_valid[k]               = 1'b1;
        pick_pos[k*POS_W+:POS_W]    = {POS_W{1'b0}};
        pick_image[k]               = carry_image;
        pick_no_dict[k]             = carry_no_dict;
        pick_first[k]               = 1'b0;
        pick_able[k]                = 1'b0;
        pick_chain_a[k]             = 1'b0;
        pick_chain_b[k]             = 1'b0;
        pick_bigram[k]              = (k == 1) && reserve_zero;
        pick_zero[k]                = (k == 1) && reserve_zero;
        pick_length[k*LEN_W+:LEN_W] = pick_bigram[k] ? {LEN_W{1'b0}} : carry_length;
        pick_keep[k]                = !pick_bigram[k] && keep_zero;
        pick_key[k]                 = !pick_bigram[k] && key_zero;
        pick_key_open[k]            = 1'b0;
      end
    end
  end

  // A pending key cut always leaves a further piece. It ends this piece when
  // the key would land in it, at most 16 slots on, and a key number from the
  // previous range (upper bits 3) lands in it whatever the shift.
  wire [POS_W-1:0] total = in_prefix[(BYTES+1)*POS_W+:POS_W] + shift;
  wire [POS_W-1:0] key_end = key_slot + shift;
  assign more = key_pending || (total > SLOTS[POS_W-1:0]);
  assign key_cut = key_pending && ((&key_slot[POS_W-1:POS_W-2]) || (key_end <= SLOTS[POS_W-1:0]));

  // Slots of this output beat, shifted by the slots of the end at position 0.
  // A key cut drops the key and every slot after it.
  always @* begin
    out_end_valid = {SLOTS{1'b0}};
    out_end       = {(SLOTS * TE_W) {1'b0}};
    cut           = in_count;
    for (j = 0; j < SLOTS; j = j + 1) begin
      k = shift_two ? j : shift_one ? j + 1 : j + 2;
      slot_position = pick_pos[k*POS_W+:POS_W] - skip;
      slot_key = pick_key[k] && !(pick_key_open[k] && key_taken);
      if (pick_bigram[k]) begin
        slot_length = {LEN_W{1'b0}};
        if (pick_zero[k]) begin
          slot_keep = pair_zero;
        end else if (pick_first[k]) begin
          slot_keep = pair_first;
        end else begin
          slot_keep = pick_able[k] && (pick_chain_a[k] || (pick_chain_b[k] && chain_z));
        end
      end else if (pick_first[k] && continues) begin
        slot_length = run_length;
        slot_keep   = run_keep;
      end else begin
        slot_length = pick_length[k*LEN_W+:LEN_W];
        slot_keep   = pick_keep[k];
      end
      if (pick_valid[k] && !(key_cut && (j >= key_end))) begin
        out_end_valid[j]                = 1'b1;
        out_end[j*TE_W+:POS_W]          = slot_position;
        out_end[j*TE_W+TE_LEN+:LEN_W]   = slot_length;
        out_end[j*TE_W+`TJW_TE_KEEP]    = slot_keep;
        out_end[j*TE_W+`TJW_TE_IMAGE]   = pick_image[k];
        out_end[j*TE_W+`TJW_TE_NO_DICT] = pick_no_dict[k];
        out_end[j*TE_W+`TJW_TE_BIGRAM]  = pick_bigram[k];
        out_end[j*TE_W+`TJW_TE_KEY]     = slot_key;
      end
    end
    if (key_cut) begin
      cut = key_skip;
    end else if (more) begin
      k   = shift_two ? SLOTS - 1 : shift_one ? SLOTS : SLOTS + 1;
      cut = pick_pos[k*POS_W+:POS_W];
    end
  end

  assign next_skip = cut;

  // Bytes of this output beat, shifted down by skip. With more slots to come,
  // a byte stays in this piece when the slots up to it fit, which we work out
  // for each shift of the late end at position 0 and shift along with the bytes.
  localparam LANE_W = 15;
  reg [BYTES*LANE_W-1:0] lane;
  reg [       POS_W-1:0] lane_slots;
  reg                    lane_before;
  reg                    lane_now;
  reg [       BYTES-1:0] shifted_by_count;
  reg [       BYTES-1:0] shifted_key;
  reg [       BYTES-1:0] shifted_fit;
  reg [       BYTES-1:0] shifted_fit_one;
  reg [       BYTES-1:0] shifted_fit_two;

  always @* begin
    for (i = 0; i < BYTES; i = i + 1) begin
      lane_slots = in_prefix[(i+1)*POS_W+:POS_W];
      lane_before = &lane_slots[POS_W-1:POS_W-2];
      lane_now = lane_slots[POS_W-1:POS_W-2] == 2'd0;
      lane[i*LANE_W+:LANE_W] = {
        key_lanes[i],
        lane_before || (lane_now && (lane_slots[3:0] < 4'd14)),
        lane_before || (lane_now && (lane_slots[3:0] < 4'd15)),
        lane_before || lane_now,
        i < in_count,
        starts[i] && hashed(in_section[i*SEC_W+:SEC_W], cfg_section_mask),
        in_token[i] && hashed(in_section[i*SEC_W+:SEC_W], cfg_section_mask),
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
      shifted_data[i*8+:8] = lane[i*LANE_W+:8];
      shifted_member[i]    = lane[i*LANE_W+8];
      shifted_start[i]     = lane[i*LANE_W+9];
      shifted_by_count[i]  = lane[i*LANE_W+10];
      shifted_fit[i]       = lane[i*LANE_W+11];
      shifted_fit_one[i]   = lane[i*LANE_W+12];
      shifted_fit_two[i]   = lane[i*LANE_W+13];
      shifted_key[i]       = lane[i*LANE_W+14];
    end
  end

  // Lanes of this piece
  always @* begin
    if (!more) begin
      out_keep = shifted_by_count;
    end else if (key_cut) begin
      out_keep = shifted_key;
    end else if (shift_two) begin
      out_keep = shifted_fit_two;
    end else if (shift_one) begin
      out_keep = shifted_fit_one;
    end else begin
      out_keep = shifted_fit;
    end
    for (i = 0; i < BYTES; i = i + 1) begin
      out_data[i*8+:8] = shifted_data[i*8+:8] & {8{out_keep[i]}};
    end
    out_member = shifted_member & out_keep;
    out_start  = shifted_start & out_keep;
  end

  // Markers of this output beat, placed after the slots before them. A marker
  // belongs to this piece when the slots up to its position fit in it, and
  // before a key cut every marker ahead of the key does. Marker positions are
  // sorted, so the markers of a piece are a run starting after those already
  // sent, and the late fit only gates a fixed selection.
  always @* begin
    for (m = 0; m < MARKERS; m = m + 1) begin
      mark_ends = in_mark_count[m*POS_W+:POS_W] + shift;
      if (in_mark[m*MK_W+:POS_W] == 0) begin
        mark_on_end = listed_zero;
      end else begin
        mark_on_end = in_mark_on_end[m];
      end
      if (key_cut) begin
        mark_fit[m] = in_mark_valid[m] && (mark_ends <= key_end);
      end else begin
        mark_fit[m] = in_mark_valid[m] && (!more || (mark_ends < SLOTS[POS_W-1:0]) ||
            ((mark_ends == SLOTS[POS_W-1:0]) && mark_on_end));
      end
      mark_word[m*MK_W+:MK_W] = {in_mark[m*MK_W+POS_W+:MK_W-POS_W], mark_ends};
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

  // Token left open at the end of the beat, the chain and the last byte's section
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
    carry_out[C_CHAIN] = (in_chain_all[1] || (in_chain_all[0] && chain_z)) && !in_boundary;
    carry_out[C_LAST+:SEC_W] = (in_count == 0) ? carry_last : in_last_section;
    carry_out[C_KEY] = !in_boundary && (in_host_last || (!in_request_end && key_taken));
  end

endmodule
