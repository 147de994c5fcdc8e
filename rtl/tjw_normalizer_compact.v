// Some steps of the compaction network that packs the surviving lanes of a
// beat to the front. Every survivor carries the number of dead lanes before it
// and moves down by one bit of that distance per step, from the lowest bit.
// Survivors keep their order and the distances never shrink along the beat,
// so no two of them meet in a step. The moves of the first PRESET steps can
// come in ready made, found ahead of a register from the flags and distances
// alone, so that those steps do not wait for the moves before them.

`include "tjw_defs.vh"

module tjw_normalizer_compact #(
    parameter LANES   = 32,
    parameter FIRST   = 0,
    parameter STEPS   = 5,
    parameter TAG_W   = 1,
    parameter PRESET  = 0,
    parameter MOVES_W = (PRESET > 0) ? PRESET : 1
) (
    input  wire [         LANES*8-1:0] in_data,
    input  wire [LANES*`TJW_SEC_W-1:0] in_section,
    input  wire [           LANES-1:0] in_image,
    input  wire [           LANES-1:0] in_no_dict,
    input  wire [           LANES-1:0] in_alive,
    input  wire [LANES*`TJW_POS_W-1:0] in_distance,
    input  wire [     LANES*TAG_W-1:0] in_tag,
    input  wire [   LANES*MOVES_W-1:0] in_stay,
    input  wire [   LANES*MOVES_W-1:0] in_take,
    output reg  [         LANES*8-1:0] out_data,
    output reg  [LANES*`TJW_SEC_W-1:0] out_section,
    output reg  [           LANES-1:0] out_image,
    output reg  [           LANES-1:0] out_no_dict,
    output reg  [           LANES-1:0] out_alive,
    output reg  [LANES*`TJW_POS_W-1:0] out_distance,
    output reg  [     LANES*TAG_W-1:0] out_tag
);

  localparam SEC_W = `TJW_SEC_W;
  localparam POS_W = `TJW_POS_W;
  localparam ITEM_W = 8 + SEC_W + 2 + POS_W + 1 + TAG_W;

  // Item fields
  localparam I_SECTION = 8;
  localparam I_IMAGE = I_SECTION + SEC_W;
  localparam I_NO_DICT = I_IMAGE + 1;
  localparam I_SHIFT = I_NO_DICT + 1;
  localparam I_VALID = I_SHIFT + POS_W;
  localparam I_TAG = I_VALID + 1;

  reg     [LANES*ITEM_W-1:0] item;
  reg     [LANES*ITEM_W-1:0] moved;
  reg                        stay;
  reg                        take;
  integer                    i;
  integer                    s;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      item[i*ITEM_W+:ITEM_W] = {
        in_tag[i*TAG_W+:TAG_W],
        in_alive[i],
        in_distance[i*POS_W+:POS_W],
        in_no_dict[i],
        in_image[i],
        in_section[i*SEC_W+:SEC_W],
        in_data[i*8+:8]
      };
    end
    for (s = FIRST; s < FIRST + STEPS; s = s + 1) begin
      moved = {(LANES * ITEM_W) {1'b0}};
      for (i = 0; i < LANES; i = i + 1) begin
        if (s < FIRST + PRESET) begin
          stay = in_stay[(s-FIRST)*LANES+i];
          take = in_take[(s-FIRST)*LANES+i];
        end else begin
          stay = item[i*ITEM_W+I_VALID] && !item[i*ITEM_W+I_SHIFT+s];
          take = (i + (1 << s) < LANES) && item[(i+(1<<s))*ITEM_W+I_VALID] &&
              item[(i+(1<<s))*ITEM_W+I_SHIFT+s];
        end
        if (stay) begin
          moved[i*ITEM_W+:ITEM_W] = item[i*ITEM_W+:ITEM_W];
        end
        if ((i + (1 << s) < LANES) && take) begin
          moved[i*ITEM_W+:ITEM_W] = item[(i+(1<<s))*ITEM_W+:ITEM_W];
        end
      end
      item = moved;
    end
    for (i = 0; i < LANES; i = i + 1) begin
      out_data[i*8+:8]             = item[i*ITEM_W+:8];
      out_section[i*SEC_W+:SEC_W]  = item[i*ITEM_W+I_SECTION+:SEC_W];
      out_image[i]                 = item[i*ITEM_W+I_IMAGE];
      out_no_dict[i]               = item[i*ITEM_W+I_NO_DICT];
      out_distance[i*POS_W+:POS_W] = item[i*ITEM_W+I_SHIFT+:POS_W];
      out_alive[i]                 = item[i*ITEM_W+I_VALID];
      out_tag[i*TAG_W+:TAG_W]      = item[i*ITEM_W+I_TAG+:TAG_W];
    end
  end

endmodule
