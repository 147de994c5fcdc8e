// Scoring unit. Each lane's hit record picks its codebook values, and the
// 64 products are summed per class over the pieces of the group that the
// markers and the segment switch cut. The accumulate stage adds the pieces
// to the open request of each segment, makes a record per marker and swaps
// per-context state with the context slice. HTTP/2 requests are numbered there
// too, from a per-connection counter in a second slice keyed by the flow. A
// last stage judges every record and decides the early verdicts. Nothing here
// stalls.

`include "tjw_defs.vh"

module tjw_score #(
    parameter FLOW_ID_WIDTH = 12,
    parameter LANES         = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                                    s_hit_valid,
    input wire [                       LANES-1:0] s_hit_lane_valid,
    input wire [            LANES*`TJW_HIT_W-1:0] s_hit_lane,
    input wire [          `TJW_GROUP_MARKERS-1:0] s_hit_mark_valid,
    input wire [`TJW_GROUP_MARKERS*`TJW_MK_W-1:0] s_hit_mark,
    input wire                                    s_hit_start,
    input wire [               FLOW_ID_WIDTH-1:0] s_hit_flow,
    input wire [   `TJW_CTX_W(FLOW_ID_WIDTH)-1:0] s_hit_ctx,
    input wire                                    s_hit_init,
    input wire                                    s_hit_conn,
    input wire                                    s_hit_switch,
    input wire [             `TJW_LANE_POS_W-1:0] s_hit_switch_pos,
    input wire [               FLOW_ID_WIDTH-1:0] s_hit_switch_flow,
    input wire [   `TJW_CTX_W(FLOW_ID_WIDTH)-1:0] s_hit_switch_ctx,
    input wire                                    s_hit_switch_init,
    input wire                                    s_hit_switch_conn,

    input wire                 cb_wr_valid,
    input wire                 cb_wr_image,
    input wire [          3:0] cb_wr_vector,
    input wire [`TJW_CB_W-1:0] cb_wr_data,

    input wire [`TJW_SCORES_W-1:0] cfg_thresh,
    input wire [ `TJW_EARLY_W-1:0] cfg_early,

    output wire [                         1:0] m_sr_valid,
    output wire [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] m_sr0,
    output wire [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] m_sr1
);

  localparam SR_W = `TJW_SR_W(FLOW_ID_WIDTH);
  localparam CTX_W = `TJW_CTX_W(FLOW_ID_WIDTH);
  localparam NUMBER_W = `TJW_REQNUM_W;
  localparam [NUMBER_W-1:0] NUMBER_ONE = 1;
  localparam [NUMBER_W-1:0] NUMBER_TWO = 2;
  localparam HIT_W = `TJW_HIT_W;
  localparam MK_W = `TJW_MK_W;
  localparam MARKERS = `TJW_GROUP_MARKERS;
  localparam POS_W = `TJW_LANE_POS_W;
  localparam TAG_LSB = 6;
  localparam TAG_W = MK_W - TAG_LSB;
  localparam CLASSES = `TJW_CLASSES;
  localparam VECTORS = `TJW_VECTORS;
  localparam SCORE_W = `TJW_SCORE_W;
  localparam SCORES_W = `TJW_SCORES_W;
  localparam COUNT_W = `TJW_TOKEN_COUNT_W;
  localparam FLAG_W = `TJW_FLAG_W;
  localparam MK_FLAG_W = `TJW_MK_FLAG_W;
  localparam PRODUCT_W = 16;
  localparam SUM_W = PRODUCT_W + $clog2(LANES);
  localparam LANE_COUNT_W = $clog2(LANES + 1);

  // Regions of a group: at most two markers and one switch make four
  localparam REGION_W = 2;
  localparam REGIONS = 4;

  // Pieces by role, each a run of regions. A head runs from its segment's
  // start to the segment's first marker, EXTRA is what the second marker of
  // a segment that holds both adds, and an open piece is what the segment
  // leaves in its flow's state. A check ends no piece, so a piece after a
  // check also takes the regions before it.
  localparam PIECES = 5;
  localparam FIRST_HEAD = 0;
  localparam FIRST_OPEN = 1;
  localparam SECOND_HEAD = 2;
  localparam SECOND_OPEN = 3;
  localparam EXTRA = 4;

  // Per-context state: scores, token count, DICT_ERROR, SATURATED, and in
  // the slice EARLY_SENT on top
  localparam STATE_W = SCORES_W + COUNT_W + 2;
  localparam SLICE_W = STATE_W + 1;

  // Piece sum: one value per class, lane count and dictionary error
  localparam PIECE_W = CLASSES * SUM_W + LANE_COUNT_W + 1;

  // Codebooks
  reg [`TJW_CB_W-1:0] codebook_reg[0:2*VECTORS-1];

  genvar book_image;
  genvar book_vector;
  generate
    for (book_image = 0; book_image < 2; book_image = book_image + 1) begin : g_book_image
      for (
          book_vector = 0; book_vector < VECTORS; book_vector = book_vector + 1
      ) begin : g_book_vector
        localparam [0:0] IMAGE = book_image;
        localparam [3:0] VECTOR = book_vector;

        always @(posedge clk) begin
          if (!rst_n) begin
            codebook_reg[book_image*VECTORS+book_vector] <= {`TJW_CB_W{1'b0}};
          end else if (cb_wr_valid && cb_wr_image == IMAGE && cb_wr_vector == VECTOR) begin
            codebook_reg[book_image*VECTORS+book_vector] <= cb_wr_data;
          end
        end
      end
    end
  endgenerate

  // Stage 1: group decode

  // A switch to the context we are already in, without init, only splits the
  // segment, so we fold it into the first segment to keep the two segments'
  // sums independent in the last stage.
  wire merge = s_hit_switch && !s_hit_switch_init && !s_hit_start && s_hit_switch_ctx == s_hit_ctx;
  wire switch_in = s_hit_switch && !merge;

  wire [MARKERS-1:0] mark_valid_in = s_hit_mark_valid & {MARKERS{s_hit_valid}};
  wire [MARKERS-1:0] after_switch_in;
  wire [MARKERS*TAG_W-1:0] tag_in;
  wire [POS_W-1:0] mark_pos_in[0:MARKERS-1];

  wire [MARKERS-1:0] check_in;
  wire [MARKERS-1:0] first_in = mark_valid_in & ~after_switch_in;
  wire [MARKERS-1:0] second_in = mark_valid_in & after_switch_in;
  wire [MARKERS-1:0] first_end_in = first_in & ~check_in;
  wire [MARKERS-1:0] second_end_in = second_in & ~check_in;

  wire [REGION_W-1:0] marks_first_in = {1'b0, first_in[0]} + {1'b0, first_in[1]};
  wire [REGION_W-1:0] marks_second_in = {1'b0, second_in[0]} + {1'b0, second_in[1]};
  wire [REGION_W-1:0] last_region_in = marks_first_in + marks_second_in + 2'd1;

  // First region of each open piece: after the segment's last request end
  wire [REGION_W-1:0] first_open_in = first_end_in[1] ? 2'd2 : (first_end_in[0] ? 2'd1 : 2'd0);
  wire [REGION_W-1:0] second_open_in = second_end_in[1] ? last_region_in :
      (second_end_in[0] ? 2'd2 : marks_first_in + 2'd1);

  function [REGIONS-1:0] span;
    input [REGION_W-1:0] low;
    input [REGION_W-1:0] high;
    begin
      span = ({REGIONS{1'b1}} << low) & ({REGIONS{1'b1}} >> (REGIONS - 1 - high));
    end
  endfunction

  // Regions of each piece, one mask each
  wire [PIECES*REGIONS-1:0] piece_mask = {
    (check_in[0] ? 4'b0011 : 4'b0010) << after_switch_in[0],
    span(second_open_in, last_region_in),
    4'b0001 << (marks_first_in + 2'd1),
    span(first_open_in, marks_first_in),
    4'b0001
  };

  genvar marker;
  generate
    for (marker = 0; marker < MARKERS; marker = marker + 1) begin : g_mark_in
      assign mark_pos_in[marker] = s_hit_mark[marker*MK_W+:POS_W];
      assign tag_in[marker*TAG_W+:TAG_W] = s_hit_mark[marker*MK_W+TAG_LSB+:TAG_W];
      assign after_switch_in[marker] = switch_in && s_hit_mark[marker*MK_W+`TJW_MK_AFTER_SWITCH];
      assign check_in[marker] = s_hit_mark[marker*MK_W+`TJW_MK_CHECK];
    end
  endgenerate

  reg                     valid1_reg;
  reg [      MARKERS-1:0] mark_valid1_reg;
  reg                     start1_reg;
  reg                     switch1_reg;
  reg [      MARKERS-1:0] after_switch1_reg;
  reg                     init1_reg;
  reg                     switch_init1_reg;
  reg [MARKERS*TAG_W-1:0] mark1_reg;
  reg [FLOW_ID_WIDTH-1:0] flow1_reg;
  reg [FLOW_ID_WIDTH-1:0] switch_flow1_reg;
  reg [        CTX_W-1:0] ctx1_reg;
  reg [        CTX_W-1:0] switch_ctx1_reg;
  reg                     conn1_reg;
  reg                     switch_conn1_reg;
  reg                     switch_same1_reg;

  reg                     lookup1_reg;
  reg [        CTX_W-1:0] lookup_ctx1_reg;
  reg                     number_lookup1_reg;
  reg [FLOW_ID_WIDTH-1:0] number_flow1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup1_reg        <= 1'b0;
      number_lookup1_reg <= 1'b0;
      valid1_reg         <= 1'b0;
      mark_valid1_reg    <= {MARKERS{1'b0}};
      start1_reg         <= 1'b0;
      switch1_reg        <= 1'b0;
    end else begin
      lookup1_reg <= s_hit_valid && (s_hit_start && !s_hit_init || switch_in && !s_hit_switch_init);
      number_lookup1_reg <= s_hit_valid &&
          (s_hit_start && !s_hit_conn || switch_in && !s_hit_switch_conn);
      valid1_reg <= s_hit_valid;
      mark_valid1_reg <= mark_valid_in;
      start1_reg <= s_hit_valid && s_hit_start;
      switch1_reg <= s_hit_valid && switch_in;
    end
  end

  always @(posedge clk) begin
    after_switch1_reg <= after_switch_in;
    init1_reg         <= s_hit_init;
    switch_init1_reg  <= s_hit_switch_init;
    mark1_reg         <= tag_in;
    flow1_reg         <= s_hit_flow;
    switch_flow1_reg  <= s_hit_switch_flow;
    ctx1_reg          <= s_hit_ctx;
    switch_ctx1_reg   <= s_hit_switch_ctx;
    conn1_reg         <= s_hit_conn;
    switch_conn1_reg  <= s_hit_switch_conn;
    switch_same1_reg  <= s_hit_switch_flow == s_hit_flow;
    lookup_ctx1_reg   <= s_hit_start ? s_hit_ctx : s_hit_switch_ctx;
    number_flow1_reg  <= s_hit_start ? s_hit_flow : s_hit_switch_flow;
  end

  // Stage 1: codebook values and lane regions
  reg [LANES-1:0] count1_reg;
  reg [LANES-1:0] bigram1_reg;
  reg [LANES-1:0] dict_error1_reg;
  reg [LANES*PIECES-1:0] piece1_reg;
  reg [LANES*8-1:0] idf1_reg;
  reg [LANES*CLASSES*8-1:0] weight1_reg;

  genvar lane;
  genvar category;
  genvar piece;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_in
      wire [HIT_W-1:0] hit = s_hit_lane[lane*HIT_W+:HIT_W];
      wire lane_valid = s_hit_valid && s_hit_lane_valid[lane];
      // A null lane holds a Host key slot, which neither scores nor counts
      wire lane_token = lane_valid && !hit[`TJW_HIT_NULL];
      wire image = hit[`TJW_HIT_IMAGE];
      wire [`TJW_CB_W-1:0] idf_book = codebook_reg[image?VECTORS : 0];
      wire [POS_W-1:0] lane_pos = lane;

      wire [REGION_W-1:0] region = (mark_valid_in[0] && mark_pos_in[0] <= lane_pos) +
          (mark_valid_in[1] && mark_pos_in[1] <= lane_pos) +
          (switch_in && s_hit_switch_pos <= lane_pos);

      always @(posedge clk) begin
        if (!rst_n) begin
          count1_reg[lane] <= 1'b0;
        end else begin
          count1_reg[lane] <= lane_token;
        end
      end

      for (piece = 0; piece < PIECES; piece = piece + 1) begin : g_member
        wire [REGIONS-1:0] mask = piece_mask[piece*REGIONS+:REGIONS];

        always @(posedge clk) begin
          piece1_reg[piece*LANES+lane] <= mask[region];
        end
      end

      always @(posedge clk) begin
        dict_error1_reg[lane] <= |hit[`TJW_HIT_UNCORRECTABLE];
        bigram1_reg[lane]     <= hit[`TJW_HIT_BIGRAM];
        idf1_reg[lane*8+:8]   <= (lane_token && hit[3]) ? idf_book[hit[2:0]*8+:8] : 8'd0;
      end

      for (category = 0; category < CLASSES; category = category + 1) begin : g_category
        localparam VECTOR = category + 1;
        wire [`TJW_CB_W-1:0] class_book = codebook_reg[image?VECTORS+VECTOR : VECTOR];
        wire class_hit = hit[4*VECTOR+3];
        wire [2:0] class_level = hit[4*VECTOR+:3];

        always @(posedge clk) begin
          weight1_reg[(lane*CLASSES+category)*8+:8] <=
              class_hit ? class_book[class_level*8+:8] : 8'd0;
        end
      end
    end
  endgenerate

  // Stage 2: products
  reg                               valid2_reg;
  reg [                MARKERS-1:0] mark_valid2_reg;
  reg                               start2_reg;
  reg                               switch2_reg;
  reg [                MARKERS-1:0] after_switch2_reg;
  reg                               init2_reg;
  reg                               switch_init2_reg;
  reg [          MARKERS*TAG_W-1:0] mark2_reg;
  reg [          FLOW_ID_WIDTH-1:0] flow2_reg;
  reg [          FLOW_ID_WIDTH-1:0] switch_flow2_reg;
  reg [                  CTX_W-1:0] ctx2_reg;
  reg [                  CTX_W-1:0] switch_ctx2_reg;
  reg                               conn2_reg;
  reg                               switch_conn2_reg;
  reg                               switch_same2_reg;
  reg [                  LANES-1:0] count2_reg;
  reg [                  LANES-1:0] bigram2_reg;
  reg [                  LANES-1:0] dict_error2_reg;
  reg [           LANES*PIECES-1:0] piece2_reg;
  reg [LANES*CLASSES*PRODUCT_W-1:0] product2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid2_reg      <= 1'b0;
      mark_valid2_reg <= {MARKERS{1'b0}};
      start2_reg      <= 1'b0;
      switch2_reg     <= 1'b0;
      count2_reg      <= {LANES{1'b0}};
    end else begin
      valid2_reg      <= valid1_reg;
      mark_valid2_reg <= mark_valid1_reg;
      start2_reg      <= start1_reg;
      switch2_reg     <= switch1_reg;
      count2_reg      <= count1_reg;
    end
  end

  always @(posedge clk) begin
    after_switch2_reg <= after_switch1_reg;
    init2_reg         <= init1_reg;
    switch_init2_reg  <= switch_init1_reg;
    mark2_reg         <= mark1_reg;
    flow2_reg         <= flow1_reg;
    switch_flow2_reg  <= switch_flow1_reg;
    ctx2_reg          <= ctx1_reg;
    switch_ctx2_reg   <= switch_ctx1_reg;
    conn2_reg         <= conn1_reg;
    switch_conn2_reg  <= switch_conn1_reg;
    switch_same2_reg  <= switch_same1_reg;
    dict_error2_reg   <= dict_error1_reg;
    bigram2_reg       <= bigram1_reg;
    piece2_reg        <= piece1_reg;
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_product
      for (category = 0; category < CLASSES; category = category + 1) begin : g_category
        localparam PRODUCT = lane * CLASSES + category;

        always @(posedge clk) begin
          product2_reg[PRODUCT*PRODUCT_W+:PRODUCT_W] <= idf1_reg[lane*8+:8] * weight1_reg[PRODUCT*8+:8];
        end
      end
    end
  endgenerate

  // Stage 3: piece sums
  wire [PIECE_W-1:0] piece_sum[0:PIECES-1];

  generate
    for (piece = 0; piece < PIECES; piece = piece + 1) begin : g_piece
      wire [LANES-1:0] member = piece2_reg[piece*LANES+:LANES];

      for (category = 0; category < CLASSES; category = category + 1) begin : g_category
        // Balanced adder tree, leaves at LANES to 2 * LANES - 1
        reg [SUM_W-1:0] node[1:2*LANES-1];
        integer index;

        always @(*) begin
          for (index = 0; index < LANES; index = index + 1) begin
            node[LANES+index] = member[index] ?
                {{(SUM_W - PRODUCT_W) {1'b0}},
                 product2_reg[(index*CLASSES+category)*PRODUCT_W+:PRODUCT_W]} :
                {SUM_W{1'b0}};
          end
          for (index = LANES - 1; index > 0; index = index - 1) begin
            node[index] = node[2*index] + node[2*index+1];
          end
        end

        assign piece_sum[piece][category*SUM_W+:SUM_W] = node[1];
      end

      // Bigram lanes score but are not tokens
      wire [LANES-1:0] token_lane = member & count2_reg & ~bigram2_reg;
      reg [LANE_COUNT_W-1:0] lanes;
      integer count_index;

      always @(*) begin
        lanes = {LANE_COUNT_W{1'b0}};
        for (count_index = 0; count_index < LANES; count_index = count_index + 1) begin
          lanes = lanes + {{(LANE_COUNT_W - 1) {1'b0}}, token_lane[count_index]};
        end
      end

      assign piece_sum[piece][CLASSES*SUM_W+:LANE_COUNT_W] = lanes;
      assign piece_sum[piece][PIECE_W-1] = |(member & count2_reg & dict_error2_reg);
    end
  endgenerate

  // Segments whose open piece starts a new request
  wire [MARKERS-1:0] check2 = {
    mark2_reg[TAG_W+`TJW_MK_CHECK-TAG_LSB], mark2_reg[`TJW_MK_CHECK-TAG_LSB]
  };
  wire first_ends = |(mark_valid2_reg & ~after_switch2_reg & ~check2);
  wire second_ends = |(mark_valid2_reg & after_switch2_reg & ~check2);

  reg valid3_reg;
  reg [MARKERS-1:0] mark_valid3_reg;
  reg start3_reg;
  reg switch3_reg;
  reg [MARKERS-1:0] after_switch3_reg;
  reg switch_init3_reg;
  reg [MARKERS*TAG_W-1:0] mark3_reg;
  reg [FLOW_ID_WIDTH-1:0] flow3_reg;
  reg [FLOW_ID_WIDTH-1:0] switch_flow3_reg;
  reg [CTX_W-1:0] ctx3_reg;
  reg [CTX_W-1:0] switch_ctx3_reg;
  reg first_ends3_reg;
  reg second_ends3_reg;
  reg [PIECE_W-1:0] first_head3_reg;
  reg [PIECE_W-1:0] first_open3_reg;
  reg [PIECE_W-1:0] second_head3_reg;
  reg [PIECE_W-1:0] second_open3_reg;
  reg [PIECE_W-1:0] extra3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid3_reg      <= 1'b0;
      mark_valid3_reg <= {MARKERS{1'b0}};
      start3_reg      <= 1'b0;
      switch3_reg     <= 1'b0;
    end else begin
      valid3_reg      <= valid2_reg;
      mark_valid3_reg <= mark_valid2_reg;
      start3_reg      <= start2_reg;
      switch3_reg     <= switch2_reg;
    end
  end

  always @(posedge clk) begin
    after_switch3_reg <= after_switch2_reg;
    switch_init3_reg  <= switch_init2_reg;
    mark3_reg         <= mark2_reg;
    flow3_reg         <= flow2_reg;
    switch_flow3_reg  <= switch_flow2_reg;
    ctx3_reg          <= ctx2_reg;
    switch_ctx3_reg   <= switch_ctx2_reg;
    first_ends3_reg   <= first_ends;
    second_ends3_reg  <= second_ends;
    first_head3_reg   <= piece_sum[FIRST_HEAD];
    first_open3_reg   <= piece_sum[FIRST_OPEN];
    second_head3_reg  <= piece_sum[SECOND_HEAD];
    second_open3_reg  <= piece_sum[SECOND_OPEN];
    extra3_reg        <= piece_sum[EXTRA];
  end

  // Context slice. We look up from stage 1 and register the result in stage
  // 3, which keeps the slice's forwarding muxes out of the accumulate loop.
  // Stores go out the cycle after stage 4, as the lane scheduler paces them.
  wire [SLICE_W-1:0] ctx_data;

  // Only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire lookup_ready;
  wire wait_event;
  /* verilator lint_on UNUSEDSIGNAL */
  reg store_valid_reg;
  reg [CTX_W-1:0] store_ctx_reg;
  reg [STATE_W-1:0] store_data_reg;
  reg store_early_reg;
  reg [MARKERS-1:0] store_pending_reg;
  wire store_early;

  tjw_ctx_slice #(
      .FLOW_ID_WIDTH(CTX_W),
      .DATA_WIDTH   (SLICE_W)
  ) u_slice (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(lookup1_reg),
      .lookup_flow (lookup_ctx1_reg),
      .lookup_ready(lookup_ready),
      .ctx_data    (ctx_data),
      .store_valid (store_valid_reg),
      .store_flow  (store_ctx_reg),
      .store_data  ({store_early, store_data_reg}),
      .wait_event  (wait_event)
  );

  // HTTP/2 request numbers of the connections, read and written with the
  // context slice. Its lookups and stores take the same cycles, so the lane
  // scheduler's pacing covers it too.
  wire [NUMBER_W-1:0] number_data;

  /* verilator lint_off UNUSEDSIGNAL */
  wire number_lookup_ready;
  wire number_wait_event;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [FLOW_ID_WIDTH-1:0] number_store_flow_reg;
  reg [NUMBER_W-1:0] number_store_reg;
  reg [MARKERS-1:0] number_store_pending_reg;
  wire [NUMBER_W-1:0] number_store;

  tjw_ctx_slice #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .DATA_WIDTH   (NUMBER_W)
  ) u_number_slice (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(number_lookup1_reg),
      .lookup_flow (number_flow1_reg),
      .lookup_ready(number_lookup_ready),
      .ctx_data    (number_data),
      .store_valid (store_valid_reg),
      .store_flow  (number_store_flow_reg),
      .store_data  (number_store),
      .wait_event  (number_wait_event)
  );

  // Stage 4: accumulate
  reg active_reg;
  reg [CTX_W-1:0] work_ctx_reg;
  reg [FLOW_ID_WIDTH-1:0] work_flow_reg;
  reg [STATE_W-1:0] work_reg;

  wire active_next = active_reg || valid3_reg && (start3_reg || switch3_reg);
  wire [CTX_W-1:0] work_ctx_next = !valid3_reg ? work_ctx_reg :
      switch3_reg ? switch_ctx3_reg : (start3_reg ? ctx3_reg : work_ctx_reg);
  wire [FLOW_ID_WIDTH-1:0] work_flow_next = !valid3_reg ? work_flow_reg :
      switch3_reg ? switch_flow3_reg : (start3_reg ? flow3_reg : work_flow_reg);

  // Bases, chosen in stage 3. A start on the context we are just leaving
  // takes our own registers, because the slice only gets that state two
  // cycles later, and so does the request number of a start on the flow we
  // are just leaving. EXTRA takes the base of the segment that holds both
  // markers.
  reg [SLICE_W-1:0] slice3_reg;
  reg first_ctx3_reg;
  reg first_zero3_reg;
  reg extra_ctx3_reg;
  reg extra_zero3_reg;
  reg [NUMBER_W-1:0] number3_reg;
  reg number_first_slice3_reg;
  reg number_first_zero3_reg;
  reg number_second_zero3_reg;
  reg number_second_same3_reg;

  wire first_ctx = start2_reg && !init2_reg && !(active_next && work_ctx_next == ctx2_reg);
  wire first_zero = start2_reg && init2_reg;

  always @(posedge clk) begin
    slice3_reg <= ctx_data;
    first_ctx3_reg <= first_ctx;
    first_zero3_reg <= first_zero;
    extra_ctx3_reg <= after_switch2_reg[1] ? !switch_init2_reg : first_ctx;
    extra_zero3_reg <= after_switch2_reg[1] ? switch_init2_reg : first_zero;
    number3_reg <= number_data;
    number_first_slice3_reg <= start2_reg && !conn2_reg &&
        !(active_next && work_flow_next == flow2_reg);
    number_first_zero3_reg <= start2_reg && conn2_reg;
    number_second_zero3_reg <= switch_conn2_reg;
    number_second_same3_reg <= switch_same2_reg && !switch_conn2_reg;
  end

  wire [STATE_W-1:0] ctx_state = slice3_reg[STATE_W-1:0];
  wire [STATE_W-1:0] first_base = first_ctx3_reg ? ctx_state :
      (first_zero3_reg ? {STATE_W{1'b0}} : work_reg);
  wire [STATE_W-1:0] second_base = switch_init3_reg ? {STATE_W{1'b0}} : ctx_state;
  wire [STATE_W-1:0] extra_base = extra_ctx3_reg ? ctx_state :
      (extra_zero3_reg ? {STATE_W{1'b0}} : work_reg);

  // Adds a piece to an open request, saturating each field
  function [STATE_W-1:0] accumulate;
    input [STATE_W-1:0] base;
    input [PIECE_W-1:0] addend;
    reg [SCORE_W:0] sum;
    reg [COUNT_W:0] count;
    reg saturated;
    integer index;
    begin
      saturated = base[STATE_W-1];
      for (index = 0; index < CLASSES; index = index + 1) begin
        sum = {1'b0, base[index*SCORE_W+:SCORE_W]} +
            {{(SCORE_W + 1 - SUM_W) {1'b0}}, addend[index*SUM_W+:SUM_W]};
        accumulate[index*SCORE_W+:SCORE_W] = sum[SCORE_W] ? {SCORE_W{1'b1}} : sum[SCORE_W-1:0];
        saturated = saturated || sum[SCORE_W];
      end
      count = {1'b0, base[SCORES_W+:COUNT_W]} +
          {{(COUNT_W + 1 - LANE_COUNT_W) {1'b0}}, addend[CLASSES*SUM_W+:LANE_COUNT_W]};
      accumulate[SCORES_W+:COUNT_W] = count[COUNT_W] ? {COUNT_W{1'b1}} : count[COUNT_W-1:0];
      accumulate[STATE_W-2] = base[STATE_W-2] || addend[PIECE_W-1];
      accumulate[STATE_W-1] = saturated;
    end
  endfunction

  // A piece that starts a request needs no saturation
  function [STATE_W-1:0] fresh;
    input [PIECE_W-1:0] addend;
    integer index;
    begin
      for (index = 0; index < CLASSES; index = index + 1) begin
        fresh[index*SCORE_W+:SCORE_W] = {{(SCORE_W - SUM_W) {1'b0}}, addend[index*SUM_W+:SUM_W]};
      end
      fresh[SCORES_W+:COUNT_W] = {
        {(COUNT_W - LANE_COUNT_W) {1'b0}}, addend[CLASSES*SUM_W+:LANE_COUNT_W]
      };
      fresh[STATE_W-2] = addend[PIECE_W-1];
      fresh[STATE_W-1] = 1'b0;
    end
  endfunction

  wire [MARKERS-1:0] check3 = {
    mark3_reg[TAG_W+`TJW_MK_CHECK-TAG_LSB], mark3_reg[`TJW_MK_CHECK-TAG_LSB]
  };
  wire [MARKERS-1:0] first3 = mark_valid3_reg & ~after_switch3_reg;
  wire [MARKERS-1:0] second3 = mark_valid3_reg & after_switch3_reg;

  wire [STATE_W-1:0] first_total = accumulate(first_base, first_head3_reg);
  wire [STATE_W-1:0] second_total = accumulate(second_base, second_head3_reg);
  wire [STATE_W-1:0] extra_total = accumulate(extra_base, extra3_reg);
  wire [STATE_W-1:0] first_open_total = accumulate(first_base, first_open3_reg);
  wire [STATE_W-1:0] second_open_total = accumulate(second_base, second_open3_reg);
  wire [STATE_W-1:0] first_close = first_ends3_reg ? fresh(first_open3_reg) : first_open_total;
  wire [STATE_W-1:0] second_close = second_ends3_reg ? fresh(second_open3_reg) : second_open_total;

  // The second marker is the head of its segment unless both sit in one.
  // Behind a check in the same segment it carries on the check's request.
  wire second_is_head = after_switch3_reg[1] && !after_switch3_reg[0];
  wire [STATE_W-1:0] state0 = after_switch3_reg[0] ? second_total : first_total;
  wire [STATE_W-1:0] extra_state = check3[0] ? extra_total : fresh(extra3_reg);
  wire [STATE_W-1:0] state1 = second_is_head ? second_total : extra_state;
  wire [FLOW_ID_WIDTH-1:0] flow0 = after_switch3_reg[0] ? switch_flow3_reg : flow3_reg;
  wire [FLOW_ID_WIDTH-1:0] flow1 = after_switch3_reg[1] ? switch_flow3_reg : flow3_reg;

  // EARLY_SENT. A check fires in the judge stage, a cycle after this one, so
  // a state bit here is the bit known now ORed with the fires of the listed
  // record slots of the group in the judge stage. The working state and the
  // store take those fires in the next cycle, and a record behind a check of
  // its own request in the same group takes the check's fire in the judge.
  wire [MARKERS-1:0] fire;
  reg work_early_reg;
  reg [MARKERS-1:0] work_pending_reg;

  wire work_early = work_early_reg || |(work_pending_reg & fire);
  wire ctx_early = slice3_reg[SLICE_W-1];
  wire first_early = first_ctx3_reg ? ctx_early : (!first_zero3_reg && work_early);
  wire second_early = !switch_init3_reg && ctx_early;

  wire early0 = after_switch3_reg[0] ? second_early : first_early;
  wire follows_check = !second_is_head && check3[0];
  wire early1 = second_is_head ? second_early : (check3[0] && early0);

  // State after each segment: known bit and pending slots
  reg first_close_early;
  reg second_close_early;
  reg [MARKERS-1:0] first_close_pending;
  reg [MARKERS-1:0] second_close_pending;

  always @(*) begin
    first_close_early   = first_early;
    first_close_pending = 2'b00;
    if (first3[1]) begin
      first_close_early   = check3[1] && early1;
      first_close_pending = {check3[1], check3[1] && follows_check};
    end else if (first3[0]) begin
      first_close_early   = check3[0] && early0;
      first_close_pending = {1'b0, check3[0]};
    end

    second_close_early   = second_early;
    second_close_pending = 2'b00;
    if (second3[1]) begin
      second_close_early   = check3[1] && early1;
      second_close_pending = {check3[1], check3[1] && follows_check};
    end else if (second3[0]) begin
      second_close_early   = check3[0] && early0;
      second_close_pending = {1'b0, check3[0]};
    end
  end

  // HTTP/2 request numbers. Whether a record sends a verdict is known only
  // in the judge stage, so, as with EARLY_SENT, a number here is the count
  // known now plus the sends of the listed record slots of the group in the
  // judge stage. Record 1 adds record 0's send of its own group in the judge.
  wire [MARKERS-1:0] send;
  reg [NUMBER_W-1:0] work_number_reg;
  reg [MARKERS-1:0] work_number_pending_reg;

  // The sums come from the register alone, and only their select waits for
  // the judge stage's sends
  wire [MARKERS-1:0] work_sends = work_number_pending_reg & send;
  wire [NUMBER_W-1:0] work_number = (&work_sends) ? work_number_reg + NUMBER_TWO :
      (|work_sends) ? work_number_reg + NUMBER_ONE : work_number_reg;

  wire [NUMBER_W-1:0] first_number = number_first_slice3_reg ? number3_reg :
      (number_first_zero3_reg ? {NUMBER_W{1'b0}} : work_number);
  wire [NUMBER_W-1:0] second_number = number_second_zero3_reg ? {NUMBER_W{1'b0}} :
      (number_second_same3_reg ? first_number : number3_reg);
  wire [NUMBER_W-1:0] number0 = after_switch3_reg[0] ? second_number : first_number;
  wire [NUMBER_W-1:0] number1 = after_switch3_reg[1] ? second_number : first_number;
  wire number1_follows = mark_valid3_reg[0] &&
      (after_switch3_reg[0] || !after_switch3_reg[1] || number_second_same3_reg);

  // Record slots counted by the segment that stays open after the group
  wire [MARKERS-1:0] open_counted = switch3_reg ?
      (second3 | (number_second_same3_reg ? first3 : 2'b00)) : mark_valid3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg              <= 1'b0;
      work_ctx_reg            <= {CTX_W{1'b0}};
      work_flow_reg           <= {FLOW_ID_WIDTH{1'b0}};
      work_reg                <= {STATE_W{1'b0}};
      work_early_reg          <= 1'b0;
      work_pending_reg        <= 2'b00;
      work_number_reg         <= {NUMBER_W{1'b0}};
      work_number_pending_reg <= 2'b00;
      store_valid_reg         <= 1'b0;
    end else begin
      store_valid_reg <= valid3_reg && active_reg && (start3_reg || switch3_reg);
      active_reg      <= active_next;
      work_ctx_reg    <= work_ctx_next;
      work_flow_reg   <= work_flow_next;
      if (valid3_reg) begin
        work_reg                <= switch3_reg ? second_close : first_close;
        work_early_reg          <= switch3_reg ? second_close_early : first_close_early;
        work_pending_reg        <= switch3_reg ? second_close_pending : first_close_pending;
        work_number_reg         <= switch3_reg ? second_number : first_number;
        work_number_pending_reg <= open_counted;
      end else begin
        work_early_reg          <= work_early;
        work_pending_reg        <= 2'b00;
        work_number_reg         <= work_number;
        work_number_pending_reg <= 2'b00;
      end
    end
  end

  // The store goes out while its own group is judged, so the fires and sends
  // of that group join it on the way into the slices.
  always @(posedge clk) begin
    store_ctx_reg            <= switch3_reg ? ctx3_reg : work_ctx_reg;
    store_data_reg           <= switch3_reg ? first_close : work_reg;
    store_early_reg          <= switch3_reg ? first_close_early : work_early;
    store_pending_reg        <= switch3_reg ? first_close_pending : 2'b00;
    number_store_flow_reg    <= switch3_reg ? flow3_reg : work_flow_reg;
    number_store_reg         <= switch3_reg ? first_number : work_number;
    number_store_pending_reg <= switch3_reg ? first3 : 2'b00;
  end

  wire [MARKERS-1:0] store_sends = number_store_pending_reg & send;

  assign store_early = store_early_reg || |(store_pending_reg & fire);
  assign number_store = (&store_sends) ? number_store_reg + NUMBER_TWO :
      (|store_sends) ? number_store_reg + NUMBER_ONE : number_store_reg;

  // Score records, one per marker, before judging. An HTTP/2 marker takes
  // the connection's request number.
  function [SR_W-1:0] record;
    input [MK_W-1:TAG_LSB] mark;
    input [FLOW_ID_WIDTH-1:0] flow;
    input [STATE_W-1:0] state;
    input [NUMBER_W-1:0] number;
    reg [FLAG_W-1:0] flags;
    begin
      flags = {{(FLAG_W - MK_FLAG_W) {1'b0}}, mark[`TJW_MK_FLAGS]};
      flags[`TJW_FLAG_DICT_ERROR] = flags[`TJW_FLAG_DICT_ERROR] || state[STATE_W-2];
      flags[`TJW_FLAG_SATURATED] = flags[`TJW_FLAG_SATURATED] || state[STATE_W-1];
      flags[`TJW_FLAG_VHOST_MISMATCH] = mark[`TJW_MK_VHOST_MISMATCH];
      flags[`TJW_FLAG_HOST_DUPLICATE] = mark[`TJW_MK_HOST_DUPLICATE];
      flags[`TJW_FLAG_VHOST_ABSENT] = mark[`TJW_MK_VHOST_ABSENT];
      flags[`TJW_FLAG_H2_ERROR] = mark[`TJW_MK_H2_FLAGS_LSB];
      flags[`TJW_FLAG_HPACK_UNRESOLVED] = mark[`TJW_MK_H2_FLAGS_LSB+1];
      flags[`TJW_FLAG_UNINSPECTED] = mark[`TJW_MK_H2_FLAGS_LSB+2];
      record = {
        mark[`TJW_MK_STREAM],
        mark[`TJW_MK_H2],
        mark[`TJW_MK_VH],
        !mark[`TJW_MK_CHECK],
        1'b0,
        3'd0,
        flags,
        mark[`TJW_MK_IMAGE],
        state[SCORES_W+:COUNT_W],
        state[SCORES_W-1:0],
        mark[`TJW_MK_H2] ? number : mark[`TJW_MK_REQNUM],
        flow
      };
    end
  endfunction

  wire [MK_W-1:TAG_LSB] mark0 = mark3_reg[0+:TAG_W];
  wire [MK_W-1:TAG_LSB] mark1 = mark3_reg[TAG_W+:TAG_W];

  reg [MARKERS-1:0] record_valid_reg;
  reg [MARKERS-1:0] check_reg;
  reg [MARKERS-1:0] early_reg;
  reg follows_check_reg;
  reg number1_follows_reg;
  reg [SR_W-1:0] record0_reg;
  reg [SR_W-1:0] record1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_valid_reg <= {MARKERS{1'b0}};
    end else begin
      record_valid_reg <= mark_valid3_reg;
    end
  end

  always @(posedge clk) begin
    check_reg           <= check3;
    early_reg           <= {early1, early0};
    follows_check_reg   <= follows_check;
    number1_follows_reg <= number1_follows && mark1[`TJW_MK_H2];
    record0_reg         <= record(mark0, flow0, state0, number0);
    record1_reg         <= record(mark1, flow1, state1, number1);
  end

  // Stage 5: judge. Its registers are the decision unit's FIFO and output
  // buffer, so this stage costs the verdict path no cycle. THRESH and
  // EARLY_CTRL are registered here first, which keeps the control unit's
  // wires out of the judge path. Class 0 is never final before the end.
  reg [SCORES_W-1:0] thresh_reg;
  reg [ CLASSES-1:0] enabled_reg;

  always @(posedge clk) begin
    thresh_reg  <= cfg_thresh;
    enabled_reg <= cfg_early & {{(CLASSES - 1) {1'b1}}, 1'b0};
  end

  wire [CLASSES-1:0] winner0;
  wire [CLASSES-1:0] winner1;
  wire [2:0] class0;
  wire [2:0] class1;

  tjw_winner u_winner0 (
      .scores      (record0_reg[`TJW_SR_SCORES(FLOW_ID_WIDTH)]),
      .thresh      (thresh_reg),
      .winner      (winner0),
      .winner_class(class0)
  );

  tjw_winner u_winner1 (
      .scores      (record1_reg[`TJW_SR_SCORES(FLOW_ID_WIDTH)]),
      .thresh      (thresh_reg),
      .winner      (winner1),
      .winner_class(class1)
  );

  // A check fires on a request without an early verdict whose winner is
  // enabled. Record 1 sees a fire of record 0 when it follows it.
  wire sent1 = early_reg[1] || follows_check_reg && fire[0];

  assign fire[0] = record_valid_reg[0] && check_reg[0] && !early_reg[0] && |(winner0 & enabled_reg);
  assign fire[1] = record_valid_reg[1] && check_reg[1] && !sent1 && |(winner1 & enabled_reg);

  wire [MARKERS-1:0] skip = {
    check_reg[1] ? !fire[1] : sent1, check_reg[0] ? !fire[0] : early_reg[0]
  };

  function [SR_W-1:0] judged;
    input [SR_W-1:0] base;
    input [2:0] winner_class;
    input early;
    input skipped;
    reg [  SR_W-1:0] result;
    reg [FLAG_W-1:0] flags;
    begin
      result = base;
      flags = base[`TJW_SR_FLAGS(FLOW_ID_WIDTH)];
      flags[`TJW_FLAG_EARLY] = early;
      result[`TJW_SR_FLAGS(FLOW_ID_WIDTH)] = flags;
      result[`TJW_SR_CLASS(FLOW_ID_WIDTH)] = winner_class;
      result[`TJW_SR_SKIP(FLOW_ID_WIDTH)] = skipped;
      judged = result;
    end
  endfunction

  // A verdict sent for an HTTP/2 marker counts on its connection
  assign send = record_valid_reg & ~skip & {record1_reg[
      `TJW_SR_H2(FLOW_ID_WIDTH)
      ], record0_reg[
      `TJW_SR_H2(FLOW_ID_WIDTH)
      ]};

  reg [SR_W-1:0] numbered1;

  always @(*) begin
    numbered1 = record1_reg;
    if (number1_follows_reg && send[0]) begin
      numbered1[
      `TJW_SR_REQNUM(FLOW_ID_WIDTH)
      ] = record1_reg[
      `TJW_SR_REQNUM(FLOW_ID_WIDTH)
      ] + {{(NUMBER_W - 1) {1'b0}}, 1'b1};
    end
  end

  assign m_sr_valid = record_valid_reg;
  assign m_sr0 = judged(record0_reg, class0, fire[0], skip[0]);
  assign m_sr1 = judged(numbered1, class1, fire[1], skip[1]);

endmodule
