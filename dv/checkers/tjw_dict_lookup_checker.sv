// Assertions on the dictionary lookup: memory port use, null lanes, held loader writes and the lane group delay

`include "tjw_defs.vh"

module tjw_dict_lookup_checker #(
    parameter LANES           = 8,
    parameter RAMS            = 48,
    parameter DICT_ADDR_WIDTH = 11
) (
    input logic clk,
    input logic rst_n,

    input logic                                        s_grp_valid,
    input logic [                           LANES-1:0] s_grp_lane_valid,
    input logic [              `TJW_GROUP_MARKERS-1:0] s_grp_mark_valid,
    input logic [LANES*`TJW_TR_W(DICT_ADDR_WIDTH)-1:0] s_grp_lane,

    input logic                          m_hit_valid,
    input logic [             LANES-1:0] m_hit_lane_valid,
    input logic [  LANES*`TJW_HIT_W-1:0] m_hit_lane,
    input logic [`TJW_GROUP_MARKERS-1:0] m_hit_mark_valid,

    input logic [RAMS-1:0] ram_read,
    input logic [RAMS-1:0] ram_write,
    input logic [RAMS-1:0] ram_lookup,
    input logic [RAMS-1:0] ram_loader,
    input logic [RAMS-1:0] ram_scrub,

    input logic                   dict_wr_valid,
    input logic                   dict_wr_image,
    input logic [            1:0] dict_wr_part,
    input logic [`TJW_CODE_W-1:0] dict_wr_data,
    input logic                   dict_wr_wait,
    input logic                   wr_issue,
    input logic                   front_image,
    input logic [            1:0] front_part,
    input logic [`TJW_CODE_W-1:0] front_data,

    input logic [3*LANES-1:0] ev_ecc_corrected,
    input logic [3*LANES-1:0] ev_ecc_uncorr,
    input logic               ev_log_multiple
);

  localparam DELAY = 3;

  // Single-port memories
  a_no_read_write :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_read & ram_write) == '0)
  else
    $error("dictionary memory read and written in one cycle (%h)", $sampled(ram_read & ram_write));

  // Scrub accesses meet no lookup and no loader write
  a_scrub_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_scrub & (ram_lookup | ram_loader)) == '0)
  else
    $error("scrub access shares a memory with a lookup or loader write (%h)", $sampled(ram_scrub));

  // Memories of each image, RAM (lane * 2 + image) * 3 + part
  logic [RAMS-1:0] image_rams[2];

  always_comb begin
    for (int image = 0; image < 2; image++) begin
      image_rams[image] = '0;
      for (int ram = 0; ram < RAMS; ram++) begin
        image_rams[image][ram] = (ram / 3) % 2 == image;
      end
    end
  end

  // A loader write between a scrub read and a scrub write of one image
  logic [1:0] loader_since_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loader_since_read <= 2'b00;
    end else begin
      for (int image = 0; image < 2; image++) begin
        if ((ram_scrub & ~ram_write & image_rams[image]) != '0) begin
          loader_since_read[image] <= 1'b0;
        end else if ((ram_loader & image_rams[image]) != '0) begin
          loader_since_read[image] <= 1'b1;
        end
      end
    end
  end

  generate
    for (genvar image = 0; image < 2; image++) begin : g_image
      a_no_write_back_after_loader :
      assert property (@(posedge clk) disable iff (!rst_n)
          (ram_scrub & ram_write & image_rams[image]) != '0 |-> !loader_since_read[image])
      else $error("write-back to image %0d after a loader write in its visit", image);
    end
  endgenerate

  // Loader writes: none presented while held, none lost, none reordered
  a_no_write_while_wait :
  assert property (@(posedge clk) disable iff (!rst_n) dict_wr_wait |-> !dict_wr_valid)
  else $error("loader write presented while dict_wr_wait is high");

  a_held_write_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      dict_wr_valid && !wr_issue |=> wr_issue && front_image == $past(
      dict_wr_image
  ) && front_part == $past(
      dict_wr_part
  ) && front_data == $past(
      dict_wr_data
  ))
  else $error("held loader write did not leave in the next cycle");

  // The scrubber never claims a slot on the held write's image, so it issues in the next
  // cycle. The loader's two-entry beat queue relies on this.
  a_wait_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) dict_wr_wait |=> !dict_wr_wait)
  else $error("dict_wr_wait high in two cycles in a row");

  a_wait_follows_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dict_wr_valid && !wr_issue |=> dict_wr_wait)
  else $error("loader write held without dict_wr_wait");

  a_write_reaches_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) wr_issue |=> $countones(ram_loader) == LANES)
  else $error("loader write did not reach one memory in every lane");

  // Input group shape
  a_lanes_dense_in :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_grp_valid |-> (s_grp_lane_valid & (s_grp_lane_valid + 1'b1)) == '0)
  else $error("lane_valid not dense from lane 0");

  // Group delay
  a_group_delay :
  assert property (@(posedge clk) disable iff (!rst_n) s_grp_valid |-> ##DELAY m_hit_valid)
  else $error("lane group did not leave after %0d cycles", DELAY);

  a_group_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) m_hit_valid |-> $past(s_grp_valid, DELAY))
  else $error("lane group out without one in");

  a_lanes_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_grp_valid |-> ##DELAY m_hit_lane_valid == $past(
      s_grp_lane_valid, DELAY
  ) && m_hit_mark_valid == $past(
      s_grp_mark_valid, DELAY
  ))
  else $error("lane or marker valid bits changed in the lookup");

  // Hit records. A lane's bigram bit is that of its token record, and a
  // NO_DICT lane reads nothing, so its record stays zero.
  localparam TR_W = `TJW_TR_W(DICT_ADDR_WIDTH);
  localparam NO_DICT_BIT = `TJW_TR_NO_DICT(DICT_ADDR_WIDTH);
  localparam BIGRAM_BIT = `TJW_TR_BIGRAM(DICT_ADDR_WIDTH);

  localparam NULL_BIT = `TJW_TR_NULL(DICT_ADDR_WIDTH);
  localparam [`TJW_HIT_W-1:0] NULL_HIT = {{(`TJW_HIT_W - 1) {1'b0}}, 1'b1} << `TJW_HIT_NULL;

  logic [LANES-1:0] lane_bigram_in;
  logic [LANES-1:0] lane_null_in;
  always_comb begin
    for (int index = 0; index < LANES; index++) begin
      lane_null_in[index] = s_grp_valid && s_grp_lane_valid[index] &&
          s_grp_lane[index*TR_W+NULL_BIT];
      lane_bigram_in[index] = s_grp_valid && s_grp_lane_valid[index] &&
          !s_grp_lane[index*TR_W+NO_DICT_BIT] && !s_grp_lane[index*TR_W+NULL_BIT] &&
          s_grp_lane[index*TR_W+BIGRAM_BIT];
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [`TJW_HIT_W-1:0] hit = m_hit_lane[lane*`TJW_HIT_W+:`TJW_HIT_W];

      a_idle_lane_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(m_hit_valid && m_hit_lane_valid[lane]) |-> hit == '0)
      else $error("lane %0d has a hit record without a token", lane);

      a_hit_known :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_hit_valid && m_hit_lane_valid[lane] |-> !$isunknown(
          hit
      ))
      else $error("lane %0d hit record unknown", lane);

      a_hit_bigram :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_hit_valid |-> hit[`TJW_HIT_BIGRAM] == $past(
          lane_bigram_in[lane], DELAY
      ))
      else $error("lane %0d hit bigram bit differs from its token record", lane);

      // A null lane (a Host key slot) enables none of its lane's memories in
      // the read cycle, and leaves with the null hit and no error counted
      wire [RAMS-1:0] lane_rams = {{(RAMS - 6) {1'b0}}, 6'h3f} << (6 * lane);

      a_null_no_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          lane_null_in[lane] |=> (ram_read & lane_rams) == '0)
      else $error("null lane %0d enabled a dictionary memory read", lane);

      a_null_hit :
      assert property (@(posedge clk) disable iff (!rst_n)
          lane_null_in[lane] |-> ##DELAY hit == NULL_HIT &&
          ev_ecc_corrected[3*lane+:3] == 3'd0 && ev_ecc_uncorr[3*lane+:3] == 3'd0)
      else $error("null lane %0d hit record not the null hit, or an error counted", lane);

      a_null_only_from_null :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_hit_valid && hit[`TJW_HIT_NULL] |-> $past(
          lane_null_in[lane], DELAY
      ))
      else $error("lane %0d null hit without a null lane", lane);
    end
  endgenerate

  // A bigram lookup in lane 0 that hits the idf vector
  c_bigram_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_hit_valid && m_hit_lane_valid[0] && m_hit_lane[`TJW_HIT_BIGRAM] && m_hit_lane[3]);

  c_null_lane :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_hit_valid && m_hit_lane_valid[1] && m_hit_lane[`TJW_HIT_W+`TJW_HIT_NULL] &&
      m_hit_lane[3]);

  c_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_hit_valid && m_hit_lane[`TJW_HIT_UNCORRECTABLE] != '0);

  c_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_hit_valid && m_hit_lane[`TJW_HIT_CORRECTED] != '0);

  // Lookup outcomes and the log candidate
  c_lookup_clean :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_hit_valid && m_hit_lane_valid[0] && m_hit_lane[`TJW_HIT_CORRECTED] == '0 &&
      m_hit_lane[`TJW_HIT_UNCORRECTABLE] == '0);

  c_lookup_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) ev_ecc_corrected != '0);

  c_lookup_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) ev_ecc_uncorr != '0);

  c_log_multiple :
  cover property (@(posedge clk) disable iff (!rst_n) ev_log_multiple);

  c_loader_held :
  cover property (@(posedge clk) disable iff (!rst_n) dict_wr_wait);

