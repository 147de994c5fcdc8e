// Lane scheduler. Each record beat is flattened into an item queue (segment
// start, tokens and markers in stream order), and every cycle the head of the
// queue is cut into one lane group: up to LANES tokens, two markers and one
// segment start. Segment starts are kept two cycles apart and markers are
// paid for with credits, one per score record the decision unit can hold.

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
    input  wire                                                  s_rec_first,
    // Segment ends show as the next segment start, and close needs no lookup
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                                  s_rec_last,
    input  wire                                                  s_rec_init,
    input  wire                                                  s_rec_close,
    /* verilator lint_on UNUSEDSIGNAL */

    output reg                                        m_grp_valid,
    output reg [                           LANES-1:0] m_grp_lane_valid,
    output reg [LANES*`TJW_TR_W(DICT_ADDR_WIDTH)-1:0] m_grp_lane,
    output reg [              `TJW_GROUP_MARKERS-1:0] m_grp_mark_valid,
    output reg [    `TJW_GROUP_MARKERS*`TJW_MK_W-1:0] m_grp_mark,
    output reg                                        m_grp_start,
    output reg [                   FLOW_ID_WIDTH-1:0] m_grp_flow,
    output reg                                        m_grp_init,
    output reg                                        m_grp_switch,
    output reg [                 `TJW_LANE_POS_W-1:0] m_grp_switch_pos,
    output reg [                   FLOW_ID_WIDTH-1:0] m_grp_switch_flow,
    output reg                                        m_grp_switch_init,

    input wire credit_return,

    output reg       ev_slow,
    output reg [3:0] ev_tokens
);

  localparam ENDS = `TJW_TOKEN_ENDS;
  localparam TR_W = `TJW_TR_W(DICT_ADDR_WIDTH);
  localparam DEPTH = 1 << QUEUE_LOG2;
  localparam COUNT_W = QUEUE_LOG2 + 1;
  localparam BEAT_ITEMS = 1 + ENDS + `TJW_MARKERS;
  localparam WINDOW = LANES + `TJW_GROUP_MARKERS + 1;
  localparam [31:0] LANES_WIDE = LANES;
  localparam [3:0] LANES_FULL = LANES_WIDE[3:0];

  // Item kinds and payload
  localparam KIND_TOKEN = 2'd0;
  localparam KIND_MARK = 2'd1;
  localparam KIND_SEGMENT = 2'd2;
  localparam PAYLOAD_W = (TR_W > `TJW_MK_W) ? TR_W : `TJW_MK_W;
  localparam ITEM_W = PAYLOAD_W + 2;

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
    beat_item[0] = {KIND_SEGMENT, {(PAYLOAD_W - FLOW_ID_WIDTH - 1) {1'b0}}, s_rec_init, s_rec_flow};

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

  // Item queue
  reg [ITEM_W-1:0] queue_reg[0:DEPTH-1];
  reg [QUEUE_LOG2-1:0] write_ptr_reg;
  reg [QUEUE_LOG2-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg ready_reg;

  // Ready leaves reset high and is masked during reset, so a beat can be
  // taken in the first cycle after reset.
  assign s_rec_ready = ready_reg && rst_n;

  wire push = s_rec_valid && s_rec_ready;
  wire [COUNT_W-1:0] push_count = push ? {{(COUNT_W - 5) {1'b0}}, beat_count} : {COUNT_W{1'b0}};

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [QUEUE_LOG2-1:0] ENTRY = entry;
      wire [QUEUE_LOG2-1:0] offset = ENTRY - write_ptr_reg;
      integer item;

      always @(posedge clk) begin
        for (item = 0; item < BEAT_ITEMS; item = item + 1) begin
          if (offset == item[QUEUE_LOG2-1:0] && item[COUNT_W-1:0] < push_count) begin
            queue_reg[entry] <= beat_item[item];
          end
        end
      end
    end
  endgenerate

  // Group selection over the queue head
  reg [`TJW_CREDIT_W-1:0] credit_reg;
  reg segment_recent_reg;
  reg [FLOW_ID_WIDTH-1:0] flow_reg;

  reg [ITEM_W-1:0] window_item[0:WINDOW-1];
  reg [WINDOW-1:0] is_token;
  reg [WINDOW-1:0] is_mark;
  reg [WINDOW-1:0] is_segment;
  reg [3:0] tokens_before[0:WINDOW];
  reg [3:0] marks_before[0:WINDOW];
  reg [WINDOW-1:0] segment_before;
  reg [WINDOW-1:0] switch_before;
  reg [WINDOW-1:0] blocked;
  reg [WINDOW-1:0] holds;
  reg [WINDOW-1:0] taken;
  reg [WINDOW:0] cut;
  reg [1:0] mark_limit;

  reg [COUNT_W-1:0] take;
  reg [3:0] lanes_taken;
  reg [1:0] marks_taken;
  reg segment_taken;
  reg held;
  reg [LANES-1:0] lane_valid;
  reg [LANES*TR_W-1:0] lane;
  reg [`TJW_GROUP_MARKERS-1:0] mark_valid;
  reg [`TJW_GROUP_MARKERS*`TJW_MK_W-1:0] mark;
  reg start;
  reg init;
  reg [FLOW_ID_WIDTH-1:0] start_flow;
  reg switch;
  reg [`TJW_LANE_POS_W-1:0] switch_pos;
  reg [FLOW_ID_WIDTH-1:0] switch_flow;
  reg switch_init;

  integer position;
  integer other;
  integer lane_index;

  // Window items and kinds
  always @(*) begin
    for (position = 0; position < WINDOW; position = position + 1) begin
      window_item[position] = queue_reg[read_ptr_reg+position[QUEUE_LOG2-1:0]];
      is_token[position] = position < count_reg && window_item[position][ITEM_W-1-:2] == KIND_TOKEN;
      is_mark[position] = position < count_reg && window_item[position][ITEM_W-1-:2] == KIND_MARK;
      is_segment[position] = position < count_reg && window_item[position][ITEM_W-1];
    end
  end

  // Every position is judged on the items ahead of it alone, so the group
  // is cut in a few levels of logic instead of a walk along the window.
  always @(*) begin
    mark_limit = (credit_reg >= 2) ? 2'd2 : credit_reg[1:0];
    for (position = 0; position <= WINDOW; position = position + 1) begin
      tokens_before[position] = 4'd0;
      marks_before[position]  = 4'd0;
      for (other = 0; other < WINDOW; other = other + 1) begin
        if (other < position) begin
          tokens_before[position] = tokens_before[position] + {3'd0, is_token[other]};
          marks_before[position]  = marks_before[position] + {3'd0, is_mark[other]};
        end
      end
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

      holds[position] = (is_token[position] && tokens_before[position] == LANES_FULL) ||
                        (is_segment[position] && (segment_before[position] || segment_recent_reg));
      blocked[position] = holds[position] || (position >= count_reg) ||
                          (is_mark[position] && marks_before[position] >= {2'd0, mark_limit});
    end

    held = 1'b0;
    for (position = 0; position < WINDOW; position = position + 1) begin
      taken[position] = !blocked[position] && (position == 0 || taken[position-1]);
      if (holds[position] && (position == 0 || taken[position-1])) begin
        held = 1'b1;
      end
    end

    // One-hot place where the group ends
    for (position = 0; position <= WINDOW; position = position + 1) begin
      cut[position] = (position == 0 || taken[position-1]) && (position == WINDOW || !taken[position]);
    end
  end

  // Group contents
  always @(*) begin
    take          = {COUNT_W{1'b0}};
    lanes_taken   = 4'd0;
    marks_taken   = 2'd0;
    segment_taken = 1'b0;
    lane_valid    = {LANES{1'b0}};
    lane          = {(LANES * TR_W) {1'b0}};
    mark_valid    = {`TJW_GROUP_MARKERS{1'b0}};
    mark          = {(`TJW_GROUP_MARKERS * `TJW_MK_W) {1'b0}};
    start         = taken[0] && is_segment[0];
    init          = start && window_item[0][FLOW_ID_WIDTH];
    start_flow    = start ? window_item[0][FLOW_ID_WIDTH-1:0] : flow_reg;
    switch        = 1'b0;
    switch_pos    = {`TJW_LANE_POS_W{1'b0}};
    switch_flow   = {FLOW_ID_WIDTH{1'b0}};
    switch_init   = 1'b0;

    for (position = 0; position <= WINDOW; position = position + 1) begin
      if (cut[position]) begin
        take        = take | position[COUNT_W-1:0];
        lanes_taken = lanes_taken | tokens_before[position];
        marks_taken = marks_taken | marks_before[position][1:0];
      end
    end

    for (position = 0; position < WINDOW; position = position + 1) begin
      if (taken[position] && is_token[position]) begin
        for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
          if (tokens_before[position] == lane_index[3:0]) begin
            lane_valid[lane_index] = 1'b1;
            lane[lane_index*TR_W+:TR_W] = window_item[position][TR_W-1:0];
          end
        end
      end
      if (taken[position] && is_mark[position]) begin
        if (marks_before[position] == 4'd0) begin
          mark_valid[0] = 1'b1;
          mark[0+:`TJW_MK_W] = {
            window_item[position][`TJW_MK_W-1:MARK_TAG_W],
            switch_before[position],
            1'b0,
            tokens_before[position]
          };
        end else begin
          mark_valid[1] = 1'b1;
          mark[`TJW_MK_W+:`TJW_MK_W] = {
            window_item[position][`TJW_MK_W-1:MARK_TAG_W],
            switch_before[position],
            1'b0,
            tokens_before[position]
          };
        end
      end
      if (taken[position] && is_segment[position]) begin
        segment_taken = 1'b1;
        if (position > 0) begin
          switch      = 1'b1;
          switch_pos  = tokens_before[position];
          switch_init = window_item[position][FLOW_ID_WIDTH];
          switch_flow = window_item[position][FLOW_ID_WIDTH-1:0];
        end
      end
    end
  end

  // Queue pointers, credits and ready, worked out for every possible cut
  // ahead of time so that only a one-hot select follows the scan
  wire [COUNT_W-1:0] count_pushed = count_reg + push_count;
  reg [COUNT_W-1:0] count_next;
  reg [QUEUE_LOG2-1:0] read_ptr_next;
  reg ready_next;

  always @(*) begin
    count_next    = {COUNT_W{1'b0}};
    read_ptr_next = {QUEUE_LOG2{1'b0}};
    ready_next    = 1'b0;
    for (position = 0; position <= WINDOW; position = position + 1) begin
      if (cut[position]) begin
        count_next    = count_next | (count_pushed - position[COUNT_W-1:0]);
        read_ptr_next = read_ptr_next | (read_ptr_reg + position[QUEUE_LOG2-1:0]);
        ready_next    = ready_next | (count_pushed - position[COUNT_W-1:0] <= DEPTH - BEAT_ITEMS);
      end
    end
  end

  wire [`TJW_CREDIT_W-1:0] credit_returned = credit_reg +
                                             {{(`TJW_CREDIT_W - 1) {1'b0}}, credit_return};
  wire [`TJW_CREDIT_W-1:0] credit_next = credit_returned - {{(`TJW_CREDIT_W - 2) {1'b0}}, marks_taken};

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg      <= {QUEUE_LOG2{1'b0}};
      read_ptr_reg       <= {QUEUE_LOG2{1'b0}};
      count_reg          <= {COUNT_W{1'b0}};
      ready_reg          <= 1'b1;
      credit_reg         <= `TJW_CREDITS;
      segment_recent_reg <= 1'b0;
      flow_reg           <= {FLOW_ID_WIDTH{1'b0}};
    end else begin
      write_ptr_reg      <= write_ptr_reg + push_count[QUEUE_LOG2-1:0];
      read_ptr_reg       <= read_ptr_next;
      count_reg          <= count_next;
      ready_reg          <= ready_next;
      credit_reg         <= credit_next;
      segment_recent_reg <= segment_taken;
      flow_reg           <= switch ? switch_flow : start_flow;
    end
  end

  // Group output
  always @(posedge clk) begin
    if (!rst_n) begin
      m_grp_valid <= 1'b0;
      ev_slow     <= 1'b0;
      ev_tokens   <= 4'd0;
    end else begin
      m_grp_valid <= take != {COUNT_W{1'b0}};
      ev_slow     <= held;
      ev_tokens   <= lanes_taken;
    end
  end

  always @(posedge clk) begin
    m_grp_lane_valid  <= lane_valid;
    m_grp_lane        <= lane;
    m_grp_mark_valid  <= mark_valid;
    m_grp_mark        <= mark;
    m_grp_start       <= start;
    m_grp_flow        <= start_flow;
    m_grp_init        <= init;
    m_grp_switch      <= switch;
    m_grp_switch_pos  <= switch_pos;
    m_grp_switch_flow <= switch_flow;
    m_grp_switch_init <= switch_init;
  end

endmodule
