// Lane scheduler. Each record beat is flattened into an item queue (segment
// start, tokens and markers in stream order), and every cycle the head of the
// queue is cut into one lane group: up to LANES slots, two markers and one
// segment start. The head is kept in a window register refilled from the
// queue behind it. Markers are paid for with credits, one per score record the
// decision unit can hold. A group carries one segment start at most, and the
// starts are paced by a count of the stores that the scoring unit's context
// slices still hold in their write buffers (see the spacing note below).

`include "tjw_defs.vh"

module tjw_lane_sched #(
    parameter FLOW_ID_WIDTH   = 12,
    parameter DICT_ADDR_WIDTH = 11,
    parameter LANES           = 8,
    parameter QUEUE_LOG2      = 6
) (
    input wire clk,
    input wire rst_n,

    input  wire                                                  s_rec_valid,
    output wire                                                  s_rec_ready,
    input  wire [                           `TJW_TOKEN_ENDS-1:0] s_rec_slot_valid,
    input  wire [`TJW_TOKEN_ENDS*`TJW_TR_W(DICT_ADDR_WIDTH)-1:0] s_rec_slot,
    input  wire [                              `TJW_MARKERS-1:0] s_rec_mark_valid,
    input  wire [                    `TJW_MARKERS*`TJW_MK_W-1:0] s_rec_mark,
    input  wire [                             FLOW_ID_WIDTH-1:0] s_rec_flow,
    input  wire [                 `TJW_CTX_W(FLOW_ID_WIDTH)-1:0] s_rec_ctx,
    input  wire                                                  s_rec_first,
    // Segment ends show as the next segment start, and close needs no lookup
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                                  s_rec_last,
    input  wire                                                  s_rec_close,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                                  s_rec_init,
    input  wire                                                  s_rec_conn,

    output reg                                        m_grp_valid,
    output reg [                           LANES-1:0] m_grp_lane_valid,
    output reg [LANES*`TJW_TR_W(DICT_ADDR_WIDTH)-1:0] m_grp_lane,
    output reg [              `TJW_GROUP_MARKERS-1:0] m_grp_mark_valid,
    output reg [    `TJW_GROUP_MARKERS*`TJW_MK_W-1:0] m_grp_mark,
    output reg                                        m_grp_start,
    output reg [                   FLOW_ID_WIDTH-1:0] m_grp_flow,
    output reg [       `TJW_CTX_W(FLOW_ID_WIDTH)-1:0] m_grp_ctx,
    output reg                                        m_grp_init,
    output reg                                        m_grp_conn,
    output reg                                        m_grp_switch,
    output reg [                 `TJW_LANE_POS_W-1:0] m_grp_switch_pos,
    output reg [                   FLOW_ID_WIDTH-1:0] m_grp_switch_flow,
    output reg [       `TJW_CTX_W(FLOW_ID_WIDTH)-1:0] m_grp_switch_ctx,
    output reg                                        m_grp_switch_init,
    output reg                                        m_grp_switch_conn,

    input wire [`TJW_CREDIT_RETURN_W-1:0] credit_return,
    input wire                            scrub_hold,

    output reg       ev_slow,
    output reg [3:0] ev_tokens,
    output reg [3:0] ev_bigrams
);

  localparam CTX_W = `TJW_CTX_W(FLOW_ID_WIDTH);
  localparam ENDS = `TJW_TOKEN_ENDS;
  localparam TR_W = `TJW_TR_W(DICT_ADDR_WIDTH);
  localparam BIGRAM_BIT = `TJW_TR_BIGRAM(DICT_ADDR_WIDTH);
  localparam NULL_BIT = `TJW_TR_NULL(DICT_ADDR_WIDTH);
  localparam DEPTH = 1 << QUEUE_LOG2;
  localparam COUNT_W = QUEUE_LOG2 + 1;
  localparam BEAT_ITEMS = 1 + ENDS + `TJW_MARKERS;
  localparam WINDOW = LANES + `TJW_GROUP_MARKERS + 1;

  // Item kinds and payload
  localparam KIND_TOKEN = 2'd0;
  localparam KIND_MARK = 2'd1;
  localparam KIND_SEGMENT = 2'd2;
  localparam PAYLOAD_W = (TR_W > `TJW_MK_W) ? TR_W : `TJW_MK_W;
  localparam ITEM_W = PAYLOAD_W + 2;

  // Segment item: flow, context and the two start flags
  localparam SEG_FLOW = 0;
  localparam SEG_CTX = SEG_FLOW + FLOW_ID_WIDTH;
  localparam SEG_INIT = SEG_CTX + CTX_W;
  localparam SEG_CONN = SEG_INIT + 1;
  localparam SEG_W = SEG_CONN + 1;

  // Markers in a group: bit 5 after the switch, bits 3:0 the lane position
  localparam MARK_TAG_W = 6;

  // Input beat flattened into stream order
  reg     [    ITEM_W-1:0] beat_item  [0:BEAT_ITEMS-1];
  reg     [         5-1:0] beat_count;

  integer                  slot;
  integer                  marker;
  integer                  earlier;
  reg     [           4:0] index;
  reg     [`TJW_POS_W-1:0] mark_pos;

  always @(*) begin
    mark_pos = {`TJW_POS_W{1'b0}};
    for (index = 0; index < BEAT_ITEMS; index = index + 1) begin
      beat_item[index] = {ITEM_W{1'b0}};
    end
    beat_count = {4'd0, s_rec_first};
    beat_item[0] = {
      KIND_SEGMENT, {(PAYLOAD_W - SEG_W) {1'b0}}, s_rec_conn, s_rec_init, s_rec_ctx, s_rec_flow
    };

    for (slot = 0; slot < ENDS; slot = slot + 1) begin
      if (s_rec_slot_valid[slot]) begin
        index = {4'd0, s_rec_first};
        for (earlier = 0; earlier < ENDS; earlier = earlier + 1) begin
          if (earlier < slot && s_rec_slot_valid[earlier]) begin
            index = index + 5'd1;
          end
        end
        for (marker = 0; marker < `TJW_MARKERS; marker = marker + 1) begin
          mark_pos = s_rec_mark[marker*`TJW_MK_W+:`TJW_POS_W];
          if (s_rec_mark_valid[marker] && mark_pos <= slot[`TJW_POS_W-1:0]) begin
            index = index + 5'd1;
          end
        end
        beat_item[index] = {KIND_TOKEN, {(PAYLOAD_W - TR_W) {1'b0}}, s_rec_slot[slot*TR_W+:TR_W]};
        beat_count = beat_count + 5'd1;
      end
    end

    for (marker = 0; marker < `TJW_MARKERS; marker = marker + 1) begin
      if (s_rec_mark_valid[marker]) begin
        mark_pos = s_rec_mark[marker*`TJW_MK_W+:`TJW_POS_W];
        index = {4'd0, s_rec_first} + marker[4:0];
        for (earlier = 0; earlier < ENDS; earlier = earlier + 1) begin
          if (earlier < mark_pos && s_rec_slot_valid[earlier]) begin
            index = index + 5'd1;
          end
        end
        beat_item[index] = {
          KIND_MARK, {(PAYLOAD_W - `TJW_MK_W) {1'b0}}, s_rec_mark[marker*`TJW_MK_W+:`TJW_MK_W]
        };
        beat_count = beat_count + 5'd1;
      end
    end
  end

  // Input register, one beat of items on its way into the queue
  reg [ITEM_W-1:0] in_item_reg[0:BEAT_ITEMS-1];
  reg [COUNT_W-1:0] in_count_reg;
  reg [BEAT_ITEMS-1:0] in_valid_reg;
  reg [BEAT_ITEMS:0] in_hot_reg;
  reg ready_reg;

  // Ready leaves reset high and is masked during reset, so a beat can be
  // taken in the first cycle after reset.
  assign s_rec_ready = ready_reg && rst_n;

  wire accept = s_rec_valid && s_rec_ready;
  wire [COUNT_W-1:0] accept_count = accept ? {{(COUNT_W - 5) {1'b0}}, beat_count} : {COUNT_W{1'b0}};

  // Item count also as a thermometer and one-hot
  reg [BEAT_ITEMS-1:0] accept_valid;
  reg [BEAT_ITEMS:0] accept_hot;
  integer arrival;

  always @(*) begin
    for (arrival = 0; arrival < BEAT_ITEMS; arrival = arrival + 1) begin
      accept_valid[arrival] = arrival[COUNT_W-1:0] < accept_count;
    end
    for (arrival = 0; arrival <= BEAT_ITEMS; arrival = arrival + 1) begin
      accept_hot[arrival] = accept_count == arrival[COUNT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_count_reg <= {COUNT_W{1'b0}};
      in_valid_reg <= {BEAT_ITEMS{1'b0}};
      in_hot_reg   <= {{BEAT_ITEMS{1'b0}}, 1'b1};
    end else begin
      in_count_reg <= accept_count;
      in_valid_reg <= accept_valid;
      in_hot_reg   <= accept_hot;
    end
  end

  genvar beat_index;
  generate
    for (beat_index = 0; beat_index < BEAT_ITEMS; beat_index = beat_index + 1) begin : g_in_item
      always @(posedge clk) begin
        if (accept) begin
          in_item_reg[beat_index] <= beat_item[beat_index];
        end
      end
    end
  endgenerate

  // Item queue. The write pointer is kept one-hot, so that the write select
  // of an entry is an AND of two flops.
  reg [ITEM_W-1:0] queue_reg[0:DEPTH-1];
  reg [DEPTH-1:0] write_hot_reg;
  reg [QUEUE_LOG2-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  wire [COUNT_W-1:0] push_count = in_count_reg;

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [QUEUE_LOG2-1:0] ENTRY = entry;
      integer item;

      always @(posedge clk) begin
        for (item = 0; item < BEAT_ITEMS; item = item + 1) begin
          if (write_hot_reg[ENTRY-item[QUEUE_LOG2-1:0]] && in_valid_reg[item]) begin
            queue_reg[entry] <= in_item_reg[item];
          end
        end
      end
    end
  endgenerate

  reg [DEPTH-1:0] write_hot_next;
  integer slot_index;

  always @(*) begin
    for (slot_index = 0; slot_index < DEPTH; slot_index = slot_index + 1) begin
      write_hot_next[slot_index] = 1'b0;
      for (arrival = 0; arrival <= BEAT_ITEMS; arrival = arrival + 1) begin
        if (in_hot_reg[arrival] &&
            write_hot_reg[slot_index[QUEUE_LOG2-1:0]-arrival[QUEUE_LOG2-1:0]]) begin
          write_hot_next[slot_index] = 1'b1;
        end
      end
    end
  end

  // Group selection over the queue head
  reg [`TJW_CREDIT_W-1:0] credit_reg;
  reg segment_recent_reg;
  reg [1:0] segment_history_reg;
  reg [1:0] backlog_reg;
  reg [FLOW_ID_WIDTH-1:0] flow_reg;
  reg [CTX_W-1:0] ctx_reg;

  reg [ITEM_W-1:0] window_reg[0:WINDOW-1];
  reg [DEPTH:0] count_hot_reg;
  reg [DEPTH-1:0] count_above_reg;
  reg [WINDOW-1:0] window_token_reg;
  reg [WINDOW-1:0] window_mark_reg;
  reg [WINDOW-1:0] window_segment_reg;
  reg [WINDOW-1:0] window_left_reg;
  reg [ITEM_W-1:0] window_item[0:WINDOW-1];
  reg [WINDOW-1:0] is_token;
  reg [WINDOW-1:0] is_mark;
  reg [WINDOW-1:0] is_segment;
  reg [3:0] tokens_before[0:WINDOW];
  reg [3:0] plain_before[0:WINDOW];
  reg [3:0] bigrams_before[0:WINDOW];
  reg [1:0] gaps_before[0:WINDOW];
  reg [WINDOW-1:0] segment_before;
  reg [WINDOW-1:0] switch_before;
  reg [WINDOW-1:0] tokens_full;
  reg [WINDOW-1:0] marks_one;
  reg [WINDOW-1:0] marks_two;
  reg gaps_one;
  reg gaps_two;
  reg gaps_three;
  reg [WINDOW-1:0] blocked;
  reg [WINDOW-1:0] holds;
  reg [WINDOW-1:0] taken;
  reg [WINDOW:0] cut;
  reg [1:0] mark_limit;

  reg [COUNT_W-1:0] take;
  reg [3:0] plain_taken;
  reg [3:0] bigrams_taken;
  reg [1:0] marks_taken;
  reg segment_taken;
  reg held;
  reg [LANES-1:0] lane_valid;
  reg [LANES*TR_W-1:0] lane;
  reg [`TJW_GROUP_MARKERS-1:0] mark_valid;
  reg [`TJW_GROUP_MARKERS*`TJW_MK_W-1:0] mark;
  reg start;
  reg init;
  reg conn;
  reg [FLOW_ID_WIDTH-1:0] start_flow;
  reg [CTX_W-1:0] start_ctx;
  reg switch;
  reg [`TJW_LANE_POS_W-1:0] switch_pos;
  reg [FLOW_ID_WIDTH-1:0] switch_flow;
  reg [CTX_W-1:0] switch_ctx;
  reg switch_init;
  reg switch_conn;
  reg [`TJW_LANE_POS_W-1:0] candidate_pos;
  reg [FLOW_ID_WIDTH-1:0] candidate_flow;
  reg [CTX_W-1:0] candidate_ctx;
  reg candidate_init;
  reg candidate_conn;

  integer position;
  integer other;
  integer lane_index;
  integer first;
  integer second;
  integer third;
  integer group_marker;

  // Window items and kinds
  always @(*) begin
    for (position = 0; position < WINDOW; position = position + 1) begin
      window_item[position] = window_reg[position];
      is_token[position] = window_token_reg[position];
      is_mark[position] = window_mark_reg[position];
      is_segment[position] = window_segment_reg[position];
    end
  end

  // Every position is judged on the items ahead of it alone, so the group
  // is cut in a few levels of logic instead of a walk along the window.
  always @(*) begin
    mark_limit = (credit_reg >= 2) ? 2'd2 : credit_reg[1:0];
    // Places ahead that are not tokens, counted up to three on pairs and
    // triples rather than through adders. A group holds at most two markers
    // and one segment, so the count is exact wherever it is used.
    for (position = 0; position <= WINDOW; position = position + 1) begin
      gaps_one   = 1'b0;
      gaps_two   = 1'b0;
      gaps_three = 1'b0;
      for (first = 0; first < position; first = first + 1) begin
        gaps_one = gaps_one || !is_token[first];
        for (second = first + 1; second < position; second = second + 1) begin
          gaps_two = gaps_two || (!is_token[first] && !is_token[second]);
          for (third = second + 1; third < position; third = third + 1) begin
            gaps_three = gaps_three || (!is_token[first] && !is_token[second] && !is_token[third]);
          end
        end
      end
      gaps_before[position]   = gaps_three ? 2'd3 : gaps_two ? 2'd2 : {1'b0, gaps_one};
      tokens_before[position] = position[3:0] - {2'd0, gaps_before[position]};
    end

    for (position = 0; position < WINDOW; position = position + 1) begin
      segment_before[position] = 1'b0;
      switch_before[position]  = 1'b0;
      for (other = 0; other < WINDOW; other = other + 1) begin
        if (other < position) begin
          segment_before[position] = segment_before[position] || is_segment[other];
          switch_before[position]  = switch_before[position] || (other > 0 && is_segment[other]);
        end
      end

      // The window is LANES + 3 long, so a token is held where at most
      // position - LANES of the places ahead of it are not tokens
      tokens_full[position] = position >= LANES &&
                              {30'd0, gaps_before[position]} <= position - LANES;

      marks_one[position] = 1'b0;
      marks_two[position] = 1'b0;
      for (first = 0; first < position; first = first + 1) begin
        marks_one[position] = marks_one[position] || is_mark[first];
        for (second = first + 1; second < position; second = second + 1) begin
          marks_two[position] = marks_two[position] || (is_mark[first] && is_mark[second]);
        end
      end

      holds[position] = (is_token[position] && tokens_full[position]) ||
                        (is_segment[position] && (segment_before[position] || backlog_reg[1] ||
                                                  segment_recent_reg && window_left_reg[position]));
      blocked[position] = holds[position] || !count_above_reg[position] ||
                          (is_mark[position] && (mark_limit == 2'd0 ||
                                                 (mark_limit == 2'd1 && marks_one[position]) ||
                                                 marks_two[position]));
    end

    // A scrub hold blocks the head, so nothing is cut in this cycle and no
    // group leaves in the next, which gives the scrubber its memory slot.
    blocked[0] = blocked[0] || scrub_hold;

    held = 1'b0;
    for (position = 0; position < WINDOW; position = position + 1) begin
      taken[position] = ~|(blocked & ({WINDOW{1'b1}} >> (WINDOW - 1 - position)));
      if (holds[position] && (position == 0 || taken[position-1])) begin
        held = 1'b1;
      end
    end

    // One-hot place where the group ends
    for (position = 0; position <= WINDOW; position = position + 1) begin
      cut[position] = (position == 0 || taken[position-1]) && (position == WINDOW || !taken[position]);
    end
  end

  // Token and bigram lanes ahead of every position. These come from flops
  // alone, so only the one-hot select by the cut below follows the scan.
  // A null lane takes a lane but is neither a token nor a bigram.
  always @(*) begin
    for (position = 0; position <= WINDOW; position = position + 1) begin
      plain_before[position]   = 4'd0;
      bigrams_before[position] = 4'd0;
      for (other = 0; other < WINDOW; other = other + 1) begin
        if (other < position && is_token[other] && !window_item[other][NULL_BIT]) begin
          if (window_item[other][BIGRAM_BIT]) begin
            bigrams_before[position] = bigrams_before[position] + 4'd1;
          end else begin
            plain_before[position] = plain_before[position] + 4'd1;
          end
        end
      end
    end
  end

  // Group contents
  always @(*) begin
    take          = {COUNT_W{1'b0}};
    plain_taken   = 4'd0;
    bigrams_taken = 4'd0;
    marks_taken   = 2'd0;
    segment_taken = 1'b0;
    lane_valid    = {LANES{1'b0}};
    lane          = {(LANES * TR_W) {1'b0}};
    mark_valid    = {`TJW_GROUP_MARKERS{1'b0}};
    mark          = {(`TJW_GROUP_MARKERS * `TJW_MK_W) {1'b0}};
    start         = taken[0] && is_segment[0];
    init          = start && window_item[0][SEG_INIT];
    conn          = start && window_item[0][SEG_CONN];
    start_flow    = start ? window_item[0][SEG_FLOW+:FLOW_ID_WIDTH] : flow_reg;
    start_ctx     = start ? window_item[0][SEG_CTX+:CTX_W] : ctx_reg;
    switch        = 1'b0;
    switch_pos    = {`TJW_LANE_POS_W{1'b0}};
    switch_flow   = {FLOW_ID_WIDTH{1'b0}};
    switch_ctx    = {CTX_W{1'b0}};
    switch_init   = 1'b0;
    switch_conn   = 1'b0;

    for (position = 0; position <= WINDOW; position = position + 1) begin
      if (cut[position]) begin
        take          = take | position[COUNT_W-1:0];
        plain_taken   = plain_taken | plain_before[position];
        bigrams_taken = bigrams_taken | bigrams_before[position];
      end
    end

    // Lane i holds the window's token i and a marker slot its first or
    // second marker, whatever the cut. The cut only sets the valid bits,
    // which then gate the fields.
    for (position = 0; position < WINDOW; position = position + 1) begin
      if (is_token[position]) begin
        for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
          if (tokens_before[position] == lane_index[3:0]) begin
            lane_valid[lane_index] = taken[position];
            lane[lane_index*TR_W+:TR_W] = window_item[position][TR_W-1:0];
          end
        end
      end
      for (
          group_marker = 0; group_marker < `TJW_GROUP_MARKERS; group_marker = group_marker + 1
      ) begin
        if (is_mark[position] && (group_marker == 0 ? !marks_one[position] :
                                  marks_one[position] && !marks_two[position])) begin
          mark_valid[group_marker] = taken[position];
          mark[group_marker*`TJW_MK_W+:`TJW_MK_W] = {
            window_item[position][`TJW_MK_W-1:MARK_TAG_W],
            switch_before[position],
            1'b0,
            tokens_before[position]
          };
        end
      end
      if (taken[position] && is_segment[position]) begin
        segment_taken = 1'b1;
      end
    end

    // Only the first segment after position 0 can be a switch, so its fields
    // are picked from the window alone and only the valid bit waits for the
    // scan. This keeps the flow register off the end of the cut.
    candidate_pos  = {`TJW_LANE_POS_W{1'b0}};
    candidate_flow = {FLOW_ID_WIDTH{1'b0}};
    candidate_ctx  = {CTX_W{1'b0}};
    candidate_init = 1'b0;
    candidate_conn = 1'b0;
    for (position = 1; position < WINDOW; position = position + 1) begin
      if (is_segment[position] && !switch_before[position]) begin
        candidate_pos  = tokens_before[position];
        candidate_init = window_item[position][SEG_INIT];
        candidate_conn = window_item[position][SEG_CONN];
        candidate_flow = window_item[position][SEG_FLOW+:FLOW_ID_WIDTH];
        candidate_ctx  = window_item[position][SEG_CTX+:CTX_W];
        if (taken[position]) begin
          switch = 1'b1;
        end
      end
    end
    if (switch) begin
      switch_pos  = candidate_pos;
      switch_init = candidate_init;
      switch_conn = candidate_conn;
      switch_flow = candidate_flow;
      switch_ctx  = candidate_ctx;
    end

    marks_taken = {1'b0, mark_valid[0]} + {1'b0, mark_valid[1]};

    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      if (!lane_valid[lane_index]) begin
        lane[lane_index*TR_W+:TR_W] = {TR_W{1'b0}};
      end
    end
    for (group_marker = 0; group_marker < `TJW_GROUP_MARKERS; group_marker = group_marker + 1) begin
      if (!mark_valid[group_marker]) begin
        mark[group_marker*`TJW_MK_W+:`TJW_MK_W] = {`TJW_MK_W{1'b0}};
      end
    end
  end

  // Window refill. Queue position k comes from the window, from the queue
  // behind it or from the input register, chosen before the scan ends, and
  // the cut then shifts the next window in with a one-hot select. Item
  // kinds and validity are decoded here too, so the scan starts at flops.
  reg [DEPTH:0] pushed_hot;
  reg [DEPTH-1:0] pushed_above;
  reg [ITEM_W-1:0] refill[0:2*WINDOW-1];
  reg [2*WINDOW-1:0] refill_valid;
  reg [2*WINDOW-1:0] refill_token;
  reg [2*WINDOW-1:0] refill_mark;
  reg [2*WINDOW-1:0] refill_segment;
  reg [ITEM_W-1:0] window_next[0:WINDOW-1];
  reg [DEPTH:0] count_hot_next;
  reg [DEPTH-1:0] count_above_next;
  reg [WINDOW-1:0] window_token_next;
  reg [WINDOW-1:0] window_mark_next;
  reg [WINDOW-1:0] window_segment_next;
  reg [2*WINDOW-1:0] refill_left;
  reg [WINDOW-1:0] window_left_next;

  // The queue count plus the input beat, decoded as the one-hot queue count
  // shifted by the one-hot beat count. A sum in binary and its compares
  // were too slow here.
  always @(*) begin
    for (position = 0; position <= DEPTH; position = position + 1) begin
      pushed_hot[position] = 1'b0;
      for (arrival = 0; arrival <= BEAT_ITEMS; arrival = arrival + 1) begin
        if (arrival <= position && count_hot_reg[position-arrival] && in_hot_reg[arrival]) begin
          pushed_hot[position] = 1'b1;
        end
      end
    end
    for (position = 0; position < DEPTH; position = position + 1) begin
      pushed_above[position] = count_above_reg[position];
      for (arrival = 0; arrival < BEAT_ITEMS; arrival = arrival + 1) begin
        if (arrival <= position && count_hot_reg[position-arrival] && in_valid_reg[arrival]) begin
          pushed_above[position] = 1'b1;
        end
      end
    end
  end

  always @(*) begin
    for (position = 0; position < 2 * WINDOW; position = position + 1) begin
      refill[position] = {ITEM_W{1'b0}};
      for (arrival = 0; arrival < BEAT_ITEMS; arrival = arrival + 1) begin
        if (arrival <= position && count_hot_reg[position-arrival]) begin
          refill[position] = in_item_reg[arrival];
        end
      end
      if (count_above_reg[position]) begin
        if (position < WINDOW) begin
          refill[position] = window_reg[position];
        end else begin
          refill[position] = queue_reg[read_ptr_reg+position[QUEUE_LOG2-1:0]];
        end
      end
      refill_valid[position] = pushed_above[position];
      refill_token[position] = refill_valid[position] && refill[position][ITEM_W-1-:2] == KIND_TOKEN;
      refill_mark[position] = refill_valid[position] && refill[position][ITEM_W-1-:2] == KIND_MARK;
      refill_segment[position] = refill_valid[position] && refill[position][ITEM_W-1];
      refill_left[position] = refill[position][SEG_FLOW+:FLOW_ID_WIDTH] == flow_reg;
    end

    for (position = 0; position < WINDOW; position = position + 1) begin
      window_next[position]         = {ITEM_W{1'b0}};
      window_token_next[position]   = 1'b0;
      window_mark_next[position]    = 1'b0;
      window_segment_next[position] = 1'b0;
      window_left_next[position]    = 1'b0;
      for (other = 0; other <= WINDOW; other = other + 1) begin
        if (cut[other]) begin
          window_next[position] = window_next[position] | refill[position+other];
          window_token_next[position] = window_token_next[position] | refill_token[position+other];
          window_mark_next[position] = window_mark_next[position] | refill_mark[position+other];
          window_segment_next[position] = window_segment_next[position] |
                                          refill_segment[position+other];
          window_left_next[position] = window_left_next[position] | refill_left[position+other];
        end
      end
    end

    // Queue count after the cut, decoded for the refill
    for (position = 0; position <= DEPTH; position = position + 1) begin
      count_hot_next[position] = 1'b0;
      for (other = 0; other <= WINDOW; other = other + 1) begin
        if (cut[other] && position + other <= DEPTH) begin
          count_hot_next[position] = count_hot_next[position] | pushed_hot[position+other];
        end
      end
    end
    for (position = 0; position < DEPTH; position = position + 1) begin
      count_above_next[position] = 1'b0;
      for (other = 0; other <= WINDOW; other = other + 1) begin
        if (cut[other] && position + other < DEPTH) begin
          count_above_next[position] = count_above_next[position] | pushed_above[position+other];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_hot_reg      <= {{DEPTH{1'b0}}, 1'b1};
      count_above_reg    <= {DEPTH{1'b0}};
      window_token_reg   <= {WINDOW{1'b0}};
      window_mark_reg    <= {WINDOW{1'b0}};
      window_segment_reg <= {WINDOW{1'b0}};
    end else begin
      count_hot_reg      <= count_hot_next;
      count_above_reg    <= count_above_next;
      window_token_reg   <= window_token_next;
      window_mark_reg    <= window_mark_next;
      window_segment_reg <= window_segment_next;
    end
  end

  genvar window_index;
  generate
    for (window_index = 0; window_index < WINDOW; window_index = window_index + 1) begin : g_window
      always @(posedge clk) begin
        window_reg[window_index] <= window_next[window_index];
      end
    end
  endgenerate

  // Flow compare of every window item against the segment that the next
  // start would leave, registered with the window so that the cut only sees
  // one flop per place. It only counts at segment items.
  always @(posedge clk) begin
    window_left_reg <= window_left_next;
  end

  // Queue pointers and count, worked out for every possible cut ahead of
  // time so that only a one-hot select follows the scan. Ready leaves room
  // for the beat in the input register and one more, and is read off the
  // decoded count after the cut.
  wire [COUNT_W-1:0] count_pushed = count_reg + push_count;
  reg [COUNT_W-1:0] count_next;
  reg [QUEUE_LOG2-1:0] read_ptr_next;
  reg ready_next;

  always @(*) begin
    count_next    = {COUNT_W{1'b0}};
    read_ptr_next = {QUEUE_LOG2{1'b0}};
    for (position = 0; position <= WINDOW; position = position + 1) begin
      if (cut[position]) begin
        count_next    = count_next | (count_pushed - position[COUNT_W-1:0]);
        read_ptr_next = read_ptr_next | (read_ptr_reg + position[QUEUE_LOG2-1:0]);
      end
    end

    ready_next = 1'b1;
    for (arrival = 0; arrival <= BEAT_ITEMS; arrival = arrival + 1) begin
      if (accept_hot[arrival] && (arrival > DEPTH - BEAT_ITEMS ||
                                  count_above_next[DEPTH-BEAT_ITEMS-arrival])) begin
        ready_next = 1'b0;
      end
    end
  end

  // Segment start spacing. The scoring unit reads its two context slices one
  // cycle after a start reaches it, and stores the segment that the start
  // leaves three cycles after that read. A slice's write buffer holds two
  // stores and retires one only in a cycle without a read, and a lookup that
  // finds it full would stall a unit that cannot wait. We count the waiting
  // stores as if every start read and stored and both banks were one, and let
  // a start go only while the count is one or less, which allows five starts
  // in a row from empty. A slice forwards a store to a lookup only up to the
  // cycle after the lookup, so a start also waits when the start just before
  // it left a segment of the same flow.
  wire [1:0] backlog_stored = backlog_reg + {1'b0, segment_history_reg[1]};
  wire backlog_retires = backlog_reg != 2'd0 && !segment_taken;
  wire [1:0] backlog_next = backlog_stored - {1'b0, backlog_retires};

  // Credits after this cycle's returns, less the markers of the group cut.
  // Each candidate adds a small signed step to the register, so only the
  // select by the marker count follows the cut.
  localparam RETURN_W = `TJW_CREDIT_RETURN_W;
  localparam STEP_W = RETURN_W + 1;

  wire [STEP_W-1:0] step_none = {1'b0, credit_return};
  wire [STEP_W-1:0] step_one = {1'b0, credit_return} - {{(STEP_W - 1) {1'b0}}, 1'b1};
  wire [STEP_W-1:0] step_two = {1'b0, credit_return} - {{(STEP_W - 2) {1'b0}}, 2'd2};
  wire [`TJW_CREDIT_W-1:0] credit_none_spent = credit_reg +
                                               {{(`TJW_CREDIT_W - STEP_W) {1'b0}}, step_none};
  wire [`TJW_CREDIT_W-1:0] credit_one_spent = credit_reg +
                                              {{(`TJW_CREDIT_W - STEP_W) {step_one[STEP_W-1]}}, step_one};
  wire [`TJW_CREDIT_W-1:0] credit_two_spent = credit_reg +
                                              {{(`TJW_CREDIT_W - STEP_W) {step_two[STEP_W-1]}}, step_two};
  wire [`TJW_CREDIT_W-1:0] credit_next = (marks_taken == 2'd0) ? credit_none_spent :
                                         (marks_taken == 2'd1) ? credit_one_spent : credit_two_spent;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_hot_reg       <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      read_ptr_reg        <= {QUEUE_LOG2{1'b0}};
      count_reg           <= {COUNT_W{1'b0}};
      ready_reg           <= 1'b1;
      credit_reg          <= `TJW_CREDITS;
      segment_recent_reg  <= 1'b0;
      segment_history_reg <= 2'b00;
      backlog_reg         <= 2'd0;
      flow_reg            <= {FLOW_ID_WIDTH{1'b0}};
      ctx_reg             <= {CTX_W{1'b0}};
    end else begin
      write_hot_reg       <= write_hot_next;
      read_ptr_reg        <= read_ptr_next;
      count_reg           <= count_next;
      ready_reg           <= ready_next;
      credit_reg          <= credit_next;
      segment_recent_reg  <= segment_taken;
      segment_history_reg <= {segment_history_reg[0], segment_recent_reg};
      backlog_reg         <= backlog_next;
      flow_reg            <= switch ? candidate_flow : start_flow;
      ctx_reg             <= switch ? candidate_ctx : start_ctx;
    end
  end

  // Group output
  always @(posedge clk) begin
    if (!rst_n) begin
      m_grp_valid <= 1'b0;
      ev_slow     <= 1'b0;
      ev_tokens   <= 4'd0;
      ev_bigrams  <= 4'd0;
    end else begin
      m_grp_valid <= take != {COUNT_W{1'b0}};
      ev_slow     <= held;
      ev_tokens   <= plain_taken;
      ev_bigrams  <= bigrams_taken;
    end
  end

  always @(posedge clk) begin
    m_grp_lane_valid  <= lane_valid;
    m_grp_lane        <= lane;
    m_grp_mark_valid  <= mark_valid;
    m_grp_mark        <= mark;
    m_grp_start       <= start;
    m_grp_flow        <= start_flow;
    m_grp_ctx         <= start_ctx;
    m_grp_init        <= init;
    m_grp_conn        <= conn;
    m_grp_switch      <= switch;
    m_grp_switch_pos  <= switch_pos;
    m_grp_switch_flow <= switch_flow;
    m_grp_switch_ctx  <= switch_ctx;
    m_grp_switch_init <= switch_init;
    m_grp_switch_conn <= switch_conn;
  end

endmodule
