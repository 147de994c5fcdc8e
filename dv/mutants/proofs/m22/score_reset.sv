// The scoring unit with the fault, from any state through a reset: the
// accumulator is never read while no segment is open
`include "tjw_defs.vh"

module score_reset #(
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

  // Every flow runs on its own context and starts its connection with init
  wire [`TJW_CTX_W(FLOW_ID_WIDTH)-1:0] s_hit_ctx = {1'b0, s_hit_flow};
  wire [`TJW_CTX_W(FLOW_ID_WIDTH)-1:0] s_hit_switch_ctx = {1'b0, s_hit_switch_flow};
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

  // Lane group rules, as the scoring checker states them: one start or switch
  // a group, a first group after reset that starts a segment, no start right
  // after another to the flow that the other left, and starts only while the
  // store count is one or less
  wire group_start = s_hit_valid && s_hit_start;
  wire group_switch = s_hit_valid && s_hit_switch;
  wire segment_start = group_start || group_switch;
  wire [FLOW_ID_WIDTH-1:0] entered_flow = s_hit_start ? s_hit_flow : s_hit_switch_flow;
  reg start_before;
  reg in_segment;
  reg [FLOW_ID_WIDTH-1:0] open_flow;
  reg left_known;
  reg [FLOW_ID_WIDTH-1:0] left_flow;
  reg [1:0] start_history;
  reg [2:0] backlog;
  always @(posedge clk) begin
    if (!rst_n) begin
      start_before  <= 1'b0;
      in_segment    <= 1'b0;
      left_known    <= 1'b0;
      start_history <= 2'b00;
      backlog       <= 3'd0;
    end else begin
      start_before  <= segment_start;
      if (group_start) in_segment <= 1'b1;
      if (segment_start) left_known <= in_segment;
      start_history <= {start_history[0], start_before};
      backlog <= backlog + {2'd0, start_history[1]} - {2'd0, backlog != 3'd0 && !segment_start};
    end
    if (segment_start) begin
      open_flow <= entered_flow;
      left_flow <= s_hit_start ? open_flow : s_hit_flow;
    end
  end
  always @(*) begin
    assume (!(group_start && group_switch));
    if (!rst_n) assume (!s_hit_valid);
    if (s_hit_valid && !in_segment) assume (s_hit_start);
    if (segment_start) assume (backlog <= 3'd1);
    if (segment_start && start_before && left_known) assume (entered_flow != left_flow);
  end

  // While no segment is open, a stage 3 group makes no record and no
  // switch, and a start takes its base from the slice or from zero
  always @(posedge clk) begin
    if (started && rst_n && dut.valid3_reg && !dut.active_reg) begin
      if (dut.start3_reg) begin
        assert (dut.first_ctx3_reg || dut.first_zero3_reg);
      end else begin
        assert (dut.mark_valid3_reg == 0);
        assert (!dut.switch3_reg);
      end
    end
    if (started && rst_n && !dut.active_reg) begin
      assert (!dut.store_valid_reg);
    end
  end

  // An accumulator written while no segment is open is stale until a group
  // overwrites it without reading it. No group, record or store reads it.
  // A second marker behind a check in its own segment reads it through the
  // extra base.
  wire work_read = dut.valid3_reg && (!dut.first_ctx3_reg && !dut.first_zero3_reg ||
      dut.mark_valid3_reg[1] && !dut.extra_ctx3_reg && !dut.extra_zero3_reg);
  reg  stale_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      stale_reg <= 1'b0;
    end else if (dut.valid3_reg) begin
      stale_reg <= !dut.active_reg && !dut.start3_reg ||
          stale_reg && work_read && !dut.switch3_reg;
    end
  end

  always @(posedge clk) begin
    if (started && rst_n && stale_reg && dut.valid3_reg) begin
      assert (!(work_read && (dut.active_reg || dut.start3_reg)));
      assert (!(dut.active_reg && dut.start3_reg && !dut.switch3_reg));
    end
  end

endmodule
