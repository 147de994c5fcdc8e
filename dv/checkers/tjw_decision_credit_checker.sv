// Credit conservation across the lane scheduler, lookup, scoring and decision units

`include "tjw_defs.vh"

module tjw_decision_credit_checker #(
    parameter PTR_W = 7
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            grp_valid,
    input logic [  `TJW_GROUP_MARKERS-1:0] grp_mark_valid,
    input logic [                     1:0] sr_valid,
    input logic [`TJW_CREDIT_RETURN_W-1:0] credit_return,
    input logic [       `TJW_CREDIT_W-1:0] credit_held,
    input logic [               PTR_W-1:0] write_ptr,
    input logic [               PTR_W-1:0] read_ptr
);

  // Markers issued and not yet arrived as score records
  logic [7:0] in_flight_reg;

  wire  [7:0] issued = grp_valid ? 8'(grp_mark_valid[0]) + 8'(grp_mark_valid[1]) : 8'd0;
  wire  [7:0] arrived = 8'(sr_valid[0]) + 8'(sr_valid[1]);
  wire  [7:0] used = 8'(PTR_W'(write_ptr - read_ptr));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= 8'd0;
    end else begin
      in_flight_reg <= in_flight_reg + issued - arrived;
    end
  end

  // Every credit is held by the lane scheduler, rides with a marker, waits
  // in the FIFO as a record or is on its way back
  a_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      8'(credit_held) + in_flight_reg + issued + used + 8'(credit_return) == 8'(`TJW_CREDITS))
  else
    $error(
        "credits: %0d held, %0d in flight, %0d in the FIFO, %0d returning",
        $sampled(
            credit_held
        ),
        $sampled(
            in_flight_reg + issued
        ),
        $sampled(
            used
        ),
        $sampled(
            credit_return
        )
    );

  c_three_returned :
  cover property (@(posedge clk) disable iff (!rst_n) credit_return == 2'd3);

  c_none_held :
  cover property (@(posedge clk) disable iff (!rst_n) credit_held == '0);

endmodule

bind tjw_waf tjw_decision_credit_checker #(
    .PTR_W($clog2(`TJW_CREDITS) + 1)
) u_decision_credit_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .grp_valid     (grp_valid),
    .grp_mark_valid(grp_mark_valid),
    .sr_valid      (sr_valid),
    .credit_return (credit_return),
    .credit_held   (u_lane_sched.credit_reg),
    .write_ptr     (u_decision.write_ptr_reg),
    .read_ptr      (u_decision.read_ptr_reg)
);
