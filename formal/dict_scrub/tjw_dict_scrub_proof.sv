// Proof harness for the lookup's memory port use and its loader write wait

`include "tjw_defs.vh"

module tjw_dict_scrub_proof #(
    parameter FLOW_ID_WIDTH   = 2,
    parameter DICT_ADDR_WIDTH = 2,
    parameter LANES           = 2,
    // 1: the loader follows its rules, 0: every input is free
    parameter LOADER_RULES    = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                                        s_grp_valid,
    input wire [                           LANES-1:0] s_grp_lane_valid,
    input wire [LANES*`TJW_TR_W(DICT_ADDR_WIDTH)-1:0] s_grp_lane,

    input wire                       dict_wr_valid,
    input wire                       dict_wr_image,
    input wire [                1:0] dict_wr_part,
    input wire [DICT_ADDR_WIDTH-1:0] dict_wr_addr,
    input wire [    `TJW_CODE_W-1:0] dict_wr_data,
    input wire [    `TJW_CODE_W-1:0] dict_wr_flip,
    input wire [          LANES-1:0] dict_wr_flip_lanes,

    input wire [                      1:0] dict_valid,
    input wire                             cfg_scrub_enable,
    input wire [`TJW_SCRUB_INTERVAL_W-1:0] cfg_scrub_interval,

    input wire load_image
);

  localparam TR_W = `TJW_TR_W(DICT_ADDR_WIDTH);
  localparam RAMS = LANES * 6;

  wire dict_wr_wait;
  wire dict_wr_idle;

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
      .s_grp_mark_valid  (2'b00),
      .s_grp_mark        ({`TJW_GROUP_MARKERS * `TJW_MK_W{1'b0}}),
      .s_grp_start       (1'b0),
      .s_grp_flow        ({FLOW_ID_WIDTH{1'b0}}),
      .s_grp_init        (1'b0),
      .s_grp_switch      (1'b0),
      .s_grp_switch_pos  ({`TJW_LANE_POS_W{1'b0}}),
      .s_grp_switch_flow ({FLOW_ID_WIDTH{1'b0}}),
      .s_grp_switch_init (1'b0),
      .dict_wr_valid     (dict_wr_valid),
      .dict_wr_image     (dict_wr_image),
      .dict_wr_part      (dict_wr_part),
      .dict_wr_addr      (dict_wr_addr),
      .dict_wr_data      (dict_wr_data),
      .dict_wr_flip      (dict_wr_flip),
      .dict_wr_flip_lanes(dict_wr_flip_lanes),
      .dict_wr_wait      (dict_wr_wait),
      .dict_wr_idle      (dict_wr_idle),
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

  // Start in reset
  reg started = 1'b0;
  reg load_image_reg;
  reg wait_last_reg;

  always @(posedge clk) begin
    started        <= 1'b1;
    load_image_reg <= load_image;
    wait_last_reg  <= dict_wr_wait;
  end

  // The loader writes one image, never the one that lookups read, and
  // presents nothing while dict_wr_wait is high
  integer lane;

  always @* begin
    if (!started) begin
      assume (!rst_n);
    end
    if (LOADER_RULES) begin
      if (started) begin
        assume (load_image == load_image_reg);
      end
      assume (!dict_wr_valid || dict_wr_image == load_image);
      assume (!(dict_wr_valid && dict_wr_wait));
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        assume (!s_grp_valid || !s_grp_lane_valid[lane] ||
                s_grp_lane[lane*TR_W+`TJW_TR_IMAGE(DICT_ADDR_WIDTH)] != load_image ||
                s_grp_lane[lane*TR_W+`TJW_TR_NO_DICT(DICT_ADDR_WIDTH)]);
      end
    end
  end

  // Memories of each image, RAM (lane * 2 + image) * 3 + part
  reg [RAMS-1:0] image_rams[0:1];
  integer ram;

  always @* begin
    for (ram = 0; ram < RAMS; ram = ram + 1) begin
      image_rams[0][ram] = (ram / 3) % 2 == 0;
      image_rams[1][ram] = (ram / 3) % 2 == 1;
    end
  end

  wire [RAMS-1:0] scrub_read = dut.ram_scrub & ~dut.ram_write;
  wire [RAMS-1:0] scrub_write = dut.ram_scrub & dut.ram_write;

  // Set by a loader write, cleared by a scrub read of the image
  reg [1:0] loader_since_read;

  always @(posedge clk) begin
    if (!rst_n) begin
      loader_since_read <= 2'b00;
    end else begin
      if ((scrub_read & image_rams[0]) != 0) begin
        loader_since_read[0] <= 1'b0;
      end else if ((dut.ram_loader & image_rams[0]) != 0) begin
        loader_since_read[0] <= 1'b1;
      end
      if ((scrub_read & image_rams[1]) != 0) begin
        loader_since_read[1] <= 1'b0;
      end else if ((dut.ram_loader & image_rams[1]) != 0) begin
        loader_since_read[1] <= 1'b1;
      end
    end
  end

  always @* begin
    if (started && rst_n && LOADER_RULES) begin
      // Port exclusion
      assert ((dut.ram_scrub & (dut.ram_lookup | dut.ram_loader)) == 0);
      assert ((dut.ram_read & dut.ram_write) == 0);

      // No write-back after a loader write within its visit
      assert (!((scrub_write & image_rams[0]) != 0 && loader_since_read[0]));
      assert (!((scrub_write & image_rams[1]) != 0 && loader_since_read[1]));
    end

    // A held write always issues in the next cycle
    if (started) begin
      assert (!(dict_wr_wait && wait_last_reg));
    end

    // Reachability
    if (started && rst_n) begin
      cover (scrub_write != 0);
      cover (dict_wr_wait);
      cover (dut.u_scrub.wait_drop);
    end
  end

endmodule
