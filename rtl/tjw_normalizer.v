// Normalizer: DROP removal, plus-to-space, percent-decoding and case folding,
// repacked into dense beats.
// A beat is first compacted, then decoded behind up to two bytes of an escape
// that the flow's previous beat or segment left unfinished, and the decoded
// bytes are merged into 32-byte beats that never mix segments. The unfinished
// escape is the whole per-flow state and sits in the context slice.

`include "tjw_defs.vh"

module tjw_normalizer #(
    parameter FLOW_ID_WIDTH = 12
) (
    input wire clk,
    input wire rst_n,

    input  wire                                  s_byte_valid,
    output wire                                  s_byte_ready,
    input  wire [               `TJW_DATA_W-1:0] s_byte_data,
    input  wire [           `TJW_BEAT_BYTES-1:0] s_byte_keep,
    input  wire [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] s_byte_section,
    input  wire [           `TJW_BEAT_BYTES-1:0] s_byte_plus,
    input  wire [           `TJW_BEAT_BYTES-1:0] s_byte_image,
    input  wire [           `TJW_BEAT_BYTES-1:0] s_byte_no_dict,
    input  wire [              `TJW_MARKERS-1:0] s_byte_mark_valid,
    input  wire [    `TJW_MARKERS*`TJW_MK_W-1:0] s_byte_mark,
    input  wire [             FLOW_ID_WIDTH-1:0] s_byte_flow,
    input  wire                                  s_byte_first,
    input  wire                                  s_byte_last,
    input  wire                                  s_byte_init,
    input  wire                                  s_byte_close,

    output wire                                  m_norm_valid,
    input  wire                                  m_norm_ready,
    output wire [               `TJW_DATA_W-1:0] m_norm_data,
    output wire [           `TJW_BEAT_BYTES-1:0] m_norm_keep,
    output wire [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] m_norm_section,
    output wire [           `TJW_BEAT_BYTES-1:0] m_norm_image,
    output wire [           `TJW_BEAT_BYTES-1:0] m_norm_no_dict,
    output wire [              `TJW_MARKERS-1:0] m_norm_mark_valid,
    output wire [    `TJW_MARKERS*`TJW_MK_W-1:0] m_norm_mark,
    output wire [             FLOW_ID_WIDTH-1:0] m_norm_flow,
    output wire                                  m_norm_first,
    output wire                                  m_norm_last,
    output wire                                  m_norm_init,
    output wire                                  m_norm_close,

    input wire [`TJW_NORM_W-1:0] norm_ctrl,

    output wire ev_slice_wait,
    output wire ev_norm_stall
);

  localparam BYTES = `TJW_BEAT_BYTES;
  localparam LANES = BYTES + 2;
  localparam SEC_W = `TJW_SEC_W;
  localparam POS_W = `TJW_POS_W;
  localparam MARKERS = `TJW_MARKERS;
  localparam MK_W = `TJW_MK_W;
  localparam POS_LANES = 1 << POS_W;
  localparam HOLD_W = 15;
  localparam PREFIX_W = (BYTES + 1) * POS_W;
  localparam PRESET = 2;
  localparam SKID_W = `TJW_DATA_W + BYTES * (SEC_W + 5 + 2 * PRESET) + PREFIX_W +
      MARKERS * (MK_W + 1) + FLOW_ID_WIDTH + 4;
  localparam ESC_W = 4;
  localparam MAX_ESCAPES = 11;
  localparam PLUS = 8'h2B;
  localparam SPACE = 8'h20;
  localparam PERCENT = 8'h25;

  function is_hex;
    input [7:0] value;
    begin
      is_hex = ((value >= 8'h30) && (value <= 8'h39)) || ((value >= 8'h41) && (value <= 8'h46)) ||
          ((value >= 8'h61) && (value <= 8'h66));
    end
  endfunction

  // Surviving bytes and the dead lanes before each lane are found ahead of the
  // skid buffer, because compaction alone fills the cycle behind it.
  reg     [`TJW_DATA_W-1:0] entry_data;
  reg     [      BYTES-1:0] entry_alive;
  reg     [    BYTES*2-1:0] entry_kind;
  wire    [   PREFIX_W-1:0] entry_dead;
  integer                   i;

  always @* begin
    for (i = 0; i < BYTES; i = i + 1) begin
      entry_alive[i] = s_byte_keep[i] && (s_byte_section[i*SEC_W+:SEC_W] != `TJW_SEC_DROP);
      entry_data[i*8+:8] = (s_byte_plus[i] && (s_byte_data[i*8+:8] == PLUS)) ? SPACE :
          s_byte_data[i*8+:8];
      entry_kind[i*2+:2] = {entry_data[i*8+:8] == PERCENT, is_hex(entry_data[i*8+:8])};
    end
  end

  tjw_normalizer_count #(
      .LANES(BYTES)
  ) u_count (
      .mask  (~entry_alive),
      .prefix(entry_dead)
  );

  // Moves of the first compaction steps
  wire [BYTES*PRESET-1:0] entry_stay;
  wire [BYTES*PRESET-1:0] entry_take;

  tjw_normalizer_route #(
      .LANES(BYTES),
      .STEPS(PRESET)
  ) u_route (
      .alive   (entry_alive),
      .distance(entry_dead[BYTES*POS_W-1:0]),
      .stay    (entry_stay),
      .take    (entry_take)
  );

  // Input skid buffer
  wire                     in_valid;
  wire                     in_ready;
  wire [       SKID_W-1:0] in_bus;
  wire [  `TJW_DATA_W-1:0] in_data;
  wire [        BYTES-1:0] in_alive;
  wire [      BYTES*2-1:0] in_kind;
  wire [     PREFIX_W-1:0] in_dead;
  wire [ BYTES*PRESET-1:0] in_stay;
  wire [ BYTES*PRESET-1:0] in_take;
  wire [  BYTES*SEC_W-1:0] in_section;
  wire [        BYTES-1:0] in_image;
  wire [        BYTES-1:0] in_no_dict;
  wire [      MARKERS-1:0] in_mark_valid;
  wire [ MARKERS*MK_W-1:0] in_mark;
  wire [FLOW_ID_WIDTH-1:0] in_flow;
  wire                     in_first;
  wire                     in_last;
  wire                     in_init;
  wire                     in_close;

  tjw_skid #(
      .WIDTH(SKID_W)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_byte_valid),
      .s_ready(s_byte_ready),
      .s_data({
        entry_data,
        entry_alive,
        entry_kind,
        entry_dead,
        entry_stay,
        entry_take,
        s_byte_section,
        s_byte_image,
        s_byte_no_dict,
        s_byte_mark_valid,
        s_byte_mark,
        s_byte_flow,
        s_byte_first,
        s_byte_last,
        s_byte_init,
        s_byte_close
      }),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data(in_bus),
      .s_ready_ungated()
  );

  assign {in_data, in_alive, in_kind, in_dead, in_stay, in_take, in_section, in_image, in_no_dict,
          in_mark_valid, in_mark, in_flow, in_first, in_last, in_init, in_close} = in_bus;

  // Compaction, first three steps. The last two follow the stage register.
  wire [ `TJW_DATA_W-1:0] compact_data;
  wire [ BYTES*SEC_W-1:0] compact_section;
  wire [       BYTES-1:0] compact_image;
  wire [       BYTES-1:0] compact_no_dict;
  wire [       BYTES-1:0] compact_alive;
  wire [ BYTES*POS_W-1:0] compact_distance;
  wire [     BYTES*2-1:0] compact_kind;
  reg  [       POS_W-1:0] compact_count;
  reg  [MARKERS*MK_W-1:0] compact_mark;
  reg  [       POS_W-1:0] mark_pos;

  tjw_normalizer_compact #(
      .LANES (BYTES),
      .FIRST (0),
      .STEPS (3),
      .TAG_W (2),
      .PRESET(PRESET)
  ) u_compact_low (
      .in_data     (in_data),
      .in_section  (in_section),
      .in_image    (in_image),
      .in_no_dict  (in_no_dict),
      .in_alive    (in_alive),
      .in_distance (in_dead[BYTES*POS_W-1:0]),
      .in_tag      (in_kind),
      .in_stay     (in_stay),
      .in_take     (in_take),
      .out_data    (compact_data),
      .out_section (compact_section),
      .out_image   (compact_image),
      .out_no_dict (compact_no_dict),
      .out_alive   (compact_alive),
      .out_distance(compact_distance),
      .out_tag     (compact_kind)
  );

  // Markers count surviving lanes
  wire [POS_LANES*POS_W-1:0] dead_pad = {{((POS_LANES - BYTES - 1) * POS_W) {1'b0}}, in_dead};

  always @* begin
    compact_count = BYTES[POS_W-1:0] - in_dead[BYTES*POS_W+:POS_W];
    compact_mark  = in_mark;
    for (i = 0; i < MARKERS; i = i + 1) begin
      mark_pos = in_mark[i*MK_W+:POS_W];
      if (mark_pos > BYTES[POS_W-1:0]) begin
        mark_pos = BYTES[POS_W-1:0];
      end
      compact_mark[i*MK_W+:POS_W] = mark_pos - dead_pad[mark_pos*POS_W+:POS_W];
    end
  end

  // Stage registers
  reg                        a_valid_reg;
  reg  [    `TJW_DATA_W-1:0] a_data_reg;
  reg  [    BYTES*SEC_W-1:0] a_section_reg;
  reg  [          BYTES-1:0] a_image_reg;
  reg  [          BYTES-1:0] a_no_dict_reg;
  reg  [          POS_W-1:0] a_count_reg;
  reg  [          BYTES-1:0] a_alive_reg;
  reg  [    BYTES*POS_W-1:0] a_distance_reg;
  reg  [        BYTES*2-1:0] a_kind_reg;
  reg  [        MARKERS-1:0] a_mark_valid_reg;
  reg  [   MARKERS*MK_W-1:0] a_mark_reg;
  reg  [  FLOW_ID_WIDTH-1:0] a_flow_reg;
  reg                        a_first_reg;
  reg                        a_last_reg;
  reg                        a_init_reg;
  reg                        a_close_reg;

  reg                        h_valid_reg;
  reg  [    `TJW_DATA_W-1:0] h_data_reg;
  reg  [    BYTES*SEC_W-1:0] h_section_reg;
  reg  [          BYTES-1:0] h_image_reg;
  reg  [          BYTES-1:0] h_no_dict_reg;
  reg  [          POS_W-1:0] h_count_reg;
  reg  [        MARKERS-1:0] h_mark_valid_reg;
  reg  [   MARKERS*MK_W-1:0] h_mark_reg;
  reg  [  FLOW_ID_WIDTH-1:0] h_flow_reg;
  reg                        h_last_reg;
  reg                        h_close_reg;
  reg                        h_first_reg;
  reg                        h_init_reg;
  reg  [          BYTES-1:0] h_escape_reg;
  reg  [        BYTES*2-1:0] h_kind_reg;
  reg  [            BYTES:0] h_break_reg;
  reg  [            BYTES:0] h_mark_at_reg;

  reg                        b_valid_reg;
  reg  [        LANES*8-1:0] b_data_reg;
  reg  [    LANES*SEC_W-1:0] b_section_reg;
  reg  [          LANES-1:0] b_image_reg;
  reg  [          LANES-1:0] b_no_dict_reg;
  reg  [          LANES-1:0] b_alive_reg;
  reg  [(LANES+1)*ESC_W-1:0] b_escapes_before_reg;
  reg                        b_held_escape_reg;
  reg  [        MARKERS-1:0] b_mark_valid_reg;
  reg  [   MARKERS*MK_W-1:0] b_mark_reg;
  reg  [  FLOW_ID_WIDTH-1:0] b_flow_reg;
  reg                        b_first_reg;
  reg                        b_last_reg;
  reg                        b_init_reg;
  reg                        b_close_reg;

  reg                        p_valid_reg;
  reg  [        LANES*8-1:0] p_data_reg;
  reg  [    LANES*SEC_W-1:0] p_section_reg;
  reg  [          LANES-1:0] p_image_reg;
  reg  [          LANES-1:0] p_no_dict_reg;
  reg  [          POS_W-1:0] p_count_reg;
  reg  [                2:0] p_mark_count_reg;
  reg  [        MARKERS-1:0] p_mark_valid_reg;
  reg  [   MARKERS*MK_W-1:0] p_mark_reg;
  reg  [  FLOW_ID_WIDTH-1:0] p_flow_reg;
  reg                        p_first_reg;
  reg                        p_last_reg;
  reg                        p_init_reg;
  reg                        p_close_reg;

  // Handshakes between stages
  wire                       repack_take;
  wire                       lookup_ready;
  wire                       p_free = !p_valid_reg || repack_take;
  wire                       b_move = b_valid_reg && p_free;
  wire                       b_free = !b_valid_reg || b_move;
  wire                       h_move = h_valid_reg && b_free;
  wire                       h_free = !h_valid_reg || h_move;
  wire                       a_move = a_valid_reg && h_free;
  wire                       a_free = !a_valid_reg || a_move;

  assign in_ready = a_free && (!in_first || lookup_ready);

  wire a_load = in_valid && in_ready;

  // Held escape of the flow, looked up as a segment's first beat enters stage A
  wire [HOLD_W-1:0] hold_in;
  wire [HOLD_W-1:0] hold_out;

  tjw_ctx_stage #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .DATA_WIDTH   (HOLD_W)
  ) u_context (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(in_valid && in_first && a_free),
      .lookup_flow (in_flow),
      .lookup_ready(lookup_ready),
      .wait_event  (ev_slice_wait),
      .load        (a_move),
      .load_flow   (a_flow_reg),
      .load_first  (a_first_reg),
      .load_init   (a_init_reg),
      .stage_flow  (h_flow_reg),
      .advance     (h_move),
      .advance_last(h_last_reg),
      .state_next  (hold_out),
      .state_in    (hold_in)
  );

  // Decoding
  wire [LANES*8-1:0] decode_data;
  wire [LANES*SEC_W-1:0] decode_section;
  wire [LANES-1:0] decode_image;
  wire [LANES-1:0] decode_no_dict;
  wire [LANES-1:0] decode_alive;
  wire front_escape;
  wire [MARKERS*MK_W-1:0] decode_mark;

  tjw_normalizer_decode #(
      .HOLD_W(HOLD_W)
  ) u_decode (
      .in_data         (h_data_reg),
      .in_section      (h_section_reg),
      .in_image        (h_image_reg),
      .in_no_dict      (h_no_dict_reg),
      .in_count        (h_count_reg),
      .in_kind         (h_kind_reg),
      .in_break        (h_break_reg),
      .in_mark_at      (h_mark_at_reg),
      .in_mark         (h_mark_reg),
      .flush           (h_last_reg && h_close_reg),
      .hold_in         (hold_in),
      .out_data        (decode_data),
      .out_section     (decode_section),
      .out_image       (decode_image),
      .out_no_dict     (decode_no_dict),
      .out_alive       (decode_alive),
      .out_front_escape(front_escape),
      .out_mark        (decode_mark),
      .hold_out        (hold_out)
  );

  // Stage A: compacted beat
  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else if (a_free) begin
      a_valid_reg <= a_load;
    end
  end

  always @(posedge clk) begin
    if (a_load) begin
      a_data_reg       <= compact_data;
      a_section_reg    <= compact_section;
      a_image_reg      <= compact_image;
      a_no_dict_reg    <= compact_no_dict;
      a_count_reg      <= compact_count;
      a_alive_reg      <= compact_alive;
      a_distance_reg   <= compact_distance;
      a_kind_reg       <= compact_kind;
      a_mark_valid_reg <= in_mark_valid;
      a_mark_reg       <= compact_mark;
      a_flow_reg       <= in_flow;
      a_first_reg      <= in_first;
      a_last_reg       <= in_last;
      a_init_reg       <= in_init;
      a_close_reg      <= in_close;
    end
  end

  // Compaction, last two steps
  wire [`TJW_DATA_W-1:0] packed_data;
  wire [BYTES*SEC_W-1:0] packed_section;
  wire [      BYTES-1:0] packed_image;
  wire [      BYTES-1:0] packed_no_dict;
  wire [    BYTES*2-1:0] packed_kind;
  /* verilator lint_off UNUSEDSIGNAL */
  // Survivor flags and distances are spent once the last step is done.
  wire [      BYTES-1:0] packed_alive;
  wire [BYTES*POS_W-1:0] packed_distance;
  /* verilator lint_on UNUSEDSIGNAL */

  tjw_normalizer_compact #(
      .LANES(BYTES),
      .FIRST(3),
      .STEPS(2),
      .TAG_W(2)
  ) u_compact_high (
      .in_data     (a_data_reg),
      .in_section  (a_section_reg),
      .in_image    (a_image_reg),
      .in_no_dict  (a_no_dict_reg),
      .in_alive    (a_alive_reg),
      .in_distance (a_distance_reg),
      .in_tag      (a_kind_reg),
      .in_stay     ({BYTES{1'b0}}),
      .in_take     ({BYTES{1'b0}}),
      .out_data    (packed_data),
      .out_section (packed_section),
      .out_image   (packed_image),
      .out_no_dict (packed_no_dict),
      .out_alive   (packed_alive),
      .out_distance(packed_distance),
      .out_tag     (packed_kind)
  );

  // Run breaks and escapes inside the compacted beat. They do not depend on
  // the held bytes, so they are found here, ahead of the decoder, and the
  // escapes are counted beside it.
  reg [  BYTES:0] beat_mark_at;
  reg [BYTES-1:0] beat_escape;
  reg [  BYTES:0] beat_break;
  reg [POS_W-1:0] beat_mark_pos;

  always @* begin
    beat_mark_at = {(BYTES + 1) {1'b0}};
    for (i = 0; i < MARKERS; i = i + 1) begin
      beat_mark_pos = a_mark_reg[i*MK_W+:POS_W];
      if (a_mark_valid_reg[i] && (beat_mark_pos <= BYTES[POS_W-1:0])) begin
        beat_mark_at[beat_mark_pos] = 1'b1;
      end
    end
    beat_break[0] = beat_mark_at[0];
    for (i = 1; i <= BYTES; i = i + 1) begin
      if (i < BYTES) begin
        beat_break[i] = (packed_section[i*SEC_W+:SEC_W] != packed_section[(i-1)*SEC_W+:SEC_W]) ||
            beat_mark_at[i];
      end else begin
        beat_break[i] = (packed_section[(i-1)*SEC_W+:SEC_W] != {SEC_W{1'b0}}) || beat_mark_at[i];
      end
    end
    beat_escape = {BYTES{1'b0}};
    for (i = 0; i + 2 < BYTES; i = i + 1) begin
      beat_escape[i] = (i + 2 < a_count_reg) && packed_kind[i*2+1] &&
          (packed_section[i*SEC_W+:SEC_W] != `TJW_SEC_SEP) && packed_kind[(i+1)*2] &&
          packed_kind[(i+2)*2] &&
          (packed_section[(i+1)*SEC_W+:SEC_W] == packed_section[i*SEC_W+:SEC_W]) &&
          (packed_section[(i+2)*SEC_W+:SEC_W] == packed_section[i*SEC_W+:SEC_W]) &&
          !beat_mark_at[i+1] && !beat_mark_at[i+2];
    end
  end

  // Stage H: compacted beat and the held escape it starts from. The slice
  // result is registered here, so its forwarding path never feeds the decoder.
  always @(posedge clk) begin
    if (!rst_n) begin
      h_valid_reg <= 1'b0;
    end else if (h_free) begin
      h_valid_reg <= a_move;
    end
  end

  always @(posedge clk) begin
    if (a_move) begin
      h_data_reg       <= packed_data;
      h_section_reg    <= packed_section;
      h_image_reg      <= packed_image;
      h_no_dict_reg    <= packed_no_dict;
      h_count_reg      <= a_count_reg;
      h_mark_valid_reg <= a_mark_valid_reg;
      h_mark_reg       <= a_mark_reg;
      h_flow_reg       <= a_flow_reg;
      h_first_reg      <= a_first_reg;
      h_last_reg       <= a_last_reg;
      h_init_reg       <= a_init_reg;
      h_close_reg      <= a_close_reg;
      h_escape_reg     <= beat_escape;
      h_kind_reg       <= packed_kind;
      h_break_reg      <= beat_break;
      h_mark_at_reg    <= beat_mark_at;
    end
  end

  // Escapes before each lane of the decoded chunk: those inside the beat,
  // moved behind the held bytes. The held escape, if any, is kept apart and
  // added in the pack stage, to spare its late flag a wide increment.
  reg [(BYTES+1)*ESC_W-1:0] beat_escapes_before;
  integer d;
  reg [(LANES+1)*ESC_W-1:0] escapes_before;
  wire [1:0] held_count = hold_in[1:0];
  wire held_escape = (held_count != 2'd0) && front_escape;

  always @* begin
    beat_escapes_before = {((BYTES + 1) * ESC_W) {1'b0}};
    for (i = 1; i <= BYTES; i = i + 1) begin
      beat_escapes_before[i*ESC_W+:ESC_W] = {{(ESC_W - 1) {1'b0}}, h_escape_reg[i-1]};
    end
    for (d = 1; d <= BYTES; d = d * 2) begin
      for (i = BYTES; i >= d; i = i - 1) begin
        beat_escapes_before[i*ESC_W+:ESC_W] = beat_escapes_before[i*ESC_W+:ESC_W] +
            beat_escapes_before[(i-d)*ESC_W+:ESC_W];
      end
    end
    // The lanes past the beat's end hold its total
    escapes_before = {
      beat_escapes_before[BYTES*ESC_W+:ESC_W],
      beat_escapes_before[BYTES*ESC_W+:ESC_W],
      beat_escapes_before
    } << (held_count * ESC_W);
  end

  // Stage B: decoded chunk and the held escape
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else if (b_free) begin
      b_valid_reg <= h_move;
    end
  end

  always @(posedge clk) begin
    if (h_move) begin
      b_data_reg           <= decode_data;
      b_section_reg        <= decode_section;
      b_image_reg          <= decode_image;
      b_no_dict_reg        <= decode_no_dict;
      b_alive_reg          <= decode_alive;
      b_escapes_before_reg <= escapes_before;
      b_held_escape_reg    <= held_escape;
      b_mark_valid_reg     <= h_mark_valid_reg;
      b_mark_reg           <= decode_mark;
      b_flow_reg           <= h_flow_reg;
      b_first_reg          <= h_first_reg;
      b_last_reg           <= h_last_reg;
      b_init_reg           <= h_init_reg;
      b_close_reg          <= h_close_reg;
    end
  end

  // Stage P: decoded bytes packed to the front

  // A lane that dies ahead of a survivor is a digit of an escape lying wholly
  // before it, so a survivor moves down by twice the escapes ahead of it. An
  // escape takes three lanes, so each output lane picks from 12 candidates.
  // Markers never fall inside an escape and shift the same way. Only the total
  // also loses the held tail and the lanes past the end, so it is counted apart.
  reg [LANES*8-1:0] pack_data;
  reg [LANES*SEC_W-1:0] pack_section;
  reg [LANES-1:0] pack_image;
  reg [LANES-1:0] pack_no_dict;
  reg [POS_W-1:0] pack_count;
  reg [MARKERS*MK_W-1:0] pack_mark;
  reg [POS_W-1:0] pack_mark_pos;
  reg [ESC_W-1:0] pack_escapes;
  reg [2:0] pack_mark_count;
  integer e;
  integer m;
  wire [POS_LANES*ESC_W-1:0] escapes_pad = {
    {((POS_LANES - LANES - 1) * ESC_W) {1'b0}}, b_escapes_before_reg
  };

  always @* begin
    pack_data    = {(LANES * 8) {1'b0}};
    pack_section = {(LANES * SEC_W) {1'b0}};
    pack_image   = {LANES{1'b0}};
    pack_no_dict = {LANES{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      for (e = 0; e <= MAX_ESCAPES; e = e + 1) begin
        if ((i + 2 * e < LANES) && b_alive_reg[i+2*e] &&
            (b_escapes_before_reg[(i+2*e)*ESC_W+:ESC_W] ==
             ((b_held_escape_reg && (i + 2 * e >= 1)) ? e[ESC_W-1:0] - 1'b1 : e[ESC_W-1:0]))) begin
          pack_data[i*8+:8]            = b_data_reg[(i+2*e)*8+:8];
          pack_section[i*SEC_W+:SEC_W] = b_section_reg[(i+2*e)*SEC_W+:SEC_W];
          pack_image[i]                = b_image_reg[i+2*e];
          pack_no_dict[i]              = b_no_dict_reg[i+2*e];
        end
      end
    end
  end

  always @* begin
    pack_count = {POS_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      pack_count = pack_count + {{(POS_W - 1) {1'b0}}, b_alive_reg[i]};
    end
    pack_mark       = b_mark_reg;
    pack_escapes    = {ESC_W{1'b0}};
    pack_mark_count = 3'd0;
    for (m = 0; m < MARKERS; m = m + 1) begin
      pack_mark_count = pack_mark_count + {2'b00, b_mark_valid_reg[m]};
      pack_mark_pos   = b_mark_reg[m*MK_W+:POS_W];
      if (pack_mark_pos >= LANES[POS_W-1:0]) begin
        pack_mark[m*MK_W+:POS_W] = pack_count;
      end else begin
        pack_escapes = escapes_pad[pack_mark_pos*ESC_W+:ESC_W] +
            {{(ESC_W - 1) {1'b0}}, b_held_escape_reg && (pack_mark_pos != 0)};
        pack_mark[m*MK_W+:POS_W] = pack_mark_pos - {{(POS_W - ESC_W - 1) {1'b0}}, pack_escapes, 1'b0};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      p_valid_reg <= 1'b0;
    end else if (p_free) begin
      p_valid_reg <= b_move;
    end
  end

  always @(posedge clk) begin
    if (b_move) begin
      p_data_reg       <= pack_data;
      p_section_reg    <= pack_section;
      p_image_reg      <= pack_image;
      p_no_dict_reg    <= pack_no_dict;
      p_count_reg      <= pack_count;
      p_mark_count_reg <= pack_mark_count;
      p_mark_valid_reg <= b_mark_valid_reg;
      p_mark_reg       <= pack_mark;
      p_flow_reg       <= b_flow_reg;
      p_first_reg      <= b_first_reg;
      p_last_reg       <= b_last_reg;
      p_init_reg       <= b_init_reg;
      p_close_reg      <= b_close_reg;
    end
  end

  // Repacking and output
  tjw_normalizer_repack #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH)
  ) u_repack (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (p_valid_reg),
      .s_ready     (repack_take),
      .s_data      (p_data_reg),
      .s_section   (p_section_reg),
      .s_image     (p_image_reg),
      .s_no_dict   (p_no_dict_reg),
      .s_count     (p_count_reg),
      .s_mark_count(p_mark_count_reg),
      .s_mark_valid(p_mark_valid_reg),
      .s_mark      (p_mark_reg),
      .s_flow      (p_flow_reg),
      .s_first     (p_first_reg),
      .s_last      (p_last_reg),
      .s_init      (p_init_reg),
      .s_close     (p_close_reg),
      .m_valid     (m_norm_valid),
      .m_ready     (m_norm_ready),
      .m_data      (m_norm_data),
      .m_keep      (m_norm_keep),
      .m_section   (m_norm_section),
      .m_image     (m_norm_image),
      .m_no_dict   (m_norm_no_dict),
      .m_mark_valid(m_norm_mark_valid),
      .m_mark      (m_norm_mark),
      .m_flow      (m_norm_flow),
      .m_first     (m_norm_first),
      .m_last      (m_norm_last),
      .m_init      (m_norm_init),
      .m_close     (m_norm_close)
  );

endmodule
