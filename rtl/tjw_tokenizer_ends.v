// Token starts, ends and lengths of one beat, and the end slots of one output beat.
// Continuity is decided per byte from its neighbour (or the carried open token
// at byte 0), so all 33 end positions are known at once. The listed ends are
// packed into 16 slots, and a beat with more ends is cut after its 16th end and
// finished in further cycles, each skipping the bytes and ends already sent.

`include "tjw_defs.vh"

module tjw_tokenizer_ends #(
    parameter CARRY_W = 22
) (
    input  wire [                   `TJW_DATA_W-1:0] in_data,
    input  wire [                    `TJW_POS_W-1:0] in_count,
    input  wire [               `TJW_BEAT_BYTES-1:0] in_token,
    input  wire [                 `TJW_BEAT_BYTES:0] in_end,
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
    input  wire [              `TJW_TOKEN_LEN_W-1:0] cfg_min_len,
    input  wire [                    `TJW_POS_W-1:0] skip,
    input  wire [                    `TJW_POS_W-1:0] ends_done,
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

  reg     [          BYTES-1:0] continues;
  reg     [          BYTES-1:0] starts;
  reg     [            BYTES:0] end_at;
  reg                           boundary;
  reg     [          BYTES-1:0] last_valid;
  reg     [    BYTES*POS_W-1:0] last_index;
  reg     [          POS_W-1:0] run;
  reg     [            LEN_W:0] run_sum;
  reg     [          LEN_W-1:0] run_length;
  reg     [(BYTES+1)*LEN_W-1:0] length;
  reg     [            BYTES:0] end_image;
  reg     [            BYTES:0] end_no_dict;
  reg     [            BYTES:0] listed;
  reg     [(BYTES+2)*POS_W-1:0] prefix;
  reg     [          POS_W-1:0] slot_index;
  reg     [          POS_W-1:0] cut;
  reg     [          POS_W-1:0] sub_count;
  reg     [    `TJW_DATA_W-1:0] shifted_data;
  reg     [          BYTES-1:0] shifted_member;
  reg     [          BYTES-1:0] shifted_start;
  reg     [          POS_W-1:0] out_mark_pos;
  reg     [          POS_W-1:0] span;
  reg     [          POS_W-1:0] slot_position;
  wire    [               31:0] skip_wide = {{(32 - POS_W) {1'b0}}, skip};
  reg     [                2:0] mark_slot;
  integer                       i;
  integer                       p;
  integer                       d;
  integer                       j;
  integer                       m;

  // Continuity, byte 0 against the carried token
  always @* begin
    continues    = in_link;
    continues[0] = in_link[0] && carry_open && (in_section[0+:SEC_W] == carry_section);
    starts       = in_token & ~continues;
    boundary     = in_boundary;
  end

  // Token ends, by position after the last byte
  always @* begin
    end_at    = in_end;
    end_at[0] = carry_open && ((in_count == 0) ? boundary : !continues[0]);
  end

  // Latest start at or before each byte, log-step
  always @* begin
    last_valid = starts;
    for (i = 0; i < BYTES; i = i + 1) begin
      last_index[i*POS_W+:POS_W] = i[POS_W-1:0];
    end
    for (d = 1; d < BYTES; d = d * 2) begin
      for (i = BYTES - 1; i >= d; i = i - 1) begin
        if (!last_valid[i]) begin
          last_valid[i] = last_valid[i-d];
          last_index[i*POS_W+:POS_W] = last_index[(i-d)*POS_W+:POS_W];
        end
      end
    end
  end

  // Length of the carried token where it stops
  always @* begin
    run = BYTES[POS_W-1:0];
    for (i = BYTES - 1; i >= 0; i = i - 1) begin
      if (!continues[i]) begin
        run = i[POS_W-1:0];
      end
    end
    run_sum = {1'b0, carry_length} + {{(LEN_W + 1 - POS_W) {1'b0}}, run};
    run_length = run_sum[LEN_W] ? {LEN_W{1'b1}} : run_sum[LEN_W-1:0];
  end

  // Length, section and image of the token ending at each position
  always @* begin
    length[0+:LEN_W] = carry_length;
    end_image[0]     = carry_in[C_IMAGE];
    end_no_dict[0]   = carry_in[C_NO_DICT];
    span             = {POS_W{1'b0}};
    listed           = {(BYTES + 1) {1'b0}};
    for (p = 1; p <= BYTES; p = p + 1) begin
      if (last_valid[p-1]) begin
        span = p[POS_W-1:0] - last_index[(p-1)*POS_W+:POS_W];
        length[p*LEN_W+:LEN_W] = {{(LEN_W - POS_W) {1'b0}}, span};
      end else begin
        length[p*LEN_W+:LEN_W] = run_length;
      end
      end_image[p]   = in_image[p-1];
      end_no_dict[p] = in_no_dict[p-1];
    end
    listed    = in_listed;
    listed[0] = end_at[0] && masked_in(carry_section, cfg_section_mask);
  end

  // Exclusive prefix count of listed ends. The end at position 0 depends on the
  // carried token, which comes late from the context slice, so the others are
  // counted a stage earlier and it is added here with a final select.
  always @* begin
    prefix = in_prefix;
    if (listed[0]) begin
      for (p = 1; p <= BYTES + 1; p = p + 1) begin
        prefix[p*POS_W+:POS_W] = in_prefix[p*POS_W+:POS_W] + 1'b1;
      end
    end
  end

  wire [POS_W-1:0] total = prefix[(BYTES+1)*POS_W+:POS_W];
  assign more = (total - ends_done) > SLOTS[POS_W-1:0];

  // End slots of this output beat
  always @* begin
    out_end_valid = {SLOTS{1'b0}};
    out_end       = {(SLOTS * TE_W) {1'b0}};
    cut           = in_count;
    slot_position = {POS_W{1'b0}};
    slot_index    = {POS_W{1'b0}};
    for (j = 0; j < SLOTS; j = j + 1) begin
      slot_index = ends_done + j[POS_W-1:0];
      for (p = 0; p <= BYTES; p = p + 1) begin
        if (listed[p] && (prefix[p*POS_W+:POS_W] == slot_index)) begin
          slot_position                   = p[POS_W-1:0] - skip;
          out_end_valid[j]                = 1'b1;
          out_end[j*TE_W+:POS_W]          = slot_position;
          out_end[j*TE_W+TE_LEN+:LEN_W]   = length[p*LEN_W+:LEN_W];
          out_end[j*TE_W+`TJW_TE_KEEP]    = (length[p*LEN_W+:LEN_W] >= cfg_min_len);
          out_end[j*TE_W+`TJW_TE_IMAGE]   = end_image[p];
          out_end[j*TE_W+`TJW_TE_NO_DICT] = end_no_dict[p];
          if (more && (j == SLOTS - 1)) begin
            cut = p[POS_W-1:0];
          end
        end
      end
    end
  end

  assign next_skip = cut;

  // Bytes of this output beat
  always @* begin
    shifted_data   = {`TJW_DATA_W{1'b0}};
    shifted_member = {BYTES{1'b0}};
    shifted_start  = {BYTES{1'b0}};
    for (i = 0; i < BYTES; i = i + 1) begin
      for (p = 0; p < BYTES; p = p + 1) begin
        if (p == i + skip_wide) begin
          shifted_data[i*8+:8] = in_data[p*8+:8];
          shifted_member[i] = in_token[p] &&
              masked_in(in_section[p*SEC_W+:SEC_W], cfg_section_mask);
          shifted_start[i] = starts[p] && masked_in(in_section[p*SEC_W+:SEC_W], cfg_section_mask);
        end
      end
    end
  end

  // The cut arrives late, so it only masks the shifted lanes
  always @* begin
    sub_count = cut - skip;
    for (i = 0; i < BYTES; i = i + 1) begin
      out_keep[i]      = (i < sub_count);
      out_data[i*8+:8] = shifted_data[i*8+:8] & {8{out_keep[i]}};
    end
    out_member = shifted_member & out_keep;
    out_start  = shifted_start & out_keep;
  end

  // Markers of this output beat, placed after the ends before them
  always @* begin
    out_mark_valid  = {MARKERS{1'b0}};
    out_mark        = {(MARKERS * MK_W) {1'b0}};
    next_marks_done = marks_done;
    mark_slot       = 3'd0;
    for (m = 0; m < MARKERS; m = m + 1) begin
      out_mark_pos = in_mark[m*MK_W+:POS_W];
      if (in_mark_valid[m] && (m >= marks_done) && (!more || (out_mark_pos <= cut))) begin
        out_mark_valid[mark_slot[1:0]] = 1'b1;
        out_mark[mark_slot*MK_W+:MK_W] = in_mark[m*MK_W+:MK_W];
        if (out_mark_pos > BYTES[POS_W-1:0]) begin
          out_mark_pos = BYTES[POS_W-1:0];
        end
        out_mark[mark_slot*MK_W+:POS_W] = prefix[(out_mark_pos+1)*POS_W+:POS_W] - ends_done;
        mark_slot = mark_slot + 3'd1;
        next_marks_done = next_marks_done + 3'd1;
      end
    end
  end

  // Token left open at the end of the beat
  always @* begin
    carry_out = {CARRY_W{1'b0}};
    if (in_count == 0) begin
      if (carry_open && !end_at[0]) begin
        carry_out = carry_in;
      end
    end else if (in_token[in_count-1] && !end_at[in_count]) begin
      carry_out[C_OPEN]           = 1'b1;
      carry_out[C_SECTION+:SEC_W] = in_section[(in_count-1)*SEC_W+:SEC_W];
      carry_out[C_IMAGE]          = in_image[in_count-1];
      carry_out[C_NO_DICT]        = in_no_dict[in_count-1];
      carry_out[C_LENGTH+:LEN_W]  = length[in_count*LEN_W+:LEN_W];
    end
  end

endmodule
