// Packs the surviving lanes of a beat to the front, given their prefix counts

`include "tjw_defs.vh"

module tjw_normalizer_compact #(
    parameter LANES = 32
) (
    input  wire [               LANES*8-1:0] in_data,
    input  wire [                 LANES-1:0] in_alive,
    input  wire [  (LANES+1)*`TJW_POS_W-1:0] in_prefix,
    input  wire [      LANES*`TJW_SEC_W-1:0] in_section,
    input  wire [                 LANES-1:0] in_image,
    input  wire [                 LANES-1:0] in_no_dict,
    input  wire [`TJW_MARKERS*`TJW_MK_W-1:0] in_mark,
    output reg  [               LANES*8-1:0] out_data,
    output reg  [      LANES*`TJW_SEC_W-1:0] out_section,
    output reg  [                 LANES-1:0] out_image,
    output reg  [                 LANES-1:0] out_no_dict,
    output wire [            `TJW_POS_W-1:0] out_count,
    output reg  [`TJW_MARKERS*`TJW_MK_W-1:0] out_mark
);

  localparam SEC_W = `TJW_SEC_W;
  localparam POS_W = `TJW_POS_W;
  localparam MK_W = `TJW_MK_W;

  reg     [POS_W-1:0] mark_pos;
  integer             i;
  integer             j;
  integer             m;

  assign out_count = in_prefix[LANES*POS_W+:POS_W];

  // Lane j takes the survivor whose prefix count is j
  always @* begin
    out_data    = {(LANES * 8) {1'b0}};
    out_section = {(LANES * SEC_W) {1'b0}};
    out_image   = {LANES{1'b0}};
    out_no_dict = {LANES{1'b0}};
    for (j = 0; j < LANES; j = j + 1) begin
      for (i = j; i < LANES; i = i + 1) begin
        if (in_alive[i] && (in_prefix[i*POS_W+:POS_W] == j[POS_W-1:0])) begin
          out_data[j*8+:8]            = in_data[i*8+:8];
          out_section[j*SEC_W+:SEC_W] = in_section[i*SEC_W+:SEC_W];
          out_image[j]                = in_image[i];
          out_no_dict[j]              = in_no_dict[i];
        end
      end
    end
  end

  // Markers count surviving lanes
  always @* begin
    out_mark = in_mark;
    for (m = 0; m < `TJW_MARKERS; m = m + 1) begin
      mark_pos = in_mark[m*MK_W+:POS_W];
      if (mark_pos > LANES[POS_W-1:0]) begin
        mark_pos = LANES[POS_W-1:0];
      end
      out_mark[m*MK_W+:POS_W] = in_prefix[mark_pos*POS_W+:POS_W];
    end
  end

endmodule
