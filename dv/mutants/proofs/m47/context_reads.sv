// The scoring unit from reset under the lane group rules, as the slices see it
`include "tjw_defs.vh"

module context_reads #(
    parameter FLOW_ID_WIDTH = 2,
    parameter LANES         = 2
) (
    input wire                                    clk,
    input wire                                    rst_n,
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
    input wire                                    cb_wr_valid,
    input wire                                    cb_wr_image,
    input wire [                             3:0] cb_wr_vector,
    input wire [                   `TJW_CB_W-1:0] cb_wr_data,
    input wire [               `TJW_SCORES_W-1:0] cfg_thresh,
    input wire [                `TJW_EARLY_W-1:0] cfg_early
);

  localparam SR_W = `TJW_SR_W(FLOW_ID_WIDTH);
  localparam FLOWS = 1 << FLOW_ID_WIDTH;
  localparam CTX_W = `TJW_CTX_W(FLOW_ID_WIDTH);
  localparam CONTEXTS = 1 << CTX_W;

  // Every flow runs on its own context and starts its connection with init
  wire [CTX_W-1:0] s_hit_ctx = {1'b0, s_hit_flow};
  wire [CTX_W-1:0] s_hit_switch_ctx = {1'b0, s_hit_switch_flow};
  wire s_hit_conn = s_hit_init;
  wire s_hit_switch_conn = s_hit_switch_init;

  wire [     1:0] sr_valid;
  wire [SR_W-1:0] sr0;
  wire [SR_W-1:0] sr1;

  tjw_score #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .LANES        (LANES)
  ) dut (
      .*,
      .m_sr_valid(sr_valid),
      .m_sr0     (sr0),
      .m_sr1     (sr1)
  );

  // Reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Lane group rules, as the scoring checker states them. A group without a
  // start also names the flow of its open segment, which the unit needs to
  // fold a switch to that flow into the segment.
  wire group_start = s_hit_valid && s_hit_start;
  wire group_switch = s_hit_valid && s_hit_switch;
  wire segment_start = group_start || group_switch;
  wire [FLOW_ID_WIDTH-1:0] entered_flow = s_hit_start ? s_hit_flow : s_hit_switch_flow;

  reg in_segment;
  reg [FLOWS-1:0] opened;
  reg [FLOW_ID_WIDTH-1:0] segment_flow;
  reg start_before;
  reg left_known;
  reg [FLOW_ID_WIDTH-1:0] left_flow;
  reg [1:0] start_history;
  reg [2:0] backlog;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_segment    <= 1'b0;
      opened        <= 0;
      start_before  <= 1'b0;
      left_known    <= 1'b0;
      start_history <= 2'b00;
      backlog       <= 3'd0;
    end else begin
      if (segment_start) in_segment <= 1'b1;
      if (group_start) opened[s_hit_flow] <= 1'b1;
      if (group_switch) opened[s_hit_switch_flow] <= 1'b1;
      start_before  <= segment_start;
      if (segment_start) left_known <= in_segment;
      start_history <= {start_history[0], start_before};
      backlog <= backlog + {2'd0, start_history[1]} - {2'd0, backlog != 3'd0 && !segment_start};
    end
    if (segment_start) begin
      segment_flow <= entered_flow;
      left_flow    <= segment_flow;
    end
  end

  always @(*) begin
    assume (!(group_start && group_switch));
    if (group_start) assume (s_hit_init || opened[s_hit_flow]);
    if (group_switch) assume (s_hit_switch_init || opened[s_hit_switch_flow]);
    if (!rst_n) assume (!s_hit_valid);
    if (s_hit_valid && !in_segment) assume (s_hit_start);
    if (s_hit_valid && !s_hit_start && in_segment) assume (s_hit_flow == segment_flow);
    if (segment_start) assume (backlog <= 3'd1);
    if (segment_start && start_before && left_known) assume (entered_flow != left_flow);
  end

  // What the slices see. They are held in reset with the unit, so a store
  // counts only while rst_n is high, and the first of those is the store that
  // the fault adds.
  wire store = rst_n && dut.store_valid_reg;
  wire lookup = rst_n && dut.lookup1_reg;
  wire number_lookup = rst_n && dut.number_lookup1_reg;

  // Stores each write buffer may hold, the extra store included. The count
  // takes every store and loses one in each cycle without a lookup.
  reg [2:0] held;
  reg [2:0] number_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      held        <= 3'd0;
      number_held <= 3'd0;
    end else begin
      held        <= held + {2'd0, store} - {2'd0, held != 3'd0 && !lookup};
      number_held <= number_held + {2'd0, store} - {2'd0, number_held != 3'd0 && !number_lookup};
    end
  end

  // Keys stored since reset, and the key whose result the slice returns
  reg reset_before;
  reg [CONTEXTS-1:0] stored;
  reg [FLOWS-1:0] numbered;
  reg lookup_before;
  reg [CTX_W-1:0] lookup_ctx_before;
  reg number_lookup_before;
  reg [FLOW_ID_WIDTH-1:0] number_flow_before;
  reg returned;
  reg [CTX_W-1:0] returned_ctx;
  reg number_returned;
  reg [FLOW_ID_WIDTH-1:0] returned_flow;

  always @(posedge clk) begin
    reset_before <= !rst_n;
    if (!rst_n) begin
      stored   <= 0;
      numbered <= 0;
    end else if (store && !reset_before) begin
      stored[dut.store_ctx_reg]           <= 1'b1;
      numbered[dut.number_store_flow_reg] <= 1'b1;
    end
    lookup_before        <= lookup;
    lookup_ctx_before    <= dut.lookup_ctx1_reg;
    number_lookup_before <= number_lookup;
    number_flow_before   <= dut.number_flow1_reg;
    returned             <= lookup_before;
    returned_ctx         <= lookup_ctx_before;
    number_returned      <= number_lookup_before;
    returned_flow        <= number_flow_before;
  end

  // Slice inputs
  always @(posedge clk) begin
    if (started && rst_n) begin
      assert (held <= 3'd2);
      assert (number_held <= 3'd2);
      if (lookup) assert (held <= 3'd1 && dut.lookup_ready);
      if (number_lookup) assert (number_held <= 3'd1 && dut.number_lookup_ready);
    end
    if (started && rst_n && reset_before) begin
      assert (!lookup && !number_lookup);
    end
  end

  // Every state stage 3 takes from a slice is the result of its own lookup,
  // of a key stored no later than the slice returned it
  wire [CTX_W-1:0] extra_ctx = dut.after_switch3_reg[1] ? dut.switch_ctx3_reg : dut.ctx3_reg;

  always @(posedge clk) begin
    if (started && rst_n && dut.valid3_reg) begin
      if (dut.first_ctx3_reg) begin
        assert (returned && returned_ctx == dut.ctx3_reg && stored[dut.ctx3_reg]);
      end
      if (dut.switch3_reg && !dut.switch_init3_reg) begin
        assert (returned && returned_ctx == dut.switch_ctx3_reg && stored[dut.switch_ctx3_reg]);
      end
      if (dut.mark_valid3_reg[1] && dut.extra_ctx3_reg) begin
        assert (returned && returned_ctx == extra_ctx && stored[extra_ctx]);
      end
      if (dut.number_first_slice3_reg) begin
        assert (number_returned && returned_flow == dut.flow3_reg && numbered[dut.flow3_reg]);
      end
      if (dut.switch3_reg && !dut.number_second_zero3_reg && !dut.number_second_same3_reg) begin
        assert (number_returned && returned_flow == dut.switch_flow3_reg &&
                numbered[dut.switch_flow3_reg]);
      end
    end
  end

endmodule
