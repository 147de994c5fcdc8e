// Request framer. Each beat is framed in one pass over its 32 bytes, which
// gives every byte a section and places request-end markers between bytes.
// The flow's framing state is read from the context slice when a segment's
// first beat moves into the framing stage and written back after its last
// beat. A beat with more than four request ends is sent as several beats.

`include "tjw_defs.vh"

module tjw_framer #(
    parameter FLOW_ID_WIDTH = 12
) (
    input wire clk,
    input wire rst_n,

    // Segment beats
    input  wire                       s_seg_valid,
    output wire                       s_seg_ready,
    input  wire [    `TJW_DATA_W-1:0] s_seg_data,
    input  wire [`TJW_BEAT_BYTES-1:0] s_seg_keep,
    input  wire [  FLOW_ID_WIDTH-1:0] s_seg_flow,
    input  wire                       s_seg_first,
    input  wire                       s_seg_last,
    input  wire                       s_seg_init,
    input  wire                       s_seg_close,
    input  wire                       s_seg_abort,
    input  wire                       s_seg_expire,

    // Byte beats
    output wire                                  m_byte_valid,
    input  wire                                  m_byte_ready,
    output wire [               `TJW_DATA_W-1:0] m_byte_data,
    output wire [           `TJW_BEAT_BYTES-1:0] m_byte_keep,
    output wire [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] m_byte_section,
    output wire [           `TJW_BEAT_BYTES-1:0] m_byte_plus,
    output wire [           `TJW_BEAT_BYTES-1:0] m_byte_image,
    output wire [           `TJW_BEAT_BYTES-1:0] m_byte_no_dict,
    output wire [              `TJW_MARKERS-1:0] m_byte_mark_valid,
    output wire [    `TJW_MARKERS*`TJW_MK_W-1:0] m_byte_mark,
    output wire [             FLOW_ID_WIDTH-1:0] m_byte_flow,
    output wire                                  m_byte_first,
    output wire                                  m_byte_last,
    output wire                                  m_byte_init,
    output wire                                  m_byte_close,

    // Dictionary images
    input  wire       dict_active_valid,
    input  wire       dict_active_image,
    output wire [2:0] img_acquire,
    output wire       img_acquire_image,

    // Events
    output wire [`TJW_BYTE_COUNT_W-1:0] ev_discard_bytes,
    output wire                         ev_slow,
    output wire                         ev_slice_wait
);

  localparam CTX_W = 165;
  localparam IN_W = `TJW_DATA_W + `TJW_BEAT_BYTES + FLOW_ID_WIDTH + 6;
  localparam OUT_W = `TJW_DATA_W + `TJW_BEAT_BYTES * (`TJW_SEC_W + 4) +
      `TJW_MARKERS * (`TJW_MK_W + 1) + FLOW_ID_WIDTH + 4;

  // Input register and spare entry
  reg in_valid_reg;
  reg [IN_W-1:0] in_beat_reg;
  reg spare_valid_reg;
  reg [IN_W-1:0] spare_beat_reg;
  wire in_take;

  wire [IN_W-1:0] s_beat = {
    s_seg_data,
    s_seg_keep,
    s_seg_flow,
    s_seg_first,
    s_seg_last,
    s_seg_init,
    s_seg_close,
    s_seg_abort,
    s_seg_expire
  };

  // Ready is gated by reset so that a beat is taken in the first cycle after it.
  assign s_seg_ready = rst_n && !spare_valid_reg;
  wire s_fire = s_seg_valid && s_seg_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg    <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else if (!in_valid_reg || in_take) begin
      in_valid_reg    <= spare_valid_reg || s_fire;
      spare_valid_reg <= 1'b0;
    end else if (s_fire) begin
      spare_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!in_valid_reg || in_take) begin
      in_beat_reg <= spare_valid_reg ? spare_beat_reg : s_beat;
    end else if (s_fire) begin
      spare_beat_reg <= s_beat;
    end
  end

  wire [    `TJW_DATA_W-1:0] in_data;
  wire [`TJW_BEAT_BYTES-1:0] in_keep;
  wire [  FLOW_ID_WIDTH-1:0] in_flow;
  wire                       in_first;
  wire                       in_last;
  wire                       in_init;
  wire                       in_close;
  wire                       in_abort;
  wire                       in_expire;

  assign {in_data, in_keep, in_flow, in_first, in_last, in_init, in_close, in_abort,
          in_expire} = in_beat_reg;

  // Framing stage
  reg                        work_valid_reg;
  reg  [    `TJW_DATA_W-1:0] work_data_reg;
  reg  [`TJW_BEAT_BYTES-1:0] work_keep_reg;
  reg  [  FLOW_ID_WIDTH-1:0] work_flow_reg;
  reg                        work_first_reg;
  reg                        work_last_reg;
  reg                        work_init_reg;
  reg                        work_close_reg;
  reg                        work_abort_reg;
  reg                        work_expire_reg;
  reg  [     `TJW_POS_W-1:0] work_pos_reg;
  reg                        work_fresh_reg;
  reg                        work_piece_first_reg;
  reg  [          CTX_W-1:0] ctx_reg;

  wire                       out_ready;
  wire                       stop;
  wire                       work_step = work_valid_reg && out_ready;
  wire                       work_done = work_step && !stop;
  wire                       work_free = !work_valid_reg || work_done;

  // Context slice
  wire                       lookup_ready;
  wire [          CTX_W-1:0] ctx_data;
  wire                       wait_event;
  reg                        store_valid_reg;
  reg  [  FLOW_ID_WIDTH-1:0] store_flow_reg;

  wire                       lookup_valid = in_valid_reg && in_first && work_free;
  assign in_take = in_valid_reg && work_free && (!in_first || lookup_ready);

  tjw_ctx_slice #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .DATA_WIDTH   (CTX_W)
  ) u_slice (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(lookup_valid),
      .lookup_flow (in_flow),
      .lookup_ready(lookup_ready),
      .ctx_data    (ctx_data),
      .store_valid (store_valid_reg),
      .store_flow  (store_flow_reg),
      .store_data  (ctx_reg),
      .wait_event  (wait_event)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      work_valid_reg  <= 1'b0;
      store_valid_reg <= 1'b0;
    end else begin
      if (in_take) begin
        work_valid_reg <= 1'b1;
      end else if (work_done) begin
        work_valid_reg <= 1'b0;
      end
      store_valid_reg <= work_done && work_last_reg;
    end
  end

  // Parser
  wire [                     CTX_W-1:0] state_in;
  wire [                     CTX_W-1:0] state_out;
  wire [           `TJW_BEAT_BYTES-1:0] parse_keep;
  wire [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] parse_section;
  wire [           `TJW_BEAT_BYTES-1:0] parse_plus;
  wire [           `TJW_BEAT_BYTES-1:0] parse_image;
  wire [           `TJW_BEAT_BYTES-1:0] parse_no_dict;
  wire [              `TJW_MARKERS-1:0] parse_mark_valid;
  wire [    `TJW_MARKERS*`TJW_MK_W-1:0] parse_mark;
  wire [                `TJW_POS_W-1:0] resume_pos;
  wire [         `TJW_BYTE_COUNT_W-1:0] discard_count;
  wire [                           2:0] acquire_count;

  // A new flow starts from the all-zero state
  assign state_in = !work_fresh_reg ? ctx_reg : work_init_reg ? {CTX_W{1'b0}} : ctx_data;

  tjw_framer_parse #(
      .CTX_W(CTX_W)
  ) u_parse (
      .state_in     (state_in),
      .data         (work_data_reg),
      .keep         (work_keep_reg),
      .start_pos    (work_pos_reg),
      .close        (work_close_reg && work_last_reg),
      .abort        (work_abort_reg && work_last_reg),
      .expire       (work_expire_reg),
      .active_valid (dict_active_valid),
      .active_image (dict_active_image),
      .state_out    (state_out),
      .out_keep     (parse_keep),
      .out_section  (parse_section),
      .out_plus     (parse_plus),
      .out_image    (parse_image),
      .out_no_dict  (parse_no_dict),
      .mark_valid   (parse_mark_valid),
      .mark         (parse_mark),
      .stop         (stop),
      .resume_pos   (resume_pos),
      .discard_count(discard_count),
      .acquire_count(acquire_count)
  );

  always @(posedge clk) begin
    if (in_take) begin
      work_data_reg        <= in_data;
      work_keep_reg        <= in_keep;
      work_flow_reg        <= in_flow;
      work_first_reg       <= in_first;
      work_last_reg        <= in_last;
      work_init_reg        <= in_init;
      work_close_reg       <= in_close;
      work_abort_reg       <= in_abort;
      work_expire_reg      <= in_expire;
      work_pos_reg         <= 6'd0;
      work_fresh_reg       <= in_first;
      work_piece_first_reg <= 1'b1;
    end else if (work_step) begin
      work_pos_reg         <= resume_pos;
      work_fresh_reg       <= 1'b0;
      work_piece_first_reg <= 1'b0;
    end
    if (work_step) begin
      ctx_reg <= state_out;
    end
    if (work_done) begin
      store_flow_reg <= work_flow_reg;
    end
  end

  // Events
  reg [`TJW_BYTE_COUNT_W-1:0] discard_count_reg;
  reg [                  2:0] acquire_count_reg;
  reg                         acquire_image_reg;
  reg                         slow_reg;
  reg                         wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      discard_count_reg <= {`TJW_BYTE_COUNT_W{1'b0}};
      acquire_count_reg <= 3'd0;
      acquire_image_reg <= 1'b0;
      slow_reg          <= 1'b0;
      wait_reg          <= 1'b0;
    end else begin
      discard_count_reg <= work_step ? discard_count : {`TJW_BYTE_COUNT_W{1'b0}};
      acquire_count_reg <= work_step ? acquire_count : 3'd0;
      acquire_image_reg <= dict_active_image;
      slow_reg          <= work_step && !work_piece_first_reg;
      wait_reg          <= wait_event;
    end
  end

  assign img_acquire       = acquire_count_reg;
  assign img_acquire_image = acquire_image_reg;
  assign ev_discard_bytes  = discard_count_reg;
  assign ev_slow           = slow_reg;
  assign ev_slice_wait     = wait_reg;

  // Output buffer
  wire [OUT_W-1:0] out_beat = {
    work_data_reg,
    parse_keep,
    parse_section,
    parse_plus,
    parse_image,
    parse_no_dict,
    parse_mark_valid,
    parse_mark,
    work_flow_reg,
    work_first_reg && work_piece_first_reg,
    work_last_reg && !stop,
    work_init_reg && work_piece_first_reg,
    (work_close_reg || work_abort_reg) && work_last_reg && !stop
  };
  wire [OUT_W-1:0] m_beat;

  tjw_skid #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(work_valid_reg),
      .s_ready(out_ready),
      .s_data (out_beat),
      .m_valid(m_byte_valid),
      .m_ready(m_byte_ready),
      .m_data (m_beat)
  );

  assign {m_byte_data, m_byte_keep, m_byte_section, m_byte_plus, m_byte_image, m_byte_no_dict,
          m_byte_mark_valid, m_byte_mark, m_byte_flow, m_byte_first, m_byte_last, m_byte_init,
          m_byte_close} = m_beat;

endmodule
