// Dictionary loader on s_axi_dict. Each burst is judged once, when its
// address is accepted, and then streams one beat per cycle: partition words
// are encoded and go to every lane of the lookup when their high half
// arrives, codebook vectors go to scoring as they arrive, and the two option
// word beats set the image's option registers. A refused or
// malformed burst still takes all its beats, writes nothing and is answered
// with SLVERR. A word the lookup makes wait stays presented, and the beats
// behind it back up into wready.

`include "tjw_defs.vh"

module tjw_ctrl_loader #(
    parameter DICT_ADDR_WIDTH = 11,
    parameter LANES           = 8,
    parameter DICT_ID_WIDTH   = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire                     s_axi_dict_awvalid,
    output wire                     s_axi_dict_awready,
    input  wire [DICT_ID_WIDTH-1:0] s_axi_dict_awid,
    input  wire [             17:0] s_axi_dict_awaddr,
    input  wire [              7:0] s_axi_dict_awlen,
    input  wire [              2:0] s_axi_dict_awsize,
    input  wire [              1:0] s_axi_dict_awburst,
    input  wire                     s_axi_dict_wvalid,
    output wire                     s_axi_dict_wready,
    input  wire [             63:0] s_axi_dict_wdata,
    input  wire [              7:0] s_axi_dict_wstrb,
    input  wire                     s_axi_dict_wlast,
    output wire                     s_axi_dict_bvalid,
    input  wire                     s_axi_dict_bready,
    output wire [DICT_ID_WIDTH-1:0] s_axi_dict_bid,
    output wire [              1:0] s_axi_dict_bresp,

    input  wire [                  1:0] image_writable,
    input  wire                         address_hold,
    input  wire                         commit_valid,
    input  wire                         commit_image,
    input  wire                         inject_enable,
    input  wire                         inject_double,
    input  wire [`TJW_INJECT_POS_W-1:0] inject_first,
    input  wire [`TJW_INJECT_POS_W-1:0] inject_second,
    input  wire [            LANES-1:0] inject_lanes,
    output wire                         idle,
    output wire                         busy,
    output wire                         refused,

    output wire                       dict_wr_valid,
    output wire                       dict_wr_image,
    output wire [                1:0] dict_wr_part,
    output wire [DICT_ADDR_WIDTH-1:0] dict_wr_addr,
    output wire [    `TJW_CODE_W-1:0] dict_wr_data,
    output wire [    `TJW_CODE_W-1:0] dict_wr_flip,
    output wire [          LANES-1:0] dict_wr_flip_lanes,
    input  wire                       dict_wr_wait,
    output wire                       cb_wr_valid,
    output wire                       cb_wr_image,
    output wire [                3:0] cb_wr_vector,
    output wire [      `TJW_CB_W-1:0] cb_wr_data,

    output wire [2*`TJW_BIGRAM_OPT_W-1:0] options,
    output wire [2*`TJW_VHOST_MASK_W-1:0] vhost_masks
);

  // Beat addresses count 8-byte units, so bit 14 is the image
  localparam BEAT_ADDR_W = 15;
  localparam [17:0] OPTION_OFFSET = `TJW_BIGRAM_OPT_OFFSET;
  localparam [13:0] OPTION_BEAT = OPTION_OFFSET[16:3];
  localparam [17:0] VHOST_OFFSET = `TJW_VHOST_OPT_OFFSET;
  localparam [13:0] VHOST_BEAT = VHOST_OFFSET[16:3];
  localparam [13:0] LAST_BEAT_OFFSET = VHOST_BEAT;
  localparam MASK_W = `TJW_VHOST_MASK_W;
  localparam [1:0] CODEBOOK_REGION = 2'd3;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] SIZE_8_BYTES = 3'd3;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [7:0] FULL_STROBE = 8'hFF;
  localparam QUEUE_W = DICT_ID_WIDTH + BEAT_ADDR_W + 8 + 1;
  localparam RESP_W = DICT_ID_WIDTH + 2;
  localparam RESP_DEPTH = 4;

  // Burst check
  wire [15:0] last_beat = {1'b0, s_axi_dict_awaddr[17:3]} + {8'd0, s_axi_dict_awlen};
  wire burst_legal = s_axi_dict_awburst == BURST_INCR &&
                     s_axi_dict_awsize == SIZE_8_BYTES &&
                     s_axi_dict_awaddr[2:0] == 3'd0 &&
                     last_beat[15:14] == {1'b0, s_axi_dict_awaddr[17]} &&
                     last_beat[13:0] <= LAST_BEAT_OFFSET;
  wire burst_ok = burst_legal && image_writable[s_axi_dict_awaddr[17]];

  // Address queue, entry 0 is the head
  reg [1:0] queue_valid_reg;
  reg [QUEUE_W-1:0] queue_head_reg;
  reg [QUEUE_W-1:0] queue_tail_reg;

  wire aw_ready = rst_n && !queue_valid_reg[1] && !address_hold;
  wire aw_fire = s_axi_dict_awvalid && aw_ready;
  wire [QUEUE_W-1:0] aw_entry = {
    s_axi_dict_awid, s_axi_dict_awaddr[17:3], s_axi_dict_awlen, burst_ok
  };

  // Current burst
  reg burst_valid_reg;
  reg [DICT_ID_WIDTH-1:0] burst_id_reg;
  reg [BEAT_ADDR_W-1:0] burst_addr_reg;
  reg [7:0] burst_left_reg;
  reg burst_ok_reg;

  reg [2:0] resp_count_reg;
  reg beat_room_reg;

  wire w_ready = rst_n && burst_valid_reg && resp_count_reg != RESP_DEPTH && beat_room_reg;
  wire w_fire = s_axi_dict_wvalid && w_ready;
  wire burst_last = burst_left_reg == 8'd0;
  wire beat_good = burst_ok_reg && s_axi_dict_wstrb == FULL_STROBE && s_axi_dict_wlast == burst_last;
  wire burst_done = w_fire && burst_last;
  wire queue_pop = queue_valid_reg[0] && (!burst_valid_reg || burst_done);

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_reg <= 2'b00;
    end else begin
      case ({
        aw_fire, queue_pop
      })
        2'b10: begin
          if (!queue_valid_reg[0]) begin
            queue_head_reg     <= aw_entry;
            queue_valid_reg[0] <= 1'b1;
          end else begin
            queue_tail_reg     <= aw_entry;
            queue_valid_reg[1] <= 1'b1;
          end
        end
        2'b01: begin
          queue_head_reg  <= queue_tail_reg;
          queue_valid_reg <= {1'b0, queue_valid_reg[1]};
        end
        2'b11: begin
          if (queue_valid_reg[1]) begin
            queue_head_reg <= queue_tail_reg;
            queue_tail_reg <= aw_entry;
          end else begin
            queue_head_reg <= aw_entry;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_valid_reg <= 1'b0;
    end else if (queue_pop) begin
      burst_valid_reg <= 1'b1;
      {burst_id_reg, burst_addr_reg, burst_left_reg, burst_ok_reg} <= queue_head_reg;
    end else if (burst_done) begin
      burst_valid_reg <= 1'b0;
    end else if (w_fire) begin
      burst_addr_reg <= burst_addr_reg + 1'b1;
      burst_left_reg <= burst_left_reg - 1'b1;
      burst_ok_reg   <= beat_good;
    end
  end

  // Write responses
  reg     [RESP_W-1:0] resp_entry_reg                        [0:RESP_DEPTH-1];
  reg     [       1:0] resp_write_reg;
  reg     [       1:0] resp_read_reg;
  reg                  refused_reg;
  integer              entry;

  wire                 b_valid = resp_count_reg != 3'd0;
  wire                 b_fire = b_valid && s_axi_dict_bready;

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_count_reg <= 3'd0;
      resp_write_reg <= 2'd0;
      resp_read_reg  <= 2'd0;
      refused_reg    <= 1'b0;
      // Cleared so that bid and bresp are known from reset on, with bvalid low
      for (entry = 0; entry < RESP_DEPTH; entry = entry + 1) begin
        resp_entry_reg[entry] <= {RESP_W{1'b0}};
      end
    end else begin
      if (burst_done) begin
        resp_entry_reg[resp_write_reg] <= {burst_id_reg, beat_good ? RESP_OKAY : RESP_SLVERR};
        resp_write_reg                 <= resp_write_reg + 1'b1;
      end
      if (b_fire) begin
        resp_read_reg <= resp_read_reg + 1'b1;
      end
      resp_count_reg <= resp_count_reg + {2'd0, burst_done} - {2'd0, b_fire};
      refused_reg    <= burst_done && !beat_good;
    end
  end

  // Beat queue, the head in beat_*_reg. Its room flag is a register so that
  // wready stays a flop output, which takes the second entry: a beat can
  // arrive in the cycle in which the head learns that it must wait.
  reg                    beat_valid_reg;
  reg  [BEAT_ADDR_W-1:0] beat_addr_reg;
  reg  [           63:0] beat_data_reg;
  reg                    spare_valid_reg;
  reg  [BEAT_ADDR_W-1:0] spare_addr_reg;
  reg  [           63:0] spare_data_reg;

  reg                    dict_wr_pending_reg;

  wire                   beat_push = w_fire && beat_good;
  wire                   output_free = !dict_wr_pending_reg || !dict_wr_wait;
  wire                   beat_pop = beat_valid_reg && output_free;
  wire [            1:0] beat_count = {1'b0, beat_valid_reg} + {1'b0, spare_valid_reg};
  wire [            1:0] beat_count_next = beat_count + {1'b0, beat_push} - {1'b0, beat_pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg  <= 1'b0;
      spare_valid_reg <= 1'b0;
      beat_room_reg   <= 1'b1;
    end else begin
      beat_valid_reg  <= beat_count_next != 2'd0;
      spare_valid_reg <= beat_count_next == 2'd2;
      beat_room_reg   <= beat_count_next != 2'd2;
    end
  end

  always @(posedge clk) begin
    if (beat_pop && spare_valid_reg) begin
      beat_addr_reg <= spare_addr_reg;
      beat_data_reg <= spare_data_reg;
    end else if (beat_push && (!beat_valid_reg || beat_pop)) begin
      beat_addr_reg <= burst_addr_reg;
      beat_data_reg <= s_axi_dict_wdata;
    end
    if (beat_push && beat_valid_reg && !beat_pop) begin
      spare_addr_reg <= burst_addr_reg;
      spare_data_reg <= s_axi_dict_wdata;
    end
  end

  // Word assembly and encoding
  wire                    beat_image = beat_addr_reg[14];
  wire [             1:0] beat_region = beat_addr_reg[13:12];
  wire                    beat_high = beat_addr_reg[0];
  wire                    beat_codebook = beat_region == CODEBOOK_REGION;
  // The option words are the only beats of the codebook region past vector 8
  wire                    beat_option = beat_codebook && beat_addr_reg[3:0] == OPTION_BEAT[3:0];
  wire                    beat_vhost = beat_codebook && beat_addr_reg[3:0] == VHOST_BEAT[3:0];
  wire                    beat_vector = beat_codebook && !beat_option && !beat_vhost;

  reg  [            63:0] low_half_reg;
  wire [ `TJW_WORD_W-1:0] word = {beat_data_reg[7:0], low_half_reg};
  wire [`TJW_CHECK_W-1:0] word_check;

  tjw_ecc_encode u_encode (
      .data (word),
      .check(word_check)
  );

  // Injected flips. Positions of 80 and up match no bit, and equal
  // positions cancel in the XOR.
  wire [`TJW_CODE_W-1:0] inject_flip;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < `TJW_CODE_W; bit_index = bit_index + 1) begin : g_flip
      localparam [`TJW_INJECT_POS_W-1:0] POSITION = bit_index;
      assign inject_flip[bit_index] = inject_enable &&
          ((inject_first == POSITION) ^ (inject_double && inject_second == POSITION));
    end
  endgenerate

  // Output registers. A dictionary word stays presented while the lookup
  // asks it to wait, and the queue behind it stops.
  wire                       word_load = beat_pop && !beat_codebook && beat_high;
  wire                       codebook_load = beat_pop && beat_vector;
  wire                       option_write = beat_pop && beat_option;
  wire                       vhost_write = beat_pop && beat_vhost;

  reg                        dict_wr_image_reg;
  reg  [                1:0] dict_wr_part_reg;
  reg  [DICT_ADDR_WIDTH-1:0] dict_wr_addr_reg;
  reg  [    `TJW_CODE_W-1:0] dict_wr_data_reg;
  reg  [    `TJW_CODE_W-1:0] dict_wr_flip_reg;
  reg  [          LANES-1:0] dict_wr_flip_lanes_reg;
  reg                        cb_wr_valid_reg;
  reg                        cb_wr_image_reg;
  reg  [                3:0] cb_wr_vector_reg;
  reg  [      `TJW_CB_W-1:0] cb_wr_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dict_wr_pending_reg <= 1'b0;
      cb_wr_valid_reg     <= 1'b0;
    end else begin
      dict_wr_pending_reg <= word_load || (dict_wr_pending_reg && dict_wr_wait);
      cb_wr_valid_reg     <= codebook_load;
    end
  end

  always @(posedge clk) begin
    if (beat_pop && !beat_codebook && !beat_high) begin
      low_half_reg <= beat_data_reg;
    end
    if (word_load) begin
      dict_wr_image_reg      <= beat_image;
      dict_wr_part_reg       <= beat_region;
      dict_wr_addr_reg       <= beat_addr_reg[DICT_ADDR_WIDTH:1];
      dict_wr_data_reg       <= {word_check, word};
      dict_wr_flip_reg       <= inject_flip;
      dict_wr_flip_lanes_reg <= inject_enable ? inject_lanes : {LANES{1'b0}};
    end
    cb_wr_image_reg  <= beat_image;
    cb_wr_vector_reg <= beat_addr_reg[3:0];
    cb_wr_data_reg   <= beat_data_reg;
  end

  // Option words. The first accepted burst to an image after its commit
  // clears the image's words as the address is taken, ahead of every beat of
  // that burst, so an image loaded without them has bigrams off and only
  // vhost 0. No commit can meet an accepted address in one cycle, because
  // addresses are held while a commit is pending. Bit 0 of a vhost mask is
  // not stored, as it always reads as set.
  wire                              aw_image = s_axi_dict_awaddr[17];
  wire                              burst_accepted = aw_fire && burst_ok;

  reg     [                    1:0] committed_reg;
  reg     [2*`TJW_BIGRAM_OPT_W-1:0] options_reg;
  reg     [       2*(MASK_W-1)-1:0] vhost_masks_reg;
  integer                           image;

  always @(posedge clk) begin
    if (!rst_n) begin
      committed_reg   <= 2'b00;
      options_reg     <= {(2 * `TJW_BIGRAM_OPT_W) {1'b0}};
      vhost_masks_reg <= {(2 * (MASK_W - 1)) {1'b0}};
    end else begin
      for (image = 0; image < 2; image = image + 1) begin
        if (commit_valid && commit_image == image[0]) begin
          committed_reg[image] <= 1'b1;
        end else if (burst_accepted && aw_image == image[0]) begin
          committed_reg[image] <= 1'b0;
        end

        if (burst_accepted && aw_image == image[0] && committed_reg[image]) begin
          options_reg[`TJW_BIGRAM_OPT_W*image+:`TJW_BIGRAM_OPT_W] <= {`TJW_BIGRAM_OPT_W{1'b0}};
        end else if (option_write && beat_image == image[0]) begin
          options_reg[`TJW_BIGRAM_OPT_W*image+:`TJW_BIGRAM_OPT_W] <=
              beat_data_reg[`TJW_BIGRAM_OPT_W-1:0];
        end

        if (burst_accepted && aw_image == image[0] && committed_reg[image]) begin
          vhost_masks_reg[(MASK_W-1)*image+:MASK_W-1] <= {(MASK_W - 1) {1'b0}};
        end else if (vhost_write && beat_image == image[0]) begin
          vhost_masks_reg[(MASK_W-1)*image+:MASK_W-1] <= beat_data_reg[MASK_W-1:1];
        end
      end
    end
  end

  // Outputs
  assign s_axi_dict_awready = aw_ready;
  assign s_axi_dict_wready = w_ready;
  assign s_axi_dict_bvalid = rst_n && b_valid;
  assign {s_axi_dict_bid, s_axi_dict_bresp} = resp_entry_reg[resp_read_reg];

  assign idle = !queue_valid_reg[0] && !burst_valid_reg && !beat_valid_reg &&
                !dict_wr_pending_reg && !cb_wr_valid_reg;
  assign busy = !idle || b_valid;
  assign refused = refused_reg;

  assign dict_wr_valid = dict_wr_pending_reg && !dict_wr_wait;
  assign dict_wr_image = dict_wr_image_reg;
  assign dict_wr_part = dict_wr_part_reg;
  assign dict_wr_addr = dict_wr_addr_reg;
  assign dict_wr_data = dict_wr_data_reg;
  assign dict_wr_flip = dict_wr_flip_reg;
  assign dict_wr_flip_lanes = dict_wr_flip_lanes_reg;
  assign cb_wr_valid = cb_wr_valid_reg;
  assign cb_wr_image = cb_wr_image_reg;
  assign cb_wr_vector = cb_wr_vector_reg;
  assign cb_wr_data = cb_wr_data_reg;
  assign options = options_reg;
  assign vhost_masks = {
    vhost_masks_reg[MASK_W-1+:MASK_W-1], 1'b1, vhost_masks_reg[0+:MASK_W-1], 1'b1
  };

endmodule
