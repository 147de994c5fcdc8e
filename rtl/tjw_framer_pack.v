// Marker packing of walked beats. The walk's results come in by rank of the
// kept bytes; here they go back to byte lanes, and a beat with more than four
// markers leaves as several pieces of at most four markers each, cut before
// the byte that carries the fifth marker. Markers are numbered from the
// request number at the beat's start and the ends before them, and the check
// marker of a segment end goes behind every end of its beat.

`include "tjw_defs.vh"

module tjw_framer_pack #(
    parameter FLOW_ID_WIDTH = 12
) (
    input wire clk,
    input wire rst_n,

    // Walked beats, by rank unless named lanes
    input  wire                                          s_valid,
    output wire                                          s_ready,
    input  wire [                       `TJW_DATA_W-1:0] s_data,
    input  wire [                   `TJW_BEAT_BYTES-1:0] s_lanes,
    input  wire [                   `TJW_BEAT_BYTES-1:0] s_kept,
    input  wire [        `TJW_BEAT_BYTES*`TJW_SEC_W-1:0] s_section,
    input  wire [                   `TJW_BEAT_BYTES-1:0] s_plus,
    input  wire [                   `TJW_BEAT_BYTES-1:0] s_image,
    input  wire [                   `TJW_BEAT_BYTES-1:0] s_no_dict,
    input  wire [                   `TJW_BEAT_BYTES-1:0] s_end_here,
    input  wire [                   `TJW_BEAT_BYTES-1:0] s_end_before,
    input  wire [                   `TJW_BEAT_BYTES-1:0] s_end_count,
    input  wire [`TJW_BEAT_BYTES*`TJW_FRAMER_FLAG_W-1:0] s_end_flags,
    input  wire [                   `TJW_BEAT_BYTES-1:0] s_end_duplicate,
    input  wire [                   `TJW_BEAT_BYTES-1:0] s_discarded,
    input  wire [                                   5:0] s_marks,
    input  wire                                          s_expire_mark,
    input  wire                                          s_expire_image,
    input  wire                                          s_expire_duplicate,
    input  wire                                          s_close_mark,
    input  wire [                `TJW_FRAMER_FLAG_W-1:0] s_close_flags,
    input  wire                                          s_close_image,
    input  wire                                          s_close_duplicate,
    input  wire                                          s_check_mark,
    input  wire [                                  15:0] s_reqnum,
    input  wire [                     FLOW_ID_WIDTH-1:0] s_flow,
    input  wire                                          s_first,
    input  wire                                          s_last,
    input  wire                                          s_init,
    input  wire                                          s_close,
    input  wire [                      `TJW_VHOST_W-1:0] s_vhost,
    input  wire                                          s_bound,

    // Byte beats, to the output buffer
    output wire                                  m_valid,
    input  wire                                  m_ready,
    output wire [               `TJW_DATA_W-1:0] m_data,
    output reg  [           `TJW_BEAT_BYTES-1:0] m_keep,
    output reg  [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] m_section,
    output reg  [           `TJW_BEAT_BYTES-1:0] m_plus,
    output reg  [           `TJW_BEAT_BYTES-1:0] m_image,
    output reg  [           `TJW_BEAT_BYTES-1:0] m_no_dict,
    output reg  [              `TJW_MARKERS-1:0] m_mark_valid,
    output reg  [    `TJW_MARKERS*`TJW_MK_W-1:0] m_mark,
    output wire [             FLOW_ID_WIDTH-1:0] m_flow,
    output wire                                  m_first,
    output wire                                  m_last,
    output wire                                  m_init,
    output wire                                  m_close,
    output wire [              `TJW_VHOST_W-1:0] m_vhost,
    output wire                                  m_bound,

    // Events
    output wire [`TJW_BYTE_COUNT_W-1:0] discard_count,
    output wire                         slow
);

  localparam BYTES = `TJW_BEAT_BYTES;
  localparam SLOTS = BYTES + 2;
  localparam WORD_W = `TJW_FRAMER_FLAG_W + 1;

  reg                                 valid_reg;
  reg  [             `TJW_DATA_W-1:0] data_reg;
  reg  [                   BYTES-1:0] lanes_reg;
  reg  [                   BYTES-1:0] kept_reg;
  reg  [        BYTES*`TJW_SEC_W-1:0] section_reg;
  reg  [                   BYTES-1:0] plus_reg;
  reg  [                   BYTES-1:0] image_reg;
  reg  [                   BYTES-1:0] no_dict_reg;
  reg  [                   BYTES-1:0] end_here_reg;
  reg  [                   BYTES-1:0] end_before_reg;
  reg  [                   BYTES-1:0] end_count_reg;
  reg  [BYTES*`TJW_FRAMER_FLAG_W-1:0] end_flags_reg;
  reg  [                   BYTES-1:0] end_duplicate_reg;
  reg                                 expire_duplicate_reg;
  reg                                 close_duplicate_reg;
  reg  [            `TJW_VHOST_W-1:0] vhost_reg;
  reg                                 bound_reg;
  reg                                 expire_mark_reg;
  reg                                 expire_image_reg;
  reg                                 close_mark_reg;
  reg  [      `TJW_FRAMER_FLAG_W-1:0] close_flags_reg;
  reg                                 close_image_reg;
  reg                                 check_mark_reg;
  reg  [                        15:0] reqnum_reg;
  reg  [           FLOW_ID_WIDTH-1:0] flow_reg;
  reg                                 first_reg;
  reg                                 last_reg;
  reg                                 init_reg;
  reg                                 close_reg;
  reg  [                         5:0] slot_reg;
  reg                                 piece_first_reg;
  reg  [                         5:0] left_reg;
  reg  [                   BYTES-1:0] discarded_reg;
  reg                                 discard_new_reg;

  // Markers still to go are counted before the load, so the ready does not wait for the selection
  wire                                more = left_reg > 6'd4;
  wire                                step = valid_reg && m_ready;
  wire                                done = step && !more;

  assign s_ready = !valid_reg || done;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      discard_new_reg <= 1'b0;
    end else begin
      if (s_ready) begin
        valid_reg <= s_valid;
      end
      discard_new_reg <= s_valid && s_ready;
    end
  end

  always @(posedge clk) begin
    if (s_valid && s_ready) begin
      data_reg             <= s_data;
      lanes_reg            <= s_lanes;
      kept_reg             <= s_kept;
      section_reg          <= s_section;
      plus_reg             <= s_plus;
      image_reg            <= s_image;
      no_dict_reg          <= s_no_dict;
      end_here_reg         <= s_end_here;
      end_before_reg       <= s_end_before;
      end_count_reg        <= s_end_count;
      end_flags_reg        <= s_end_flags;
      end_duplicate_reg    <= s_end_duplicate;
      expire_duplicate_reg <= s_expire_duplicate;
      close_duplicate_reg  <= s_close_duplicate;
      vhost_reg            <= s_vhost;
      bound_reg            <= s_bound;
      discarded_reg        <= s_discarded;
      expire_mark_reg      <= s_expire_mark;
      expire_image_reg     <= s_expire_image;
      close_mark_reg       <= s_close_mark;
      close_flags_reg      <= s_close_flags;
      close_image_reg      <= s_close_image;
      check_mark_reg       <= s_check_mark;
      reqnum_reg           <= s_reqnum;
      flow_reg             <= s_flow;
      first_reg            <= s_first;
      last_reg             <= s_last;
      init_reg             <= s_init;
      close_reg            <= s_close;
    end
  end

  // Ranks of the lanes and lanes of the ranks
  wire [197:0] lanes_below;
  wire [197:0] ends_below;

  tjw_framer_count u_lanes (
      .bits (lanes_reg),
      .below(lanes_below)
  );

  tjw_framer_count u_ends (
      .bits (end_count_reg),
      .below(ends_below)
  );

  reg [5:0] lane_of[0:BYTES-1];
  integer k, lane;

  always @* begin
    for (k = 0; k < BYTES; k = k + 1) begin
      lane_of[k] = 6'd0;
    end
    for (lane = 0; lane < BYTES; lane = lane + 1) begin
      for (k = 0; k < BYTES; k = k + 1) begin
        lane_of[k] = lane_of[k] |
            ({6{lanes_reg[lane] && lanes_below[6*lane+:6] == k[5:0]}} & lane[5:0]);
      end
    end
  end

  // Marker words and positions by slot: slot 0 is the expire marker,
  // slot k + 1 the end at rank k, the last slot the close or the check. A
  // word holds the image and the framer's flags, which sit next to each
  // other in a marker. A check behind the ends needs no slot of its own,
  // because a beat with a close never has one.
  reg [            WORD_W-1:0] slot_word      [0:SLOTS-1];
  reg [`TJW_FRAMER_FLAG_W-1:0] expire_flags;
  reg [`TJW_FRAMER_FLAG_W-1:0] check_flags;
  reg [                   5:0] slot_ends      [0:SLOTS-1];
  reg [        `TJW_POS_W-1:0] slot_position  [0:SLOTS-1];
  reg [                   5:0] slot_rank      [0:SLOTS-1];
  reg [             SLOTS-1:0] slot_duplicate;

  always @* begin
    expire_flags = {`TJW_FRAMER_FLAG_W{1'b0}};
    expire_flags[`TJW_FLAG_TRUNCATED] = 1'b1;
    expire_flags[`TJW_FLAG_EXPIRED] = 1'b1;
    slot_word[0] = {expire_flags, expire_image_reg};
    check_flags = {`TJW_FRAMER_FLAG_W{1'b0}};
    check_flags[`TJW_FLAG_NO_DICT] = close_flags_reg[`TJW_FLAG_NO_DICT];
    slot_ends[0] = 6'd0;
    slot_position[0] = 6'd0;
    slot_rank[0] = 6'd0;
    slot_duplicate[0] = expire_duplicate_reg;
    for (k = 0; k < BYTES; k = k + 1) begin
      slot_word[k+1] = {end_flags_reg[`TJW_FRAMER_FLAG_W*k+:`TJW_FRAMER_FLAG_W], image_reg[k]};
      slot_ends[k+1] = ends_below[6*k+:6];
      slot_position[k+1] = end_before_reg[k] ? lane_of[k] : lane_of[k] + 6'd1;
      slot_rank[k+1] = k[5:0];
      slot_duplicate[k+1] = end_duplicate_reg[k];
    end
    slot_word[SLOTS-1] = {check_mark_reg ? check_flags : close_flags_reg, close_image_reg};
    slot_ends[SLOTS-1] = ends_below[6*BYTES+:6];
    slot_position[SLOTS-1] = 6'd32;
    slot_rank[SLOTS-1] = 6'd32;
    slot_duplicate[SLOTS-1] = close_duplicate_reg;
  end

  // First five markers from the current slot on, found by counting the open
  // markers below each slot
  wire [197:0] open_below;
  wire [BYTES-1:0] rank_open;
  reg [SLOTS-1:0] open_mark;
  reg [5:0] open_before[0:SLOTS-1];
  reg [5:0] next_slot;
  reg [5:0] end_rank;
  reg [5:0] mark_ends;

  genvar slot;
  generate
    for (slot = 0; slot < BYTES; slot = slot + 1) begin : g_open
      assign rank_open[slot] = end_here_reg[slot] && slot + 1 >= slot_reg;
    end
  endgenerate

  tjw_framer_count u_open (
      .bits (rank_open),
      .below(open_below)
  );

  always @* begin
    open_mark[0]   = expire_mark_reg && slot_reg == 6'd0;
    open_before[0] = 6'd0;
    for (k = 0; k < BYTES; k = k + 1) begin
      open_mark[k+1]   = rank_open[k];
      open_before[k+1] = {5'd0, open_mark[0]} + open_below[6*k+:6];
    end
    open_mark[SLOTS-1] = close_mark_reg || check_mark_reg;
    open_before[SLOTS-1] = {5'd0, open_mark[0]} + open_below[6*BYTES+:6];

    next_slot = 6'd0;
    end_rank = 6'd32;
    m_mark_valid = {`TJW_MARKERS{1'b0}};
    m_mark = {`TJW_MARKERS * `TJW_MK_W{1'b0}};
    for (lane = 0; lane < `TJW_MARKERS; lane = lane + 1) begin
      mark_ends = 6'd0;
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (open_mark[k] && open_before[k] == lane[5:0]) begin
          m_mark_valid[lane] = 1'b1;
          m_mark[`TJW_MK_W*lane+`TJW_MK_IMAGE+:WORD_W] =
              m_mark[`TJW_MK_W*lane+`TJW_MK_IMAGE+:WORD_W] | slot_word[k];
          m_mark[`TJW_MK_W*lane+:`TJW_POS_W] = m_mark[`TJW_MK_W*lane+:`TJW_POS_W] |
              slot_position[k];
          mark_ends = mark_ends | slot_ends[k];
          m_mark[`TJW_MK_W*lane+`TJW_MK_HOST_DUPLICATE] =
              m_mark[`TJW_MK_W*lane+`TJW_MK_HOST_DUPLICATE] | slot_duplicate[k];
        end
      end
      m_mark[`TJW_MK_W*lane+`TJW_POS_W+:`TJW_REQNUM_W] = reqnum_reg + {10'd0, mark_ends};
      m_mark[`TJW_MK_W*lane+`TJW_MK_CHECK] = check_mark_reg && open_before[SLOTS-1] == lane[5:0];
    end
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (open_mark[k] && open_before[k] == 6'd4) begin
        next_slot = k[5:0];
        end_rank  = slot_rank[k];
      end
    end
  end

  // Bytes of the current piece, back in their lanes
  wire [5:0] start_rank = slot_reg == 6'd0 ? 6'd0 : slot_reg - 6'd1;
  reg  [5:0] lane_rank;

  always @* begin
    for (lane = 0; lane < BYTES; lane = lane + 1) begin
      lane_rank = lanes_below[6*lane+:6];
      m_keep[lane] = lanes_reg[lane] && kept_reg[lane_rank[4:0]] && lane_rank >= start_rank &&
          lane_rank < end_rank;
      m_section[`TJW_SEC_W*lane+:`TJW_SEC_W] = section_reg[`TJW_SEC_W*lane_rank[4:0]+:`TJW_SEC_W];
      m_plus[lane] = plus_reg[lane_rank[4:0]];
      m_image[lane] = image_reg[lane_rank[4:0]];
      m_no_dict[lane] = no_dict_reg[lane_rank[4:0]];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg        <= 6'd0;
      piece_first_reg <= 1'b1;
      left_reg        <= 6'd0;
    end else if (s_valid && s_ready) begin
      slot_reg        <= 6'd0;
      piece_first_reg <= 1'b1;
      left_reg        <= s_marks;
    end else if (step) begin
      slot_reg        <= next_slot;
      piece_first_reg <= 1'b0;
      left_reg        <= left_reg - 6'd4;
    end
  end

  assign m_valid = valid_reg;
  assign m_data  = data_reg;
  assign m_flow  = flow_reg;
  assign m_first = first_reg && piece_first_reg;
  assign m_last  = last_reg && !more;
  assign m_init  = init_reg && piece_first_reg;
  assign m_close = close_reg && !more;
  assign m_vhost = init_reg && piece_first_reg ? vhost_reg : {`TJW_VHOST_W{1'b0}};
  assign m_bound = init_reg && piece_first_reg && bound_reg;

  // Events: bytes discarded in the beat
  // Only the total of the discard counts is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [197:0] discarded_below;
  /* verilator lint_on UNUSEDSIGNAL */

  tjw_framer_count u_discarded (
      .bits (discarded_reg),
      .below(discarded_below)
  );

  reg                         slow_reg;
  reg [`TJW_BYTE_COUNT_W-1:0] discard_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slow_reg          <= 1'b0;
      discard_count_reg <= {`TJW_BYTE_COUNT_W{1'b0}};
    end else begin
      slow_reg <= step && !piece_first_reg;
      discard_count_reg <= discard_new_reg ? discarded_below[6*BYTES+:6] :
          {`TJW_BYTE_COUNT_W{1'b0}};
    end
  end

  assign discard_count = discard_count_reg;
  assign slow = slow_reg;

endmodule
