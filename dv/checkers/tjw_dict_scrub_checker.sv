// Assertions and cover points on the scrubber's slots, holds and visits

`include "tjw_defs.vh"

module tjw_dict_scrub_checker #(
    parameter LANES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                             pending,
    input logic                             slot_take,
    input logic                             scrub_hold,
    input logic [`TJW_SCRUB_INTERVAL_W-1:0] cfg_scrub_interval,

    input logic               first_result,
    input logic               check_result,
    input logic [3*LANES-1:0] repair,
    input logic [3*LANES-1:0] persist,
    input logic [        2:0] lost,
    input logic               dropped,
    input logic               wait_drop,
    input logic [3*LANES-1:0] not_clean,
    input logic               skip,
    input logic               ev_scrub_pass
);

  localparam FORCE_WINDOW = `TJW_SCRUB_FORCE_AFTER + 1;

  // A due scrubber gets its slot within 65 cycles
  a_slot_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) not ((pending && !slot_take) [* FORCE_WINDOW]))
  else $error("due scrubber waited %0d cycles without a slot", FORCE_WINDOW);

  // Hold cycles at least one interval apart
  logic [`TJW_SCRUB_INTERVAL_W:0] since_hold;
  logic [`TJW_SCRUB_INTERVAL_W:0] interval;
  logic seen_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_hold <= '0;
      interval   <= 1;
      seen_hold  <= 1'b0;
    end else begin
      if (scrub_hold) begin
        since_hold <= 1;
        seen_hold  <= 1'b1;
      end else if (!since_hold[`TJW_SCRUB_INTERVAL_W]) begin
        since_hold <= since_hold + 1'b1;
      end
      if (slot_take) begin
        interval <= cfg_scrub_interval == 0 ? 1 : cfg_scrub_interval;
      end
    end
  end

  a_hold_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_hold && seen_hold |-> since_hold >= interval)
  else $error("two scrub holds %0d cycles apart", $sampled(since_hold));

  // Visit outcomes
  c_scrub_clean :
  cover property (@(posedge clk) disable iff (!rst_n)
      first_result && repair == '0 && lost == '0);

  c_scrub_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) repair != '0);

  c_scrub_persistent :
  cover property (@(posedge clk) disable iff (!rst_n) persist != '0);

  c_scrub_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) lost != '0);

  c_scrub_multiple :
  cover property (@(posedge clk) disable iff (!rst_n) $countones({lost, repair, persist}) > 1);

  c_write_back_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      wait_drop || first_result && dropped && not_clean != '0);

  c_check_after_write :
  cover property (@(posedge clk) disable iff (!rst_n) check_result);

  c_forced_hold :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_hold);

  c_image_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) skip);

  c_pass_completed :
  cover property (@(posedge clk) disable iff (!rst_n) ev_scrub_pass);

endmodule

bind tjw_dict_scrub tjw_dict_scrub_checker #(
    .LANES(LANES)
) u_dict_scrub_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .pending           (pending),
    .slot_take         (slot_take),
    .scrub_hold        (scrub_hold),
    .cfg_scrub_interval(cfg_scrub_interval),
    .first_result      (first_result),
    .check_result      (check_result),
    .repair            (repair),
    .persist           (persist),
    .lost              (lost),
    .dropped           (dropped),
    .wait_drop         (wait_drop),
    .not_clean         (not_clean),
    .skip              (skip),
    .ev_scrub_pass     (ev_scrub_pass)
);
