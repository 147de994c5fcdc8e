// The dictionary loader against its faulty copy, with the lookup's wait rule assumed

`include "tjw_defs.vh"

module loader_miter #(
    parameter DICT_ADDR_WIDTH = 11,
    parameter LANES           = 8,
    parameter DICT_ID_WIDTH   = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                     s_axi_dict_awvalid,
    input wire [DICT_ID_WIDTH-1:0] s_axi_dict_awid,
    input wire [             17:0] s_axi_dict_awaddr,
    input wire [              7:0] s_axi_dict_awlen,
    input wire [              2:0] s_axi_dict_awsize,
    input wire [              1:0] s_axi_dict_awburst,
    input wire                     s_axi_dict_wvalid,
    input wire [             63:0] s_axi_dict_wdata,
    input wire [              7:0] s_axi_dict_wstrb,
    input wire                     s_axi_dict_wlast,
    input wire                     s_axi_dict_bready,

    input wire [                  1:0] image_writable,
    input wire                         address_hold,
    input wire                         commit_valid,
    input wire                         commit_image,
    input wire                         inject_enable,
    input wire                         inject_double,
    input wire [`TJW_INJECT_POS_W-1:0] inject_first,
    input wire [`TJW_INJECT_POS_W-1:0] inject_second,
    input wire [            LANES-1:0] inject_lanes,

    input wire dict_wr_wait
);

  // Outputs, index 0 the original and 1 the faulty copy
  wire [                    1:0] awready;
  wire [                    1:0] wready;
  wire [                    1:0] bvalid;
  wire [      DICT_ID_WIDTH-1:0] bid          [0:1];
  wire [                    1:0] bresp        [0:1];
  wire [                    1:0] idle;
  wire [                    1:0] busy;
  wire [                    1:0] refused;
  wire [                    1:0] wr_valid;
  wire [                    1:0] wr_image;
  wire [                    1:0] wr_part      [0:1];
  wire [    DICT_ADDR_WIDTH-1:0] wr_addr      [0:1];
  wire [        `TJW_CODE_W-1:0] wr_data      [0:1];
  wire [        `TJW_CODE_W-1:0] wr_flip      [0:1];
  wire [              LANES-1:0] wr_flip_lanes[0:1];
  wire [                    1:0] cb_valid;
  wire [                    1:0] cb_image;
  wire [                    3:0] cb_vector    [0:1];
  wire [          `TJW_CB_W-1:0] cb_data      [0:1];
  wire [2*`TJW_BIGRAM_OPT_W-1:0] options      [0:1];
  wire [2*`TJW_VHOST_MASK_W-1:0] vhost_masks  [0:1];

  gold_loader u_gold (
      .*,
      .s_axi_dict_awready(awready[0]),
      .s_axi_dict_wready (wready[0]),
      .s_axi_dict_bvalid (bvalid[0]),
      .s_axi_dict_bid    (bid[0]),
      .s_axi_dict_bresp  (bresp[0]),
      .idle              (idle[0]),
      .busy              (busy[0]),
      .refused           (refused[0]),
      .dict_wr_valid     (wr_valid[0]),
      .dict_wr_image     (wr_image[0]),
      .dict_wr_part      (wr_part[0]),
      .dict_wr_addr      (wr_addr[0]),
      .dict_wr_data      (wr_data[0]),
      .dict_wr_flip      (wr_flip[0]),
      .dict_wr_flip_lanes(wr_flip_lanes[0]),
      .cb_wr_valid       (cb_valid[0]),
      .cb_wr_image       (cb_image[0]),
      .cb_wr_vector      (cb_vector[0]),
      .cb_wr_data        (cb_data[0]),
      .options           (options[0]),
      .vhost_masks       (vhost_masks[0])
  );

  gate_loader u_gate (
      .*,
      .s_axi_dict_awready(awready[1]),
      .s_axi_dict_wready (wready[1]),
      .s_axi_dict_bvalid (bvalid[1]),
      .s_axi_dict_bid    (bid[1]),
      .s_axi_dict_bresp  (bresp[1]),
      .idle              (idle[1]),
      .busy              (busy[1]),
      .refused           (refused[1]),
      .dict_wr_valid     (wr_valid[1]),
      .dict_wr_image     (wr_image[1]),
      .dict_wr_part      (wr_part[1]),
      .dict_wr_addr      (wr_addr[1]),
      .dict_wr_data      (wr_data[1]),
      .dict_wr_flip      (wr_flip[1]),
      .dict_wr_flip_lanes(wr_flip_lanes[1]),
      .cb_wr_valid       (cb_valid[1]),
      .cb_wr_image       (cb_image[1]),
      .cb_wr_vector      (cb_vector[1]),
      .cb_wr_data        (cb_data[1]),
      .options           (options[1]),
      .vhost_masks       (vhost_masks[1])
  );

  // Reset in the first cycle, then anything but a wait in two cycles in a row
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
      assume (!(dict_wr_wait && wait_last_reg));
    end
  end

  // Both copies power up in the same state, any state. Every register is taken, not only
  // those that reset leaves alone, because the reset cycle loads some of those from control
  // registers that are not reset yet.
  integer entry;

  always @* begin
    if (!started) begin
      assume (u_gold.queue_valid_reg == u_gate.queue_valid_reg);
      assume (u_gold.queue_head_reg == u_gate.queue_head_reg);
      assume (u_gold.queue_tail_reg == u_gate.queue_tail_reg);
      assume (u_gold.burst_valid_reg == u_gate.burst_valid_reg);
      assume (u_gold.burst_id_reg == u_gate.burst_id_reg);
      assume (u_gold.burst_addr_reg == u_gate.burst_addr_reg);
      assume (u_gold.burst_left_reg == u_gate.burst_left_reg);
      assume (u_gold.burst_ok_reg == u_gate.burst_ok_reg);
      assume (u_gold.resp_count_reg == u_gate.resp_count_reg);
      assume (u_gold.resp_write_reg == u_gate.resp_write_reg);
      assume (u_gold.resp_read_reg == u_gate.resp_read_reg);
      assume (u_gold.refused_reg == u_gate.refused_reg);
      assume (u_gold.beat_room_reg == u_gate.beat_room_reg);
      assume (u_gold.beat_valid_reg == u_gate.beat_valid_reg);
      assume (u_gold.beat_addr_reg == u_gate.beat_addr_reg);
      assume (u_gold.beat_data_reg == u_gate.beat_data_reg);
      assume (u_gold.spare_valid_reg == u_gate.spare_valid_reg);
      assume (u_gold.spare_addr_reg == u_gate.spare_addr_reg);
      assume (u_gold.spare_data_reg == u_gate.spare_data_reg);
      assume (u_gold.dict_wr_pending_reg == u_gate.dict_wr_pending_reg);
      assume (u_gold.low_half_reg == u_gate.low_half_reg);
      assume (u_gold.dict_wr_image_reg == u_gate.dict_wr_image_reg);
      assume (u_gold.dict_wr_part_reg == u_gate.dict_wr_part_reg);
      assume (u_gold.dict_wr_addr_reg == u_gate.dict_wr_addr_reg);
      assume (u_gold.dict_wr_data_reg == u_gate.dict_wr_data_reg);
      assume (u_gold.dict_wr_flip_reg == u_gate.dict_wr_flip_reg);
      assume (u_gold.dict_wr_flip_lanes_reg == u_gate.dict_wr_flip_lanes_reg);
      assume (u_gold.cb_wr_valid_reg == u_gate.cb_wr_valid_reg);
      assume (u_gold.cb_wr_image_reg == u_gate.cb_wr_image_reg);
      assume (u_gold.cb_wr_vector_reg == u_gate.cb_wr_vector_reg);
      assume (u_gold.cb_wr_data_reg == u_gate.cb_wr_data_reg);
      assume (u_gold.committed_reg == u_gate.committed_reg);
      assume (u_gold.options_reg == u_gate.options_reg);
      assume (u_gold.vhost_masks_reg == u_gate.vhost_masks_reg);
      for (entry = 0; entry < 4; entry = entry + 1) begin
        assume (u_gold.resp_entry_reg[entry] == u_gate.resp_entry_reg[entry]);
      end
    end
  end

  // Every output agrees from the first cycle after reset on
  always @* begin
    if (started) begin
      assert (awready[0] == awready[1]);
      assert (wready[0] == wready[1]);
      assert (bvalid[0] == bvalid[1]);
      assert (bid[0] == bid[1]);
      assert (bresp[0] == bresp[1]);
      assert (idle[0] == idle[1]);
      assert (busy[0] == busy[1]);
      assert (refused[0] == refused[1]);
      assert (wr_valid[0] == wr_valid[1]);
      assert (wr_image[0] == wr_image[1]);
      assert (wr_part[0] == wr_part[1]);
      assert (wr_addr[0] == wr_addr[1]);
      assert (wr_data[0] == wr_data[1]);
      assert (wr_flip[0] == wr_flip[1]);
      assert (wr_flip_lanes[0] == wr_flip_lanes[1]);
      assert (cb_valid[0] == cb_valid[1]);
      assert (cb_image[0] == cb_image[1]);
      assert (cb_vector[0] == cb_vector[1]);
      assert (cb_data[0] == cb_data[1]);
      assert (options[0] == options[1]);
      assert (vhost_masks[0] == vhost_masks[1]);
    end
  end

endmodule
