// The lookup's dict_wr_wait is never high in two cycles in a row, with every input free

`include "tjw_defs.vh"

module lookup_wait #(
    parameter FLOW_ID_WIDTH   = 12,
    parameter DICT_ADDR_WIDTH = 11,
    parameter LANES           = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                                        s_grp_valid,
    input wire [                           LANES-1:0] s_grp_lane_valid,
    input wire [LANES*`TJW_TR_W(DICT_ADDR_WIDTH)-1:0] s_grp_lane,
    input wire [              `TJW_GROUP_MARKERS-1:0] s_grp_mark_valid,
    input wire [    `TJW_GROUP_MARKERS*`TJW_MK_W-1:0] s_grp_mark,
    input wire                                        s_grp_start,
    input wire [                   FLOW_ID_WIDTH-1:0] s_grp_flow,
    input wire                                        s_grp_init,
    input wire                                        s_grp_switch,
    input wire [                 `TJW_LANE_POS_W-1:0] s_grp_switch_pos,
    input wire [                   FLOW_ID_WIDTH-1:0] s_grp_switch_flow,
    input wire                                        s_grp_switch_init,

    input wire                       dict_wr_valid,
    input wire                       dict_wr_image,
    input wire [                1:0] dict_wr_part,
    input wire [DICT_ADDR_WIDTH-1:0] dict_wr_addr,
    input wire [    `TJW_CODE_W-1:0] dict_wr_data,
    input wire [    `TJW_CODE_W-1:0] dict_wr_flip,
    input wire [          LANES-1:0] dict_wr_flip_lanes,

    input wire [                      1:0] dict_valid,
    input wire                             cfg_scrub_enable,
    input wire [`TJW_SCRUB_INTERVAL_W-1:0] cfg_scrub_interval
);

  wire dict_wr_wait;

  /* verilator lint_off PINCONNECTEMPTY */
  tjw_dict_lookup #(
      .FLOW_ID_WIDTH  (FLOW_ID_WIDTH),
      .DICT_ADDR_WIDTH(DICT_ADDR_WIDTH),
      .LANES          (LANES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_grp_valid       (s_grp_valid),
      .s_grp_lane_valid  (s_grp_lane_valid),
      .s_grp_lane        (s_grp_lane),
      .s_grp_mark_valid  (s_grp_mark_valid),
      .s_grp_mark        (s_grp_mark),
      .s_grp_start       (s_grp_start),
      .s_grp_flow        (s_grp_flow),
      .s_grp_init        (s_grp_init),
      .s_grp_switch      (s_grp_switch),
      .s_grp_switch_pos  (s_grp_switch_pos),
      .s_grp_switch_flow (s_grp_switch_flow),
      .s_grp_switch_init (s_grp_switch_init),
      .dict_wr_valid     (dict_wr_valid),
      .dict_wr_image     (dict_wr_image),
      .dict_wr_part      (dict_wr_part),
      .dict_wr_addr      (dict_wr_addr),
      .dict_wr_data      (dict_wr_data),
      .dict_wr_flip      (dict_wr_flip),
      .dict_wr_flip_lanes(dict_wr_flip_lanes),
      .dict_wr_wait      (dict_wr_wait),
      .dict_wr_idle      (),
      .dict_valid        (dict_valid),
      .cfg_scrub_enable  (cfg_scrub_enable),
      .cfg_scrub_interval(cfg_scrub_interval),
      .scrub_hold        (),
      .scrub_status_addr (),
      .scrub_status_image(),
      .scrub_status_visit(),
      .ev_ecc_corrected  (),
      .ev_ecc_uncorr     (),
      .ev_scrub_corrected(),
      .ev_scrub_written  (),
      .ev_scrub_persist  (),
      .ev_scrub_uncorr   (),
      .ev_scrub_pass     (),
      .ev_scrub_hold     (),
      .ev_log_valid      (),
      .ev_log_multiple   (),
      .ev_log_entry      (),
      .m_hit_valid       (),
      .m_hit_lane_valid  (),
      .m_hit_lane        (),
      .m_hit_mark_valid  (),
      .m_hit_mark        (),
      .m_hit_start       (),
      .m_hit_flow        (),
      .m_hit_init        (),
      .m_hit_switch      (),
      .m_hit_switch_pos  (),
      .m_hit_switch_flow (),
      .m_hit_switch_init ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Reset in the first cycle, then anything
  reg started = 1'b0;
  reg wait_last_reg;

  always @(posedge clk) begin
    started       <= 1'b1;
    wait_last_reg <= dict_wr_wait;
  end

  always @* begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assert (!(dict_wr_wait && wait_last_reg));
    end
  end

endmodule
