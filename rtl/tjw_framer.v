// Request framer. The flow state moves from beat to beat in one short step
// per cycle: the bytes are compacted and turned into tables a few cycles
// ahead, and the step only picks among results that the tables already hold
// for every place the carried state can come back in sync with the data.
// The same beat is then walked byte by byte over four pipeline stages from
// the known start state, which gives the sections and request ends.

`include "tjw_defs.vh"
`include "tjw_framer.vh"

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
    input  wire [   `TJW_VHOST_W-1:0] s_seg_vhost,
    input  wire                       s_seg_bound,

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
    output wire [              `TJW_VHOST_W-1:0] m_byte_vhost,
    output wire                                  m_byte_bound,

    // Early verdict enables, virtual hosts
    input wire [`TJW_EARLY_W-1:0] cfg_early,
    input wire                    cfg_vhost_enable,

    // Dictionary images
    input  wire       dict_active_valid,
    input  wire       dict_active_image,
    output wire [5:0] img_acquire,
    output wire       img_acquire_image,

    // Events
    output wire [`TJW_BYTE_COUNT_W-1:0] ev_discard_bytes,
    output wire                         ev_slow,
    output wire                         ev_slice_wait
);

  localparam STATE_W = `TJW_FR_STATE_W;
  localparam TAB_W = `TJW_FR_TAB_W;
  localparam IN_W = `TJW_VHOST_W + 1 + `TJW_DATA_W + `TJW_BEAT_BYTES + FLOW_ID_WIDTH + 6;
  localparam BYTES = `TJW_BEAT_BYTES;
  localparam OUT_W = `TJW_DATA_W + BYTES * (`TJW_SEC_W + 4) + `TJW_MARKERS * (`TJW_MK_W + 1) +
      FLOW_ID_WIDTH + 4 + `TJW_VHOST_W + 1;


  // Input register and spare entry
  reg in_valid_reg;
  reg [IN_W-1:0] in_beat_reg;
  reg spare_valid_reg;
  reg [IN_W-1:0] spare_beat_reg;
  wire in_take;

  wire [IN_W-1:0] s_beat = {
    s_seg_vhost,
    s_seg_bound,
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

  // Beat fields by stage
  `define TJW_FR_B_VHOST(beat) beat[IN_W-1-:`TJW_VHOST_W]
  `define TJW_FR_B_BOUND(beat) beat[IN_W-1-`TJW_VHOST_W]
  `define TJW_FR_B_DATA(beat) beat[IN_W-2-`TJW_VHOST_W-:`TJW_DATA_W]
  `define TJW_FR_B_KEEP(beat) beat[FLOW_ID_WIDTH+6+:BYTES]
  `define TJW_FR_B_FLOW(beat) beat[FLOW_ID_WIDTH+5:6]
  `define TJW_FR_B_FIRST(beat) beat[5]
  `define TJW_FR_B_LAST(beat) beat[4]
  `define TJW_FR_B_INIT(beat) beat[3]
  `define TJW_FR_B_CLOSE(beat) beat[2]
  `define TJW_FR_B_ABORT(beat) beat[1]
  `define TJW_FR_B_EXPIRE(beat) beat[0]

  // Handshake along the pipeline
  reg pre1_valid_reg;
  reg pre2_valid_reg;
  reg pre3_valid_reg;
  reg pre4_valid_reg;
  reg work_valid_reg;
  wire pack_ready;
  wire lookup_ready;

  wire [4:0] walk_free;
  wire [4:0] walk_valid;
  assign walk_free[4] = pack_ready;
  genvar stage;
  generate
    for (stage = 0; stage < 4; stage = stage + 1) begin : g_free
      assign walk_free[stage] = !walk_valid[stage+1] || walk_free[stage+1];
    end
  endgenerate

  reg [IN_W-1:0] pre1_beat_reg;
  reg [IN_W-1:0] pre2_beat_reg;
  reg [IN_W-1:0] pre3_beat_reg;
  reg [IN_W-1:0] pre4_beat_reg;
  reg [IN_W-1:0] work_beat_reg;

  wire work_free = !work_valid_reg || walk_free[0];
  wire work_done = work_valid_reg && walk_free[0];
  wire pre4_free = !pre4_valid_reg || work_free;
  wire pre4_take = pre4_valid_reg && work_free;
  wire pre3_first = `TJW_FR_B_FIRST(pre3_beat_reg);
  wire pre3_take = pre3_valid_reg && pre4_free && (!pre3_first || lookup_ready);
  wire pre3_free = !pre3_valid_reg || pre3_take;
  wire pre2_free = !pre2_valid_reg || pre3_free;
  wire pre1_free = !pre1_valid_reg || pre2_free;
  assign in_take = in_valid_reg && pre1_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      pre1_valid_reg <= 1'b0;
      pre2_valid_reg <= 1'b0;
      pre3_valid_reg <= 1'b0;
      pre4_valid_reg <= 1'b0;
      work_valid_reg <= 1'b0;
    end else begin
      if (pre1_free) begin
        pre1_valid_reg <= in_take;
      end
      if (pre2_free) begin
        pre2_valid_reg <= pre1_valid_reg;
      end
      if (pre3_free) begin
        pre3_valid_reg <= pre2_valid_reg;
      end
      if (pre4_free) begin
        pre4_valid_reg <= pre3_take;
      end
      if (work_free) begin
        work_valid_reg <= pre4_take;
      end
    end
  end

  always @(posedge clk) begin
    if (pre1_free) begin
      pre1_beat_reg <= in_beat_reg;
    end
    if (pre2_free) begin
      pre2_beat_reg <= pre1_beat_reg;
    end
    if (pre3_free) begin
      pre3_beat_reg <= pre2_beat_reg;
    end
    if (pre4_free) begin
      pre4_beat_reg <= pre3_beat_reg;
    end
    if (work_free) begin
      work_beat_reg <= pre4_beat_reg;
    end
  end

  // Tables for the state step
  wire [TAB_W-1:0] work_table;
  wire [`TJW_FR_RANKS_W-1:0] work_ranks;

  tjw_framer_tables u_tables (
      .clk       (clk),
      .load1     (pre1_free),
      .load2     (pre2_free),
      .load3     (pre3_free),
      .load4     (pre4_free),
      .load_work (work_free),
      .in_data   (`TJW_FR_B_DATA(in_beat_reg)),
      .in_keep   (`TJW_FR_B_KEEP(in_beat_reg)),
      .work_table(work_table),
      .work_ranks(work_ranks)
  );

  // Context slice, read while the segment's first beat waits in the last table stage
  wire [STATE_W-1:0] ctx_data;
  wire wait_event;
  reg store_valid_reg;
  reg [FLOW_ID_WIDTH-1:0] store_flow_reg;
  reg [STATE_W-1:0] store_data_reg;

  tjw_ctx_slice #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .DATA_WIDTH   (STATE_W)
  ) u_slice (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(pre3_valid_reg && pre3_first && pre4_free),
      .lookup_flow (`TJW_FR_B_FLOW(pre3_beat_reg)),
      .lookup_ready(lookup_ready),
      .ctx_data    (ctx_data),
      .store_valid (store_valid_reg),
      .store_flow  (store_flow_reg),
      .store_data  (store_data_reg),
      .wait_event  (wait_event)
  );

  // State step
  reg [STATE_W-1:0] state_reg;
  wire [STATE_W-1:0] state_next;
  wire [`TJW_FR_WALK_W-1:0] walk_start;
  wire [`TJW_FR_HEAD_W-1:0] walk_head;
  wire expire_mark;
  wire close_mark;
  wire [5:0] request_starts;

  wire work_last = `TJW_FR_B_LAST(work_beat_reg);
  wire work_end = work_last && (`TJW_FR_B_CLOSE(work_beat_reg) || `TJW_FR_B_ABORT(work_beat_reg));

  tjw_framer_step u_step (
      .state_in      (state_reg),
      .table_in      (work_table),
      .close         (work_end),
      .expire        (`TJW_FR_B_EXPIRE(work_beat_reg)),
      .active_valid  (dict_active_valid),
      .active_image  (dict_active_image),
      .vhost_enable  (cfg_vhost_enable),
      .state_out     (state_next),
      .walk_start    (walk_start),
      .walk_head     (walk_head),
      .expire_mark   (expire_mark),
      .close_mark    (close_mark),
      .request_starts(request_starts)
  );

  // Check marker of a segment end. A close leaves the state idle or
  // discarding, so it never has one.
  wire [3:0] next_phase = state_next[`TJW_FR_S_PHASE];
  wire check_mark = work_last && |cfg_early && next_phase != `TJW_FR_IDLE &&
      next_phase != `TJW_FR_DISCARD && !state_next[`TJW_FR_S_MUTED];

  // A segment that follows its own flow straight away takes the state from
  // this stage, because its write-back reaches the slice one cycle too late.
  wire pre4_first = `TJW_FR_B_FIRST(pre4_beat_reg);
  wire follow_on = work_valid_reg && work_last &&
  `TJW_FR_B_FLOW(work_beat_reg)
  ==
  `TJW_FR_B_FLOW(pre4_beat_reg)
  ;

  always @(posedge clk) begin
    if (!rst_n) begin
      store_valid_reg <= 1'b0;
    end else begin
      store_valid_reg <= work_done && work_last;
    end
  end

  // A request holds the image from the step that samples it, so the control
  // unit counts the reference before any stall in the walk can delay it.
  reg [5:0] acquire_count_reg;
  reg acquire_image_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acquire_count_reg <= 6'd0;
      acquire_image_reg <= 1'b0;
    end else begin
      acquire_count_reg <= work_done && dict_active_valid ? request_starts : 6'd0;
      acquire_image_reg <= dict_active_image;
    end
  end

  assign img_acquire = acquire_count_reg;
  assign img_acquire_image = acquire_image_reg;

  always @(posedge clk) begin
    if (pre4_take && pre4_first) begin
      state_reg <=
      `TJW_FR_B_INIT(pre4_beat_reg)
      ? {STATE_W{1'b0}} : follow_on ? state_next : ctx_data;
    end else if (work_done) begin
      state_reg <= state_next;
    end
    if (work_done && work_last) begin
      store_flow_reg <= `TJW_FR_B_FLOW(work_beat_reg);
      store_data_reg <= state_next;
    end
  end

  // Walk, a quarter of the ranks per stage
  localparam RANK_W = BYTES * (`TJW_SEC_W + 10) + BYTES * `TJW_FRAMER_FLAG_W;
  localparam SIDE_W = `TJW_FR_RANKS_W + `TJW_FR_HEAD_W + 8 + 16;
  localparam SIDE_ENABLE = SIDE_W - 1;
  localparam SIDE_EXPIRE_DUPLICATE = SIDE_W - 2;
  localparam SIDE_CHECK = SIDE_W - 3;

  wire [IN_W-1:0] walk_beat[0:4];
  wire [`TJW_FR_WALK_W-1:0] walk_state[0:4];
  wire [RANK_W-1:0] walk_ranks[0:4];
  wire [SIDE_W-1:0] walk_side[0:4];

  assign walk_beat[0] = work_beat_reg;
  assign walk_state[0] = walk_start;
  assign walk_ranks[0] = {RANK_W{1'b0}};
  // Host lines are tagged and counted under ENABLE as sampled here, once per
  // beat, the same cycle as the step samples it
  assign walk_side[0] = {
    cfg_vhost_enable,
    state_reg[`TJW_FR_S_HOST_DUPLICATE],
    check_mark,
    work_ranks,
    walk_head,
    close_mark,
    dict_active_valid,
    dict_active_image,
    expire_mark,
    state_reg[`TJW_FR_S_IMAGE],
    state_reg[`TJW_FR_S_REQNUM]
  };
  assign walk_valid[0] = work_valid_reg;

  generate
    for (stage = 0; stage < 4; stage = stage + 1) begin : g_walk
      reg                      valid_reg;
      reg [          IN_W-1:0] beat_reg;
      reg [`TJW_FR_WALK_W-1:0] walk_state_reg;
      reg [        RANK_W-1:0] ranks_reg;
      reg [        SIDE_W-1:0] side_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
        end else if (walk_free[stage]) begin
          valid_reg <= walk_valid[stage];
        end
      end

      always @(posedge clk) begin
        if (walk_valid[stage] && walk_free[stage]) begin
          beat_reg <= walk_beat[stage];
          walk_state_reg <= walk_state[stage];
          ranks_reg <= walk_ranks[stage];
          side_reg <= walk_side[stage];
        end
      end

      wire [                   BYTES-1:0] kept;
      wire [        BYTES*`TJW_SEC_W-1:0] section;
      wire [                   BYTES-1:0] plus;
      wire [                   BYTES-1:0] image;
      wire [                   BYTES-1:0] no_dict;
      wire [                   BYTES-1:0] end_here;
      wire [                   BYTES-1:0] end_before;
      wire [                   BYTES-1:0] end_count;
      wire [BYTES*`TJW_FRAMER_FLAG_W-1:0] end_flags;
      wire [                   BYTES-1:0] end_duplicate;
      wire [                   BYTES-1:0] start;
      wire [                   BYTES-1:0] discarded;

      tjw_framer_walk #(
          .FIRST_RANK(stage * 8),
          .LAST_RANK (stage * 8 + 7)
      ) u_walk (
          .state_in     (walk_state_reg),
          .state_out    (walk_state[stage+1]),
          .ranks        (side_reg[SIDE_CHECK-1-:`TJW_FR_RANKS_W]),
          .head         (side_reg[21+:`TJW_FR_HEAD_W]),
          .active_valid (side_reg[19]),
          .active_image (side_reg[18]),
          .vhost_enable (side_reg[SIDE_ENABLE]),
          .kept         (kept),
          .section      (section),
          .plus         (plus),
          .image        (image),
          .no_dict      (no_dict),
          .end_here     (end_here),
          .end_before   (end_before),
          .end_count    (end_count),
          .end_flags    (end_flags),
          .end_duplicate(end_duplicate),
          .start        (start),
          .discarded    (discarded)
      );

      assign walk_beat[stage+1] = beat_reg;
      assign walk_ranks[stage+1] = ranks_reg | {
        kept,
        section,
        plus,
        image,
        no_dict,
        end_here,
        end_before,
        end_count,
        start,
        discarded,
        end_flags,
        end_duplicate
      };
      assign walk_side[stage+1] = side_reg;
      assign walk_valid[stage+1] = valid_reg;
    end
  endgenerate

  // Last walk stage
  // The last stage's rank tables and the expire flag are not needed past here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IN_W-1:0] final_beat = walk_beat[4];
  wire [`TJW_FR_WALK_W-1:0] final_state = walk_state[4];
  wire [SIDE_W-1:0] final_side = walk_side[4];
  wire [RANK_W-1:0] final_earlier = g_walk[3].ranks_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BYTES-1:0] rank_kept;
  wire [BYTES*`TJW_SEC_W-1:0] rank_section;
  wire [BYTES-1:0] rank_plus;
  wire [BYTES-1:0] rank_image;
  wire [BYTES-1:0] rank_no_dict;
  wire [BYTES-1:0] rank_end_here;
  wire [BYTES-1:0] rank_end_before;
  wire [BYTES-1:0] rank_end_count;
  // Only the checker reads the starts, which the step has already counted
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BYTES-1:0] rank_start;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BYTES-1:0] rank_discarded;
  wire [BYTES*`TJW_FRAMER_FLAG_W-1:0] rank_end_flags;
  wire [BYTES-1:0] rank_end_duplicate;

  assign {rank_kept, rank_section, rank_plus, rank_image, rank_no_dict, rank_end_here,
          rank_end_before, rank_end_count, rank_start, rank_discarded, rank_end_flags,
          rank_end_duplicate} = walk_ranks[4];

  // HOST_DUPLICATE of the ends, of the expire marker at the beat's start and
  // of the close or check marker behind its last byte
  wire [BYTES-1:0] final_end_duplicate = rank_end_duplicate;
  wire final_expire_duplicate = final_side[SIDE_EXPIRE_DUPLICATE];
  wire final_close_duplicate = final_state[`TJW_FR_WALK_W-1];

  // Close or abort after the last byte
  wire final_close =
  `TJW_FR_B_LAST(final_beat)
  && (
  `TJW_FR_B_CLOSE(final_beat)
  ||
  `TJW_FR_B_ABORT(final_beat)
  );
  wire final_close_mark = final_side[20];
  wire final_check_mark = final_side[SIDE_CHECK];
  reg [`TJW_FRAMER_FLAG_W-1:0] final_close_flags;

  always @* begin
    final_close_flags = {`TJW_FRAMER_FLAG_W{1'b0}};
    final_close_flags[`TJW_FLAG_TRUNCATED] = 1'b1;
    final_close_flags[`TJW_FLAG_ABORTED] =
    `TJW_FR_B_LAST(final_beat)
    &&
    `TJW_FR_B_ABORT(final_beat);
    final_close_flags[`TJW_FLAG_NO_DICT] = final_state[1];
  end

  // Markers of the beat: the first three quarters are counted from the stage
  // register, so only the last quarter adds to the walk's path.
  wire [BYTES-1:0] earlier_ends = final_earlier[RANK_W-1-BYTES*(`TJW_SEC_W+4)-:BYTES];
  reg [5:0] final_marks;
  integer rank_index;

  always @* begin
    final_marks = {5'd0, final_side[17]} + {5'd0, final_close_mark} + {5'd0, final_check_mark};
    for (rank_index = 0; rank_index < BYTES - 8; rank_index = rank_index + 1) begin
      final_marks = final_marks + {5'd0, earlier_ends[rank_index]};
    end
    for (rank_index = BYTES - 8; rank_index < BYTES; rank_index = rank_index + 1) begin
      final_marks = final_marks + {5'd0, rank_end_here[rank_index]};
    end
  end

  // Marker packing
  wire                              pack_valid;
  wire                              pack_out_ready;
  wire [           `TJW_DATA_W-1:0] pack_data;
  wire [                 BYTES-1:0] pack_keep;
  wire [      BYTES*`TJW_SEC_W-1:0] pack_section;
  wire [                 BYTES-1:0] pack_plus;
  wire [                 BYTES-1:0] pack_image;
  wire [                 BYTES-1:0] pack_no_dict;
  wire [          `TJW_MARKERS-1:0] pack_mark_valid;
  wire [`TJW_MARKERS*`TJW_MK_W-1:0] pack_mark;
  wire [         FLOW_ID_WIDTH-1:0] pack_flow;
  wire                              pack_first;
  wire                              pack_last;
  wire                              pack_init;
  wire                              pack_close;
  wire                              pack_slow;
  wire [          `TJW_VHOST_W-1:0] pack_vhost;
  wire                              pack_bound;

  tjw_framer_pack #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH)
  ) u_pack (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_valid           (walk_valid[4]),
      .s_ready           (pack_ready),
      .s_data            (`TJW_FR_B_DATA(final_beat)),
      .s_lanes           (`TJW_FR_B_KEEP(final_beat)),
      .s_kept            (rank_kept),
      .s_section         (rank_section),
      .s_plus            (rank_plus),
      .s_image           (rank_image),
      .s_no_dict         (rank_no_dict),
      .s_end_here        (rank_end_here),
      .s_end_before      (rank_end_before),
      .s_end_count       (rank_end_count),
      .s_end_flags       (rank_end_flags),
      .s_end_duplicate   (final_end_duplicate),
      .s_discarded       (rank_discarded),
      .s_marks           (final_marks),
      .s_expire_mark     (final_side[17]),
      .s_expire_image    (final_side[16]),
      .s_expire_duplicate(final_expire_duplicate),
      .s_close_mark      (final_close_mark),
      .s_close_flags     (final_close_flags),
      .s_close_image     (final_state[2]),
      .s_close_duplicate (final_close_duplicate),
      .s_check_mark      (final_check_mark),
      .s_reqnum          (final_side[15:0]),
      .s_flow            (`TJW_FR_B_FLOW(final_beat)),
      .s_first           (`TJW_FR_B_FIRST(final_beat)),
      .s_last            (`TJW_FR_B_LAST(final_beat)),
      .s_init            (`TJW_FR_B_INIT(final_beat)),
      .s_close           (final_close),
      .s_vhost           (`TJW_FR_B_VHOST(final_beat)),
      .s_bound           (`TJW_FR_B_BOUND(final_beat)),
      .m_valid           (pack_valid),
      .m_ready           (pack_out_ready),
      .m_data            (pack_data),
      .m_keep            (pack_keep),
      .m_section         (pack_section),
      .m_plus            (pack_plus),
      .m_image           (pack_image),
      .m_no_dict         (pack_no_dict),
      .m_mark_valid      (pack_mark_valid),
      .m_mark            (pack_mark),
      .m_flow            (pack_flow),
      .m_first           (pack_first),
      .m_last            (pack_last),
      .m_init            (pack_init),
      .m_close           (pack_close),
      .m_vhost           (pack_vhost),
      .m_bound           (pack_bound),
      .discard_count     (ev_discard_bytes),
      .slow              (pack_slow)
  );

  // Events
  reg wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg <= 1'b0;
    end else begin
      wait_reg <= wait_event;
    end
  end

  assign ev_slow       = pack_slow;
  assign ev_slice_wait = wait_reg;

  // Output buffer
  wire [OUT_W-1:0] out_beat = {
    pack_data,
    pack_keep,
    pack_section,
    pack_plus,
    pack_image,
    pack_no_dict,
    pack_mark_valid,
    pack_mark,
    pack_flow,
    pack_first,
    pack_last,
    pack_init,
    pack_close,
    pack_vhost,
    pack_bound
  };
  wire [OUT_W-1:0] m_beat;

  // The pack stage takes the buffer's ready before its rst_n gate, because
  // reset arrives late and that ready reaches back through the walk stages.
  tjw_skid #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (pack_valid),
      .s_ready        (),
      .s_ready_ungated(pack_out_ready),
      .s_data         (out_beat),
      .m_valid        (m_byte_valid),
      .m_ready        (m_byte_ready),
      .m_data         (m_beat)
  );

  assign {m_byte_data, m_byte_keep, m_byte_section, m_byte_plus, m_byte_image, m_byte_no_dict,
          m_byte_mark_valid, m_byte_mark, m_byte_flow, m_byte_first, m_byte_last, m_byte_init,
          m_byte_close, m_byte_vhost, m_byte_bound} = m_beat;

  `undef TJW_FR_B_VHOST
  `undef TJW_FR_B_BOUND
  `undef TJW_FR_B_DATA
  `undef TJW_FR_B_KEEP
  `undef TJW_FR_B_FLOW
  `undef TJW_FR_B_FIRST
  `undef TJW_FR_B_LAST
  `undef TJW_FR_B_INIT
  `undef TJW_FR_B_CLOSE
  `undef TJW_FR_B_ABORT
  `undef TJW_FR_B_EXPIRE

endmodule