endmodule

bind tjw_dict_lookup tjw_dict_lookup_checker #(
    .LANES          (LANES),
    .RAMS           (LANES * 6),
    .DICT_ADDR_WIDTH(DICT_ADDR_WIDTH)
) u_dict_lookup_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_grp_valid     (s_grp_valid),
    .s_grp_lane_valid(s_grp_lane_valid),
    .s_grp_mark_valid(s_grp_mark_valid),
    .s_grp_lane      (s_grp_lane),
    .m_hit_valid     (m_hit_valid),
    .m_hit_lane_valid(m_hit_lane_valid),
    .m_hit_lane      (m_hit_lane),
    .m_hit_mark_valid(m_hit_mark_valid),
    .ram_read        (ram_read),
    .ram_write       (ram_write),
    .ram_lookup      (ram_lookup),
    .ram_loader      (ram_loader),
    .ram_scrub       (ram_scrub),
    .dict_wr_valid   (dict_wr_valid),
    .dict_wr_image   (dict_wr_image),
    .dict_wr_part    (dict_wr_part),
    .dict_wr_data    (dict_wr_data),
    .dict_wr_wait    (dict_wr_wait),
    .wr_issue        (wr_issue),
    .front_image     (front_image),
    .front_part      (front_part),
    .front_data      (front_data),
    .ev_ecc_corrected(ev_ecc_corrected),
    .ev_ecc_uncorr   (ev_ecc_uncorr),
    .ev_log_multiple (ev_log_multiple)
);
