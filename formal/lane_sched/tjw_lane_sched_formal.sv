// Proof harness for the lane scheduler at two lanes and four flows. A watched
// item, picked freely by the solver, must leave at its own place in the
// stream, with its payload and the flow of its segment.

`include "tjw_defs.vh"

module tjw_lane_sched_formal #(
    parameter FLOW_ID_WIDTH   = 2,
    parameter DICT_ADDR_WIDTH = 1,
    parameter LANES           = 2,
    parameter QUEUE_LOG2      = 5
) (
    input wire                                             clk,
    input wire                                             rst_n,
    input wire                                             s_rec_valid,
    input wire [                      `TJW_TOKEN_ENDS-1:0] s_rec_slot_valid,
    input wire [`TJW_TOKEN_ENDS*(3*DICT_ADDR_WIDTH+2)-1:0] s_rec_slot,
    input wire [                         `TJW_MARKERS-1:0] s_rec_mark_valid,
    input wire [               `TJW_MARKERS*`TJW_MK_W-1:0] s_rec_mark,
    input wire [                        FLOW_ID_WIDTH-1:0] s_rec_flow,
    input wire                                             s_rec_first,
    input wire                                             s_rec_last,
    input wire                                             s_rec_init,
    input wire                                             s_rec_close,
    input wire                                             credit_return
);

  localparam TR_W = 3 * DICT_ADDR_WIDTH + 2;
  localparam SLOTS = 4;
  localparam SEQ_W = 10;
  localparam PAYLOAD_W = 32;
  localparam KIND_SEGMENT = 2'd0;
  localparam KIND_TOKEN = 2'd1;
  localparam KIND_MARK = 2'd2;

  wire                                    s_rec_ready;
  wire                                    m_grp_valid;
  wire [                       LANES-1:0] m_grp_lane_valid;
  wire [                  LANES*TR_W-1:0] m_grp_lane;
  wire [          `TJW_GROUP_MARKERS-1:0] m_grp_mark_valid;
  wire [`TJW_GROUP_MARKERS*`TJW_MK_W-1:0] m_grp_mark;
  wire                                    m_grp_start;
  wire [               FLOW_ID_WIDTH-1:0] m_grp_flow;
  wire                                    m_grp_init;
  wire                                    m_grp_switch;
  wire [             `TJW_LANE_POS_W-1:0] m_grp_switch_pos;
  wire [               FLOW_ID_WIDTH-1:0] m_grp_switch_flow;
  wire                                    m_grp_switch_init;
  wire                                    ev_slow;
  wire [                             3:0] ev_tokens;

  tjw_lane_sched #(
      .FLOW_ID_WIDTH  (FLOW_ID_WIDTH),
      .DICT_ADDR_WIDTH(DICT_ADDR_WIDTH),
      .LANES          (LANES),
      .QUEUE_LOG2     (QUEUE_LOG2)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_rec_valid      (s_rec_valid),
      .s_rec_ready      (s_rec_ready),
      .s_rec_slot_valid (s_rec_slot_valid),
      .s_rec_slot       (s_rec_slot),
      .s_rec_mark_valid (s_rec_mark_valid),
      .s_rec_mark       (s_rec_mark),
      .s_rec_flow       (s_rec_flow),
      .s_rec_first      (s_rec_first),
      .s_rec_last       (s_rec_last),
      .s_rec_init       (s_rec_init),
      .s_rec_close      (s_rec_close),
      .m_grp_valid      (m_grp_valid),
      .m_grp_lane_valid (m_grp_lane_valid),
      .m_grp_lane       (m_grp_lane),
      .m_grp_mark_valid (m_grp_mark_valid),
      .m_grp_mark       (m_grp_mark),
      .m_grp_start      (m_grp_start),
      .m_grp_flow       (m_grp_flow),
      .m_grp_init       (m_grp_init),
      .m_grp_switch     (m_grp_switch),
      .m_grp_switch_pos (m_grp_switch_pos),
      .m_grp_switch_flow(m_grp_switch_flow),
      .m_grp_switch_init(m_grp_switch_init),
      .credit_return    (credit_return),
      .ev_slow          (ev_slow),
      .ev_tokens        (ev_tokens)
  );

  // Reset in the first cycle only
  reg start_reg = 1'b1;
  always @(posedge clk) begin
    start_reg <= 1'b0;
  end

  always @(*) begin
    assume (start_reg ? !rst_n : rst_n);
  end

  // Watched sequence number, free at the start and then constant
  reg [SEQ_W-1:0] watch_reg;
  always @(posedge clk) begin
    watch_reg <= watch_reg;
  end

  // Well-formed input beats
  wire push = s_rec_valid && s_rec_ready;
  reg segment_seen_reg;
  reg [FLOW_ID_WIDTH-1:0] in_flow_reg;
  integer marker;
  always @(*) begin
    if (s_rec_valid) begin
      assume ((s_rec_mark_valid & (s_rec_mark_valid + 1'b1)) == 0);
      // Solver time: tokens in slots 0 to SLOTS - 1 and at most two markers
      assume ((s_rec_slot_valid >> SLOTS) == 0);
      assume (!s_rec_mark_valid[2]);
      assume (segment_seen_reg || s_rec_first);
      for (marker = 0; marker < `TJW_MARKERS; marker = marker + 1) begin
        if (s_rec_mark_valid[marker]) begin
          assume (s_rec_mark[marker*`TJW_MK_W+:`TJW_POS_W] <= SLOTS);
        end
        if (marker > 0 && s_rec_mark_valid[marker]) begin
          assume (s_rec_mark[marker*`TJW_MK_W+:`TJW_POS_W] >=
                  s_rec_mark[(marker-1)*`TJW_MK_W+:`TJW_POS_W]);
        end
      end
    end
  end

  // Items entering, in stream order
  wire [FLOW_ID_WIDTH-1:0] in_flow = s_rec_first ? s_rec_flow : in_flow_reg;
  reg [SEQ_W-1:0] in_count_reg;
  reg [SEQ_W-1:0] in_seq;
  reg in_hit;
  reg [1:0] in_kind;
  reg [PAYLOAD_W-1:0] in_payload;
  reg [FLOW_ID_WIDTH-1:0] in_item_flow;
  integer position;

  always @(*) begin
    in_seq = in_count_reg;
    in_hit = 1'b0;
    in_kind = KIND_SEGMENT;
    in_payload = 0;
    in_item_flow = 0;
    if (s_rec_first) begin
      if (in_seq == watch_reg) begin
        in_hit = 1'b1;
        in_kind = KIND_SEGMENT;
        in_payload = {31'd0, s_rec_init};
        in_item_flow = s_rec_flow;
      end
      in_seq = in_seq + 1'b1;
    end
    for (position = 0; position <= `TJW_TOKEN_ENDS; position = position + 1) begin
      for (marker = 0; marker < `TJW_MARKERS; marker = marker + 1) begin
        if (s_rec_mark_valid[marker] && s_rec_mark[marker*`TJW_MK_W+:`TJW_POS_W] == position) begin
          if (in_seq == watch_reg) begin
            in_hit = 1'b1;
            in_kind = KIND_MARK;
            in_payload = {6'd0, s_rec_mark[marker*`TJW_MK_W+6+:26]};
            in_item_flow = in_flow;
          end
          in_seq = in_seq + 1'b1;
        end
      end
      if (position < `TJW_TOKEN_ENDS && s_rec_slot_valid[position]) begin
        if (in_seq == watch_reg) begin
          in_hit = 1'b1;
          in_kind = KIND_TOKEN;
          in_payload = {{(PAYLOAD_W - TR_W) {1'b0}}, s_rec_slot[position*TR_W+:TR_W]};
          in_item_flow = in_flow;
        end
        in_seq = in_seq + 1'b1;
      end
    end
  end

  reg watched_in_reg;
  reg [1:0] watched_kind_reg;
  reg [PAYLOAD_W-1:0] watched_payload_reg;
  reg [FLOW_ID_WIDTH-1:0] watched_flow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_count_reg     <= 0;
      segment_seen_reg <= 1'b0;
      watched_in_reg   <= 1'b0;
    end else if (push) begin
      in_count_reg     <= in_seq;
      segment_seen_reg <= 1'b1;
      in_flow_reg      <= in_flow;
      if (in_hit) begin
        watched_in_reg      <= 1'b1;
        watched_kind_reg    <= in_kind;
        watched_payload_reg <= in_payload;
        watched_flow_reg    <= in_item_flow;
      end
    end
  end

  // Items leaving, rebuilt from each group in stream order
  reg [SEQ_W-1:0] out_count_reg;
  reg [FLOW_ID_WIDTH-1:0] out_flow_reg;
  reg [SEQ_W-1:0] out_seq;
  reg out_hit;
  reg [1:0] out_kind;
  reg [PAYLOAD_W-1:0] out_payload;
  reg [FLOW_ID_WIDTH-1:0] out_item_flow;
  reg [FLOW_ID_WIDTH-1:0] out_flow;
  integer lane;

  always @(*) begin
    out_seq = out_count_reg;
    out_hit = 1'b0;
    out_kind = KIND_SEGMENT;
    out_payload = 0;
    out_item_flow = 0;
    out_flow = out_flow_reg;
    if (m_grp_valid) begin
      if (m_grp_start) begin
        out_flow = m_grp_flow;
        if (out_seq == watch_reg) begin
          out_hit = 1'b1;
          out_kind = KIND_SEGMENT;
          out_payload = {31'd0, m_grp_init};
          out_item_flow = m_grp_flow;
        end
        out_seq = out_seq + 1'b1;
      end
      for (lane = 0; lane <= LANES; lane = lane + 1) begin
        for (marker = 0; marker < `TJW_GROUP_MARKERS; marker = marker + 1) begin
          if (m_grp_mark_valid[marker] && m_grp_mark[marker*`TJW_MK_W+:4] == lane &&
              !m_grp_mark[marker*`TJW_MK_W+`TJW_MK_AFTER_SWITCH]) begin
            if (out_seq == watch_reg) begin
              out_hit = 1'b1;
              out_kind = KIND_MARK;
              out_payload = {6'd0, m_grp_mark[marker*`TJW_MK_W+6+:26]};
              out_item_flow = out_flow;
            end
            out_seq = out_seq + 1'b1;
          end
        end
        if (m_grp_switch && m_grp_switch_pos == lane) begin
          out_flow = m_grp_switch_flow;
          if (out_seq == watch_reg) begin
            out_hit = 1'b1;
            out_kind = KIND_SEGMENT;
            out_payload = {31'd0, m_grp_switch_init};
            out_item_flow = m_grp_switch_flow;
          end
          out_seq = out_seq + 1'b1;
        end
        for (marker = 0; marker < `TJW_GROUP_MARKERS; marker = marker + 1) begin
          if (m_grp_mark_valid[marker] && m_grp_mark[marker*`TJW_MK_W+:4] == lane &&
              m_grp_mark[marker*`TJW_MK_W+`TJW_MK_AFTER_SWITCH]) begin
            if (out_seq == watch_reg) begin
              out_hit = 1'b1;
              out_kind = KIND_MARK;
              out_payload = {6'd0, m_grp_mark[marker*`TJW_MK_W+6+:26]};
              out_item_flow = out_flow;
            end
            out_seq = out_seq + 1'b1;
          end
        end
        if (lane < LANES && m_grp_lane_valid[lane]) begin
          if (out_seq == watch_reg) begin
            out_hit = 1'b1;
            out_kind = KIND_TOKEN;
            out_payload = {{(PAYLOAD_W - TR_W) {1'b0}}, m_grp_lane[lane*TR_W+:TR_W]};
            out_item_flow = out_flow;
          end
          out_seq = out_seq + 1'b1;
        end
      end
    end
  end

  // Credits and spacing seen at the port
  reg [7:0] outstanding_reg;
  reg [3:0] idle_reg;
  reg segment_reg;
  wire group_segment = m_grp_valid && (m_grp_start || m_grp_switch);
  wire [1:0] group_marks = {1'b0, m_grp_valid && m_grp_mark_valid[0]} +
                           {1'b0, m_grp_valid && m_grp_mark_valid[1]};

  always @(*) begin
    assume (!credit_return || outstanding_reg != 0);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_count_reg   <= 0;
      outstanding_reg <= 0;
      segment_reg     <= 1'b0;
      idle_reg        <= 0;
    end else begin
      if (in_count_reg != out_count_reg && !m_grp_valid &&
          outstanding_reg <= `TJW_CREDITS - `TJW_GROUP_MARKERS) begin
        idle_reg <= idle_reg + 1'b1;
      end else begin
        idle_reg <= 0;
      end
      out_count_reg   <= out_seq;
      out_flow_reg    <= out_flow;
      outstanding_reg <= outstanding_reg + group_marks - credit_return;
      segment_reg     <= group_segment;
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n && !start_reg) begin
      // Nothing is created, and every item leaves at its own place
      assert (out_count_reg <= in_count_reg);
      if (out_hit) begin
        assert (watched_in_reg);
        assert (out_kind == watched_kind_reg);
        assert (out_payload == watched_payload_reg);
        assert (out_item_flow == watched_flow_reg);
      end
      // A group that does not start a segment continues the current one
      if (m_grp_valid && !m_grp_start) begin
        assert (m_grp_flow == out_flow_reg);
      end
      // Segment starts two cycles apart
      assert (!(segment_reg && group_segment));
      // Credits never go negative
      assert (outstanding_reg <= `TJW_CREDITS);
      // Waiting items leave within two cycles while two credits are free
      assert (idle_reg <= 2);
    end
  end

endmodule
