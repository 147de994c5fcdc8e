// Scoring unit. Each lane's hit record picks its codebook values, and the
// 64 products are summed per class over the group's regions, which are the
// runs of lanes between markers and the segment switch. The last stage adds
// the region sums to the open request of each segment, emits a score record
// per marker, and swaps per-flow state with the context slice at segment
// starts. Nothing here stalls, so the slice is never allowed to make us wait.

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
    input wire                                    s_hit_init,
    input wire                                    s_hit_switch,
    input wire [             `TJW_LANE_POS_W-1:0] s_hit_switch_pos,
    input wire [               FLOW_ID_WIDTH-1:0] s_hit_switch_flow,
    input wire                                    s_hit_switch_init,

    input wire                 cb_wr_valid,
    input wire                 cb_wr_image,
    input wire [          3:0] cb_wr_vector,
    input wire [`TJW_CB_W-1:0] cb_wr_data,

    output wire [                         1:0] m_sr_valid,
    output wire [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] m_sr0,
    output wire [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] m_sr1
);

  localparam SR_W = `TJW_SR_W(FLOW_ID_WIDTH);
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
  localparam PRODUCT_W = 16;
  localparam SUM_W = PRODUCT_W + $clog2(LANES);
  localparam LANE_COUNT_W = $clog2(LANES + 1);

  // Regions of a group: at most two markers and one switch make four
  localparam REGION_W = 2;

  // Pieces by role: the head and the open tail of each segment, and the
  // second request of a segment that holds both markers
  localparam PIECES = 5;
  localparam FIRST_HEAD = 0;
  localparam FIRST_OPEN = 1;
  localparam SECOND_HEAD = 2;
  localparam SECOND_OPEN = 3;
  localparam EXTRA = 4;

  // Per-flow state: scores, token count, DICT_ERROR, SATURATED
  localparam STATE_W = SCORES_W + COUNT_W + 2;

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

  // A switch to the flow we are already in, without init, only splits the
  // segment, so we fold it into the first segment to keep the two segments'
  // sums independent in the last stage.
  wire merge = s_hit_switch && !s_hit_switch_init && !s_hit_start &&
      s_hit_switch_flow == s_hit_flow;
  wire switch_in = s_hit_switch && !merge;

  wire [MARKERS-1:0] mark_valid_in = s_hit_mark_valid & {MARKERS{s_hit_valid}};
  wire [MARKERS-1:0] after_switch_in;
  wire [MARKERS*TAG_W-1:0] tag_in;
  wire [POS_W-1:0] mark_pos_in[0:MARKERS-1];

  wire [REGION_W-1:0] marks_first_in = {1'b0, mark_valid_in[0] && !after_switch_in[0]} +
      {1'b0, mark_valid_in[1] && !after_switch_in[1]};
  wire [REGION_W-1:0] marks_second_in = {1'b0, mark_valid_in[0] && after_switch_in[0]} +
      {1'b0, mark_valid_in[1] && after_switch_in[1]};

  // Region of each piece
  wire [PIECES*REGION_W-1:0] piece_region = {
    after_switch_in[1] ? 2'd2 : 2'd1,
    marks_first_in + marks_second_in + 2'd1,
    marks_first_in + 2'd1,
    marks_first_in,
    2'd0
  };

  genvar marker;
  generate
    for (marker = 0; marker < MARKERS; marker = marker + 1) begin : g_mark_in
      assign mark_pos_in[marker] = s_hit_mark[marker*MK_W+:POS_W];
      assign tag_in[marker*TAG_W+:TAG_W] = s_hit_mark[marker*MK_W+TAG_LSB+:TAG_W];
      assign after_switch_in[marker] = switch_in && s_hit_mark[marker*MK_W+`TJW_MK_AFTER_SWITCH];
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

  reg                     lookup1_reg;
  reg [FLOW_ID_WIDTH-1:0] lookup_flow1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup1_reg     <= 1'b0;
      valid1_reg      <= 1'b0;
      mark_valid1_reg <= {MARKERS{1'b0}};
      start1_reg      <= 1'b0;
      switch1_reg     <= 1'b0;
    end else begin
      lookup1_reg <= s_hit_valid && (s_hit_start && !s_hit_init || switch_in && !s_hit_switch_init);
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
    lookup_flow1_reg  <= s_hit_start ? s_hit_flow : s_hit_switch_flow;
  end

  // Stage 1: codebook values and lane regions
  reg [LANES-1:0] count1_reg;
  reg [LANES-1:0] dict_error1_reg;
  reg [LANES*PIECES-1:0] piece1_reg;
  reg [LANES*8-1:0] idf1_reg;
  reg [LANES*CLASSES*8-1:0] weight1_reg;

  genvar lane;
  genvar category;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_in
      wire [HIT_W-1:0] hit = s_hit_lane[lane*HIT_W+:HIT_W];
      wire lane_valid = s_hit_valid && s_hit_lane_valid[lane];
      wire image = hit[`TJW_HIT_IMAGE];
      wire [`TJW_CB_W-1:0] idf_book = codebook_reg[image?VECTORS : 0];
      wire [POS_W-1:0] lane_pos = lane;
      integer piece_index;

      wire [REGION_W-1:0] region = (mark_valid_in[0] && mark_pos_in[0] <= lane_pos) +
          (mark_valid_in[1] && mark_pos_in[1] <= lane_pos) +
          (switch_in && s_hit_switch_pos <= lane_pos);

      always @(posedge clk) begin
        if (!rst_n) begin
          count1_reg[lane] <= 1'b0;
        end else begin
          count1_reg[lane] <= lane_valid;
        end
      end

      always @(posedge clk) begin
        dict_error1_reg[lane] <= |hit[`TJW_HIT_UNCORRECTABLE];
        for (piece_index = 0; piece_index < PIECES; piece_index = piece_index + 1) begin
          piece1_reg[piece_index*LANES+lane] <=
              region == piece_region[piece_index*REGION_W+:REGION_W];
        end
        idf1_reg[lane*8+:8] <= (lane_valid && hit[3]) ? idf_book[hit[2:0]*8+:8] : 8'd0;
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
  reg [                  LANES-1:0] count2_reg;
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
    dict_error2_reg   <= dict_error1_reg;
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

  genvar piece;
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

      reg [LANE_COUNT_W-1:0] lanes;
      integer count_index;

      always @(*) begin
        lanes = {LANE_COUNT_W{1'b0}};
        for (count_index = 0; count_index < LANES; count_index = count_index + 1) begin
          lanes = lanes + {{(LANE_COUNT_W - 1) {1'b0}}, member[count_index] && count2_reg[count_index]};
        end
      end

      assign piece_sum[piece][CLASSES*SUM_W+:LANE_COUNT_W] = lanes;
      assign piece_sum[piece][PIECE_W-1] = |(member & count2_reg & dict_error2_reg);
    end
  endgenerate

  wire first_marked = mark_valid2_reg[0] && !after_switch2_reg[0];
  wire second_marked = mark_valid2_reg[0] && after_switch2_reg[0] ||
      mark_valid2_reg[1] && after_switch2_reg[1];

  reg valid3_reg;
  reg [MARKERS-1:0] mark_valid3_reg;
  reg start3_reg;
  reg switch3_reg;
  reg [MARKERS-1:0] after_switch3_reg;
  reg switch_init3_reg;
  reg [MARKERS*TAG_W-1:0] mark3_reg;
  reg [FLOW_ID_WIDTH-1:0] flow3_reg;
  reg [FLOW_ID_WIDTH-1:0] switch_flow3_reg;
  reg first_marked3_reg;
  reg second_marked3_reg;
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
    after_switch3_reg  <= after_switch2_reg;
    switch_init3_reg   <= switch_init2_reg;
    mark3_reg          <= mark2_reg;
    flow3_reg          <= flow2_reg;
    switch_flow3_reg   <= switch_flow2_reg;
    first_marked3_reg  <= first_marked;
    second_marked3_reg <= second_marked;
    first_head3_reg    <= piece_sum[FIRST_HEAD];
    first_open3_reg    <= piece_sum[FIRST_OPEN];
    second_head3_reg   <= piece_sum[SECOND_HEAD];
    second_open3_reg   <= piece_sum[SECOND_OPEN];
    extra3_reg         <= piece_sum[EXTRA];
  end

  // Context slice. We look up from stage 1 and register the result in stage
  // 3, which keeps the slice's forwarding muxes out of the accumulate loop.
  // Stores go out the cycle after stage 4, at most one per two cycles.
  wire [STATE_W-1:0] ctx_data;

  // Only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire lookup_ready;
  wire wait_event;
  /* verilator lint_on UNUSEDSIGNAL */
  reg store_valid_reg;
  reg [FLOW_ID_WIDTH-1:0] store_flow_reg;
  reg [STATE_W-1:0] store_data_reg;

  tjw_ctx_slice #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .DATA_WIDTH   (STATE_W)
  ) u_slice (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(lookup1_reg),
      .lookup_flow (lookup_flow1_reg),
      .lookup_ready(lookup_ready),
      .ctx_data    (ctx_data),
      .store_valid (store_valid_reg),
      .store_flow  (store_flow_reg),
      .store_data  (store_data_reg),
      .wait_event  (wait_event)
  );

  // Stage 4: accumulate
  reg active_reg;
  reg [FLOW_ID_WIDTH-1:0] work_flow_reg;
  reg [STATE_W-1:0] work_reg;

  wire active_next = active_reg || valid3_reg && (start3_reg || switch3_reg);
  wire [FLOW_ID_WIDTH-1:0] work_flow_next = !valid3_reg ? work_flow_reg :
      switch3_reg ? switch_flow3_reg : (start3_reg ? flow3_reg : work_flow_reg);

  // Base of the first segment, chosen in stage 3. A start on the flow we
  // are just leaving takes our own registers, because the slice only gets
  // that state two cycles later.
  reg [STATE_W-1:0] ctx3_reg;
  reg first_ctx3_reg;
  reg first_zero3_reg;

  always @(posedge clk) begin
    ctx3_reg        <= ctx_data;
    first_ctx3_reg  <= start2_reg && !init2_reg && !(active_next && work_flow_next == flow2_reg);
    first_zero3_reg <= start2_reg && init2_reg;
  end

  wire [STATE_W-1:0] first_base = first_ctx3_reg ? ctx3_reg :
      (first_zero3_reg ? {STATE_W{1'b0}} : work_reg);
  wire [STATE_W-1:0] second_base = switch_init3_reg ? {STATE_W{1'b0}} : ctx3_reg;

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

  wire [STATE_W-1:0] first_total = accumulate(first_base, first_head3_reg);
  wire [STATE_W-1:0] second_total = accumulate(second_base, second_head3_reg);
  wire [STATE_W-1:0] first_close = first_marked3_reg ? fresh(first_open3_reg) : first_total;
  wire [STATE_W-1:0] second_close = second_marked3_reg ? fresh(second_open3_reg) : second_total;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg      <= 1'b0;
      work_flow_reg   <= {FLOW_ID_WIDTH{1'b0}};
      work_reg        <= {STATE_W{1'b0}};
      store_valid_reg <= 1'b0;
    end else begin
      store_valid_reg <= valid3_reg && active_reg && (start3_reg || switch3_reg);
      active_reg    <= active_next;
      work_flow_reg <= work_flow_next;
      if (valid3_reg) begin
        work_reg <= switch3_reg ? second_close : first_close;
      end
    end
  end

  always @(posedge clk) begin
    store_flow_reg <= switch3_reg ? flow3_reg : work_flow_reg;
    store_data_reg <= switch3_reg ? first_close : work_reg;
  end

  // Score records, one per marker
  function [SR_W-1:0] record;
    input [MK_W-1:TAG_LSB] mark;
    input [FLOW_ID_WIDTH-1:0] flow;
    input [STATE_W-1:0] state;
    reg [FLAG_W-1:0] flags;
    begin
      flags = mark[`TJW_MK_FLAGS];
      flags[`TJW_FLAG_DICT_ERROR] = flags[`TJW_FLAG_DICT_ERROR] || state[STATE_W-2];
      flags[`TJW_FLAG_SATURATED] = flags[`TJW_FLAG_SATURATED] || state[STATE_W-1];
      record = {
        flags,
        mark[`TJW_MK_IMAGE],
        state[SCORES_W+:COUNT_W],
        state[SCORES_W-1:0],
        mark[`TJW_MK_REQNUM],
        flow
      };
    end
  endfunction

  wire [MK_W-1:TAG_LSB] mark0 = mark3_reg[0+:TAG_W];
  wire [MK_W-1:TAG_LSB] mark1 = mark3_reg[TAG_W+:TAG_W];

  // The second marker is the head of its segment unless both sit in one
  wire second_is_head = after_switch3_reg[1] && !after_switch3_reg[0];
  wire [STATE_W-1:0] state0 = after_switch3_reg[0] ? second_total : first_total;
  wire [STATE_W-1:0] state1 = second_is_head ? second_total : fresh(extra3_reg);
  wire [FLOW_ID_WIDTH-1:0] flow0 = after_switch3_reg[0] ? switch_flow3_reg : flow3_reg;
  wire [FLOW_ID_WIDTH-1:0] flow1 = after_switch3_reg[1] ? switch_flow3_reg : flow3_reg;

  reg [MARKERS-1:0] sr_valid_reg;
  reg [   SR_W-1:0] sr0_reg;
  reg [   SR_W-1:0] sr1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sr_valid_reg <= {MARKERS{1'b0}};
    end else begin
      sr_valid_reg <= mark_valid3_reg;
    end
  end

  always @(posedge clk) begin
    sr0_reg <= record(mark0, flow0, state0);
    sr1_reg <= record(mark1, flow1, state1);
  end

  assign m_sr_valid = sr_valid_reg;
  assign m_sr0 = sr0_reg;
  assign m_sr1 = sr1_reg;

endmodule
