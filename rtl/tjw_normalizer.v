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

    output wire ev_slice_wait
);

  localparam BYTES = `TJW_BEAT_BYTES;
  localparam LANES = BYTES + 2;
  localparam SEC_W = `TJW_SEC_W;
  localparam POS_W = `TJW_POS_W;
  localparam MARKERS = `TJW_MARKERS;
  localparam MK_W = `TJW_MK_W;
  localparam HOLD_W = 15;
  localparam PREFIX_W = (BYTES + 1) * POS_W;
  localparam SKID_W = `TJW_DATA_W + BYTES * (SEC_W + 3) + PREFIX_W + MARKERS * (MK_W + 1) +
      FLOW_ID_WIDTH + 4;
  localparam PLUS = 8'h2B;
  localparam SPACE = 8'h20;

  // Surviving bytes and their prefix counts are found ahead of the skid buffer,
  // because compaction alone fills the cycle behind it.
  reg     [`TJW_DATA_W-1:0] entry_data;
  reg     [      BYTES-1:0] entry_alive;
  wire    [   PREFIX_W-1:0] entry_prefix;
  integer                   i;

  always @* begin
    for (i = 0; i < BYTES; i = i + 1) begin
      entry_alive[i] = s_byte_keep[i] && (s_byte_section[i*SEC_W+:SEC_W] != `TJW_SEC_DROP);
      entry_data[i*8+:8] = (s_byte_plus[i] && (s_byte_data[i*8+:8] == PLUS)) ? SPACE :
          s_byte_data[i*8+:8];
    end
  end

  tjw_normalizer_count #(
      .LANES(BYTES)
  ) u_count (
      .alive (entry_alive),
      .prefix(entry_prefix)
  );

  // Input skid buffer
  wire                     in_valid;
  wire                     in_ready;
  wire [       SKID_W-1:0] in_bus;
  wire [  `TJW_DATA_W-1:0] in_data;
  wire [        BYTES-1:0] in_alive;
  wire [     PREFIX_W-1:0] in_prefix;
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
        entry_prefix,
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
      .m_data(in_bus)
  );

  assign {in_data, in_alive, in_prefix, in_section, in_image, in_no_dict, in_mark_valid, in_mark,
          in_flow, in_first, in_last, in_init, in_close} = in_bus;

  // Compaction
  wire [ `TJW_DATA_W-1:0] compact_data;
  wire [ BYTES*SEC_W-1:0] compact_section;
  wire [       BYTES-1:0] compact_image;
  wire [       BYTES-1:0] compact_no_dict;
  wire [       POS_W-1:0] compact_count;
  wire [MARKERS*MK_W-1:0] compact_mark;

  tjw_normalizer_compact #(
      .LANES(BYTES)
  ) u_compact (
      .in_data    (in_data),
      .in_alive   (in_alive),
      .in_prefix  (in_prefix),
      .in_section (in_section),
      .in_image   (in_image),
      .in_no_dict (in_no_dict),
      .in_mark    (in_mark),
      .out_data   (compact_data),
      .out_section(compact_section),
      .out_image  (compact_image),
      .out_no_dict(compact_no_dict),
      .out_count  (compact_count),
      .out_mark   (compact_mark)
  );

  // Stage registers
  reg                      a_valid_reg;
  reg  [  `TJW_DATA_W-1:0] a_data_reg;
  reg  [  BYTES*SEC_W-1:0] a_section_reg;
  reg  [        BYTES-1:0] a_image_reg;
  reg  [        BYTES-1:0] a_no_dict_reg;
  reg  [        POS_W-1:0] a_count_reg;
  reg  [      MARKERS-1:0] a_mark_valid_reg;
  reg  [ MARKERS*MK_W-1:0] a_mark_reg;
  reg  [FLOW_ID_WIDTH-1:0] a_flow_reg;
  reg                      a_first_reg;
  reg                      a_last_reg;
  reg                      a_init_reg;
  reg                      a_close_reg;

  reg                      b_valid_reg;
  reg  [      LANES*8-1:0] b_data_reg;
  reg  [  LANES*SEC_W-1:0] b_section_reg;
  reg  [        LANES-1:0] b_image_reg;
  reg  [        LANES-1:0] b_no_dict_reg;
  reg  [        LANES-1:0] b_alive_reg;
  reg  [      MARKERS-1:0] b_mark_valid_reg;
  reg  [ MARKERS*MK_W-1:0] b_mark_reg;
  reg  [FLOW_ID_WIDTH-1:0] b_flow_reg;
  reg                      b_first_reg;
  reg                      b_last_reg;
  reg                      b_init_reg;
  reg                      b_close_reg;

  reg                      p_valid_reg;
  reg  [      LANES*8-1:0] p_data_reg;
  reg  [  LANES*SEC_W-1:0] p_section_reg;
  reg  [        LANES-1:0] p_image_reg;
  reg  [        LANES-1:0] p_no_dict_reg;
  reg  [        POS_W-1:0] p_count_reg;
  reg  [      MARKERS-1:0] p_mark_valid_reg;
  reg  [ MARKERS*MK_W-1:0] p_mark_reg;
  reg  [FLOW_ID_WIDTH-1:0] p_flow_reg;
  reg                      p_first_reg;
  reg                      p_last_reg;
  reg                      p_init_reg;
  reg                      p_close_reg;

  reg  [       HOLD_W-1:0] hold_reg;
  reg                      store_valid_reg;
  reg  [FLOW_ID_WIDTH-1:0] store_flow_reg;

  // Handshakes between stages
  wire                     repack_take;
  wire                     lookup_ready;
  wire                     p_free = !p_valid_reg || repack_take;
  wire                     b_move = b_valid_reg && p_free;
  wire                     b_free = !b_valid_reg || b_move;
  wire                     a_move = a_valid_reg && b_free;
  wire                     a_free = !a_valid_reg || a_move;

  assign in_ready = a_free && (!in_first || lookup_ready);

  wire a_load = in_valid && in_ready;

  // Context slice
  wire [HOLD_W-1:0] ctx_data;

  tjw_ctx_slice #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .DATA_WIDTH   (HOLD_W)
  ) u_slice (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(in_valid && in_first && a_free),
      .lookup_flow (in_flow),
      .lookup_ready(lookup_ready),
      .ctx_data    (ctx_data),
      .store_valid (store_valid_reg),
      .store_flow  (store_flow_reg),
      .store_data  (hold_reg),
      .wait_event  (ev_slice_wait)
  );

  // Decoding
  wire [HOLD_W-1:0] hold_in = a_first_reg ? (a_init_reg ? {HOLD_W{1'b0}} : ctx_data) : hold_reg;
  wire [HOLD_W-1:0] hold_out;
  wire [LANES*8-1:0] decode_data;
  wire [LANES*SEC_W-1:0] decode_section;
  wire [LANES-1:0] decode_image;
  wire [LANES-1:0] decode_no_dict;
  wire [LANES-1:0] decode_alive;
  wire [MARKERS*MK_W-1:0] decode_mark;

  tjw_normalizer_decode #(
      .HOLD_W(HOLD_W)
  ) u_decode (
      .in_data      (a_data_reg),
      .in_section   (a_section_reg),
      .in_image     (a_image_reg),
      .in_no_dict   (a_no_dict_reg),
      .in_count     (a_count_reg),
      .in_mark_valid(a_mark_valid_reg),
      .in_mark      (a_mark_reg),
      .flush        (a_last_reg && a_close_reg),
      .hold_in      (hold_in),
      .out_data     (decode_data),
      .out_section  (decode_section),
      .out_image    (decode_image),
      .out_no_dict  (decode_no_dict),
      .out_alive    (decode_alive),
      .out_mark     (decode_mark),
      .hold_out     (hold_out)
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
      a_mark_valid_reg <= in_mark_valid;
      a_mark_reg       <= compact_mark;
      a_flow_reg       <= in_flow;
      a_first_reg      <= in_first;
      a_last_reg       <= in_last;
      a_init_reg       <= in_init;
      a_close_reg      <= in_close;
    end
  end

  // Stage B: decoded chunk and the held escape
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg     <= 1'b0;
      hold_reg        <= {HOLD_W{1'b0}};
      store_valid_reg <= 1'b0;
      store_flow_reg  <= {FLOW_ID_WIDTH{1'b0}};
    end else begin
      if (b_free) begin
        b_valid_reg <= a_move;
      end
      if (a_move) begin
        hold_reg <= hold_out;
      end
      store_valid_reg <= a_move && a_last_reg;
      if (a_move) begin
        store_flow_reg <= a_flow_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (a_move) begin
      b_data_reg       <= decode_data;
      b_section_reg    <= decode_section;
      b_image_reg      <= decode_image;
      b_no_dict_reg    <= decode_no_dict;
      b_alive_reg      <= decode_alive;
      b_mark_valid_reg <= a_mark_valid_reg;
      b_mark_reg       <= decode_mark;
      b_flow_reg       <= a_flow_reg;
      b_first_reg      <= a_first_reg;
      b_last_reg       <= a_last_reg;
      b_init_reg       <= a_init_reg;
      b_close_reg      <= a_close_reg;
    end
  end

  // Stage P: decoded bytes packed to the front
  wire [        LANES*8-1:0] pack_data;
  wire [    LANES*SEC_W-1:0] pack_section;
  wire [          LANES-1:0] pack_image;
  wire [          LANES-1:0] pack_no_dict;
  wire [          POS_W-1:0] pack_count;
  wire [   MARKERS*MK_W-1:0] pack_mark;
  wire [(LANES+1)*POS_W-1:0] pack_prefix;

  tjw_normalizer_count #(
      .LANES(LANES)
  ) u_pack_count (
      .alive (b_alive_reg),
      .prefix(pack_prefix)
  );

  tjw_normalizer_compact #(
      .LANES(LANES)
  ) u_pack (
      .in_data    (b_data_reg),
      .in_alive   (b_alive_reg),
      .in_prefix  (pack_prefix),
      .in_section (b_section_reg),
      .in_image   (b_image_reg),
      .in_no_dict (b_no_dict_reg),
      .in_mark    (b_mark_reg),
      .out_data   (pack_data),
      .out_section(pack_section),
      .out_image  (pack_image),
      .out_no_dict(pack_no_dict),
      .out_count  (pack_count),
      .out_mark   (pack_mark)
  );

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
