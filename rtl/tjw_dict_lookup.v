// Dictionary lookup. Every lane holds both images as three single-port
// partitions, and a lane reads only the image of its token, which leaves the
// other image free for the loader. The three words are checked for parity,
// ANDed, and each vector's highest level is encoded into the lane's hit
// record. The lane group travels alongside with the same three-cycle delay.

`include "tjw_defs.vh"

module tjw_dict_lookup #(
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
    input wire [`TJW_WORD_PAR_W-1:0] dict_wr_data,

    output wire                                    m_hit_valid,
    output wire [                       LANES-1:0] m_hit_lane_valid,
    output wire [            LANES*`TJW_HIT_W-1:0] m_hit_lane,
    output wire [          `TJW_GROUP_MARKERS-1:0] m_hit_mark_valid,
    output wire [`TJW_GROUP_MARKERS*`TJW_MK_W-1:0] m_hit_mark,
    output wire                                    m_hit_start,
    output wire [               FLOW_ID_WIDTH-1:0] m_hit_flow,
    output wire                                    m_hit_init,
    output wire                                    m_hit_switch,
    output wire [             `TJW_LANE_POS_W-1:0] m_hit_switch_pos,
    output wire [               FLOW_ID_WIDTH-1:0] m_hit_switch_flow,
    output wire                                    m_hit_switch_init
);

  localparam TR_W = `TJW_TR_W(DICT_ADDR_WIDTH);
  localparam IMAGE_BIT = `TJW_TR_IMAGE(DICT_ADDR_WIDTH);
  localparam NO_DICT_BIT = `TJW_TR_NO_DICT(DICT_ADDR_WIDTH);
  localparam PARTS = 3;
  localparam IMAGES = 2;
  localparam WORD_W = `TJW_WORD_W;
  localparam WORD_PAR_W = `TJW_WORD_PAR_W;
  localparam MARKS_W = `TJW_GROUP_MARKERS * `TJW_MK_W;
  localparam HIT_W = `TJW_HIT_W;
  localparam VECTORS = `TJW_VECTORS;
  localparam LEVELS = `TJW_LEVELS;

  // Group fields that ride along with the lookup
  localparam SIDE_W = MARKS_W + 2 * FLOW_ID_WIDTH + `TJW_LANE_POS_W;
  localparam CTRL_W = 1 + LANES + `TJW_GROUP_MARKERS + 4;
  localparam STAGES = 3;

  // Highest set level of one vector's byte, as {hit, level}
  function [3:0] encode_vector;
    input [LEVELS-1:0] columns;
    integer level;
    begin
      encode_vector = 4'd0;
      for (level = 0; level < LEVELS; level = level + 1) begin
        if (columns[level]) begin
          encode_vector = {1'b1, level[2:0]};
        end
      end
    end
  endfunction

  // Group delay line
  reg [CTRL_W-1:0] ctrl_reg[0:STAGES-1];
  reg [SIDE_W-1:0] side_reg[0:STAGES-1];

  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        ctrl_reg[stage] <= {CTRL_W{1'b0}};
      end
    end else begin
      ctrl_reg[0] <= {
        s_grp_valid,
        s_grp_lane_valid & {LANES{s_grp_valid}},
        s_grp_mark_valid & {`TJW_GROUP_MARKERS{s_grp_valid}},
        s_grp_valid && s_grp_start,
        s_grp_init,
        s_grp_valid && s_grp_switch,
        s_grp_switch_init
      };
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        ctrl_reg[stage] <= ctrl_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    side_reg[0] <= {s_grp_mark, s_grp_flow, s_grp_switch_pos, s_grp_switch_flow};
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      side_reg[stage] <= side_reg[stage-1];
    end
  end

  assign {
    m_hit_valid,
    m_hit_lane_valid,
    m_hit_mark_valid,
    m_hit_start,
    m_hit_init,
    m_hit_switch,
    m_hit_switch_init
  } = ctrl_reg[STAGES-1];
  assign {m_hit_mark, m_hit_flow, m_hit_switch_pos, m_hit_switch_flow} = side_reg[STAGES-1];

  // Per-RAM enables, exposed for the checker
  wire [LANES*IMAGES*PARTS-1:0] ram_read;
  wire [LANES*IMAGES*PARTS-1:0] ram_write;

  genvar lane;
  genvar image;
  genvar part;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [           TR_W-1:0] token = s_grp_lane[lane*TR_W+:TR_W];

      // Write port, registered per lane to keep the fan-out to its own memories
      reg                        wr_valid_reg;
      reg                        wr_image_reg;
      reg  [                1:0] wr_part_reg;
      reg  [DICT_ADDR_WIDTH-1:0] wr_addr_reg;
      reg  [     WORD_PAR_W-1:0] wr_data_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          wr_valid_reg <= 1'b0;
        end else begin
          wr_valid_reg <= dict_wr_valid;
        end
      end

      always @(posedge clk) begin
        wr_image_reg <= dict_wr_image;
        wr_part_reg  <= dict_wr_part;
        wr_addr_reg  <= dict_wr_addr;
        wr_data_reg  <= dict_wr_data;
      end

      // Stage 1: address and image
      reg                             lookup_reg;
      reg                             image_reg;
      reg [PARTS*DICT_ADDR_WIDTH-1:0] index_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          lookup_reg <= 1'b0;
        end else begin
          lookup_reg <= s_grp_valid && s_grp_lane_valid[lane] && !token[NO_DICT_BIT];
        end
      end

      always @(posedge clk) begin
        image_reg <= token[IMAGE_BIT];
        index_reg <= token[PARTS*DICT_ADDR_WIDTH-1:0];
      end

      // Stage 2: memories
      wire [WORD_PAR_W-1:0] read_word[0:IMAGES*PARTS-1];

      for (image = 0; image < IMAGES; image = image + 1) begin : g_image
        for (part = 0; part < PARTS; part = part + 1) begin : g_part
          localparam RAM = (lane * IMAGES + image) * PARTS + part;
          localparam [0:0] IMAGE_ID = image;
          localparam [1:0] PART_ID = part;

          assign ram_read[RAM] = lookup_reg && image_reg == IMAGE_ID;
          assign ram_write[RAM] = wr_valid_reg && wr_image_reg == IMAGE_ID && wr_part_reg == PART_ID;

          tjw_ram_sp #(
              .ADDR_WIDTH(DICT_ADDR_WIDTH),
              .DATA_WIDTH(WORD_PAR_W)
          ) u_ram (
              .clk(clk),
              .en(ram_read[RAM] || ram_write[RAM]),
              .we(ram_write[RAM]),
              .addr (ram_write[RAM] ? wr_addr_reg : index_reg[part*DICT_ADDR_WIDTH+:DICT_ADDR_WIDTH]),
              .wdata(wr_data_reg),
              .rdata(read_word[image*PARTS+part])
          );
        end
      end

      reg lookup_read_reg;
      reg image_read_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          lookup_read_reg <= 1'b0;
        end else begin
          lookup_read_reg <= lookup_reg;
        end
      end

      always @(posedge clk) begin
        image_read_reg <= image_reg;
      end

      // Stage 3: words of the lane's image, parity, AND and level encoders.
      // The memories' read data arrives early in the cycle, so the whole
      // check fits behind it.
      wire [PARTS*WORD_PAR_W-1:0] words = image_read_reg ?
          {read_word[PARTS+2], read_word[PARTS+1], read_word[PARTS]} :
          {read_word[2], read_word[1], read_word[0]};

      wire [PARTS-1:0] bad_word;
      wire [WORD_W-1:0] clean_word[0:PARTS-1];

      for (part = 0; part < PARTS; part = part + 1) begin : g_check
        wire [WORD_PAR_W-1:0] word = words[part*WORD_PAR_W+:WORD_PAR_W];

        assign bad_word[part]   = ^word;
        assign clean_word[part] = bad_word[part] ? {WORD_W{1'b0}} : word[WORD_W-1:0];
      end

      wire [WORD_W-1:0] and_word = clean_word[0] & clean_word[1] & clean_word[2];

      reg  [ HIT_W-1:0] hit_reg;

      wire [ HIT_W-1:0] hit_next;

      genvar vector;
      for (vector = 0; vector < VECTORS; vector = vector + 1) begin : g_vector
        assign hit_next[4*vector+:4] = encode_vector(and_word[LEVELS*vector+:LEVELS]);
      end
      assign hit_next[`TJW_HIT_PARITY] = |bad_word;
      assign hit_next[`TJW_HIT_IMAGE]  = image_read_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          hit_reg <= {HIT_W{1'b0}};
        end else begin
          hit_reg <= lookup_read_reg ? hit_next : {HIT_W{1'b0}};
        end
      end

      assign m_hit_lane[lane*HIT_W+:HIT_W] = hit_reg;
    end
  endgenerate

endmodule
