// Verdict order and credit proof harness for tjw_decision at four flows and a four-record FIFO

`include "tjw_defs.vh"

module tjw_decision_proof (
    input wire clk,
    input wire rst_n,
    input wire [1:0] offer,
    input wire [`TJW_SR_W(2)-1:0] record0,
    input wire [`TJW_SR_W(2)-1:0] record1,
    input wire tready,
    input wire pick,
    input wire pick_slot
);

  localparam FLOW_ID_WIDTH = 2;
  localparam DEPTH = 4;
  localparam SR_W = `TJW_SR_W(FLOW_ID_WIDTH);
  localparam PROGRESS_LIMIT = 8;

  // The two output buffer entries, the first of them the verdict stage
  localparam PATH = 2;

  // Reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Upstream with credits, as the lane scheduler spends them
  reg [2:0] credits;
  wire [1:0] count = {1'b0, offer} > {1'b0, credits} ? credits[1:0] : offer;
  wire [1:0] valid = count == 2'd0 ? 2'b00 : count == 2'd1 ? 2'b01 : 2'b11;
  wire [1:0] credit_return;

  // Records that send a verdict; skipped ones may come in any mix
  wire skip0 = record0[`TJW_SR_SKIP(FLOW_ID_WIDTH)];
  wire skip1 = record1[`TJW_SR_SKIP(FLOW_ID_WIDTH)];
  wire [1:0] verdicts = valid & ~{skip1, skip0};
  wire [1:0] verdict_count = {1'b0, verdicts[0]} + {1'b0, verdicts[1]};

  always @(*) begin
    assume (offer != 2'd3);
  end

  // One verdict record, picked freely, is marked by bit 0 of its request
  // number and every other record has it clear. It must leave exactly when
  // the verdict records that entered before it have left. As the pick is
  // free, this holds for every record, so verdicts leave once each and in
  // order, and no skipped record ever leaves.
  reg [1:0] picked_reg;
  reg [3:0] ahead_reg;
  reg [3:0] held_reg;

  localparam WAITING = 2'd0;
  localparam INSIDE = 2'd1;
  localparam LEFT = 2'd2;

  wire pick_first = pick && picked_reg == WAITING && !pick_slot && verdicts[0];
  wire pick_second = pick && picked_reg == WAITING && pick_slot && verdicts[1];
  wire pick_now = pick_first || pick_second;

  function [SR_W-1:0] mark;
    input [SR_W-1:0] record;
    input marked;
    begin
      mark = record;
      mark[`TJW_SR_REQNUM(FLOW_ID_WIDTH)] = {record[FLOW_ID_WIDTH+15:FLOW_ID_WIDTH+1], marked};
    end
  endfunction

  wire tvalid;
  wire [`TJW_VERDICT_W-1:0] tdata;
  wire fire = tvalid && tready;
  wire [15:0] reqnum_out = tdata[`TJW_VD_REQNUM];
  wire marked_out = reqnum_out[0];

  tjw_decision #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .FIFO_DEPTH   (DEPTH)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_sr_valid           (valid),
      .s_sr0                (mark(record0, pick_first)),
      .s_sr1                (mark(record1, pick_second)),
      .m_axis_verdict_tvalid(tvalid),
      .m_axis_verdict_tready(tready),
      .m_axis_verdict_tdata (tdata),
      .credit_return        (credit_return),
      .img_release          (),
      .img_release_image    (),
      .ev_verdict           (),
      .ev_verdict_class     (),
      .ev_verdict_attack    (),
      .ev_verdict_flags     (),
      .ev_verdict_vh        (),
      .ev_early_ended       ()
  );

  wire [2:0] fifo_used = dut.write_ptr_reg - dut.read_ptr_reg;

  // Progress: with tready high, something held leaves within the limit
  reg [3:0] stalled_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      credits     <= DEPTH;
      picked_reg  <= WAITING;
      ahead_reg   <= 4'd0;
      held_reg    <= 4'd0;
      stalled_reg <= 4'd0;
    end else begin
      credits  <= credits - {1'b0, count} + {1'b0, credit_return};
      held_reg <= held_reg + {2'b0, verdict_count} - {3'b0, fire};
      if (pick_now) begin
        picked_reg <= INSIDE;
        ahead_reg  <= held_reg - {3'b0, fire} + {3'b0, pick_second && verdicts[0]};
      end else if (picked_reg == INSIDE && fire) begin
        if (ahead_reg == 4'd0) begin
          picked_reg <= LEFT;
        end else begin
          ahead_reg <= ahead_reg - 4'd1;
        end
      end
      stalled_reg <= (tready && held_reg != 4'd0 && !fire) ? stalled_reg + 4'd1 : 4'd0;
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      // The marked record leaves at its place, and nothing else is marked
      if (fire) begin
        assert (held_reg != 4'd0);
        assert (marked_out == (picked_reg == INSIDE && ahead_reg == 4'd0));
      end

      // Nothing beyond the credits and the verdict path is ever held
      assert (held_reg <= DEPTH + PATH);
      assert (credits <= DEPTH);

      // Every credit not held upstream sits in the FIFO or is on its way back
      assert ({1'b0, credits} + {1'b0, fifo_used} + {2'b0, credit_return} == DEPTH);
      assert (stalled_reg < PROGRESS_LIMIT);
      if (held_reg == 4'd0) begin
        assert (!tvalid);
      end
    end
  end

  // Reach a full FIFO with the marked record behind it
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (picked_reg == LEFT && held_reg == DEPTH + PATH);

      // A record falls through while the second of its pair is written
      cover (dut.fall_through && verdicts == 2'b11);

      // A verdict falls through behind a skipped record, and three credits
      // come back in one cycle
      cover (dut.fall_through && valid == 2'b11 && verdicts == 2'b10);
      cover (credit_return == 2'd3);

      // Two skipped ends and a verdict release their images in one cycle
      cover (dut.img_release == 3'b111);
    end
  end

endmodule
