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

  reg [ITEM_W-1:0] head_item;
  reg [COUNT_W-1:0] take;
  reg [3:0] lanes_taken;
  reg [1:0] marks_taken;
  reg segment_taken;
  reg stop;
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
  integer lane_index;
  always @(*) begin
    take          = {COUNT_W{1'b0}};
    lanes_taken   = 4'd0;
    marks_taken   = 2'd0;
    segment_taken = 1'b0;
    stop          = 1'b0;
    held          = 1'b0;
    lane_valid    = {LANES{1'b0}};
    lane          = {(LANES * TR_W) {1'b0}};
    mark_valid    = {`TJW_GROUP_MARKERS{1'b0}};
    mark          = {(`TJW_GROUP_MARKERS * `TJW_MK_W) {1'b0}};
    start         = 1'b0;
    init          = 1'b0;
    start_flow    = flow_reg;
    switch        = 1'b0;
    switch_pos    = {`TJW_LANE_POS_W{1'b0}};
    switch_flow   = {FLOW_ID_WIDTH{1'b0}};
    switch_init   = 1'b0;

    for (position = 0; position < WINDOW; position = position + 1) begin
      head_item = queue_reg[read_ptr_reg+position[QUEUE_LOG2-1:0]];
      if (position >= count_reg) begin
        stop = 1'b1;
      end
      if (!stop) begin
        case (head_item[ITEM_W-1-:2])
          KIND_TOKEN: begin
            if (lanes_taken == LANES_FULL) begin
              stop = 1'b1;
              held = 1'b1;
            end else begin
              for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
                if (lane_index[3:0] == lanes_taken) begin
                  lane_valid[lane_index] = 1'b1;
                  lane[lane_index*TR_W+:TR_W] = head_item[TR_W-1:0];
                end
              end
              lanes_taken = lanes_taken + 4'd1;
              take = take + 1'b1;
            end
          end
          KIND_MARK: begin
            if (marks_taken == `TJW_GROUP_MARKERS || {5'd0, marks_taken} >= credit_reg) begin
              stop = 1'b1;
            end else begin
              if (marks_taken == 2'd0) begin
                mark_valid[0] = 1'b1;
                mark[0+:`TJW_MK_W] = {head_item[`TJW_MK_W-1:MARK_TAG_W], switch, 1'b0, lanes_taken};
              end else begin
                mark_valid[1] = 1'b1;
                mark[`TJW_MK_W+:`TJW_MK_W] = {
                  head_item[`TJW_MK_W-1:MARK_TAG_W], switch, 1'b0, lanes_taken
                };
              end
              marks_taken = marks_taken + 2'd1;
              take = take + 1'b1;
            end
          end
          default: begin
            if (segment_taken || segment_recent_reg) begin
              stop = 1'b1;
              held = 1'b1;
            end else if (position == 0) begin
              start = 1'b1;
              init = head_item[FLOW_ID_WIDTH];
              start_flow = head_item[FLOW_ID_WIDTH-1:0];
              segment_taken = 1'b1;
              take = take + 1'b1;
            end else begin
              switch = 1'b1;
              switch_pos = lanes_taken;
              switch_init = head_item[FLOW_ID_WIDTH];
              switch_flow = head_item[FLOW_ID_WIDTH-1:0];
              segment_taken = 1'b1;
              take = take + 1'b1;
            end
          end
        endcase
      end
    end
  end

  // Queue pointers, credits and ready
  wire [COUNT_W-1:0] count_next = count_reg + push_count - take;
  wire [`TJW_CREDIT_W-1:0] credit_next = credit_reg - {5'd0, marks_taken} +
                                         {{(`TJW_CREDIT_W - 1) {1'b0}}, credit_return};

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
      read_ptr_reg       <= read_ptr_reg + take[QUEUE_LOG2-1:0];
      count_reg          <= count_next;
      ready_reg          <= count_next <= DEPTH - BEAT_ITEMS;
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
