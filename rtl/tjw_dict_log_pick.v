// Error log candidate of one cycle, from the lowest copy of the more severe mask

`include "tjw_defs.vh"

module tjw_dict_log_pick #(
    parameter LANES           = 8,
    parameter DICT_ADDR_WIDTH = 11,
    parameter SOURCE          = `TJW_ECC_SOURCE_LOOKUP,
    // One image and address per copy, or 1 when every copy has the same
    parameter PLACES          = `TJW_PARTS * LANES
) (
    input  wire [                `TJW_PARTS*LANES-1:0] low_mask,
    input  wire [                `TJW_PARTS*LANES-1:0] high_mask,
    input  wire [                 `TJW_ECC_KIND_W-1:0] low_kind,
    input  wire [                          PLACES-1:0] place_image,
    input  wire [`TJW_PARTS*LANES*`TJW_SYNDROME_W-1:0] copy_syndrome,
    input  wire [          PLACES*DICT_ADDR_WIDTH-1:0] place_addr,
    output wire                                        valid,
    output wire                                        multiple,
    output wire [                      `TJW_LOG_W-1:0] entry
);

  localparam PARTS = `TJW_PARTS;
  localparam COPIES = PARTS * LANES;
  localparam SYNDROME_W = `TJW_SYNDROME_W;
  localparam ADDR_W = DICT_ADDR_WIDTH;

  wire [COPIES-1:0] errors = low_mask | high_mask;

  assign valid    = |errors;
  assign multiple = |(errors & (errors - 1'b1));

  // Lowest copy of each mask, then of the more severe one. Both are found
  // side by side to keep the severity test off the front of the path.
  reg     [COPIES-1:0] first_low;
  reg     [COPIES-1:0] first_high;
  reg                  below_low;
  reg                  below_high;
  integer              index;

  always @* begin
    below_low  = 1'b0;
    below_high = 1'b0;
    for (index = 0; index < COPIES; index = index + 1) begin
      first_low[index] = low_mask[index] && !below_low;
      first_high[index] = high_mask[index] && !below_high;
      below_low = below_low || low_mask[index];
      below_high = below_high || high_mask[index];
    end
  end

  wire                     from_high = |high_mask;
  wire    [    COPIES-1:0] lowest = from_high ? first_high : first_low;

  reg     [           2:0] lane;
  reg     [           1:0] part;
  reg     [SYNDROME_W-1:0] syndrome;

  integer                  lane_index;
  integer                  part_index;
  integer                  copy;

  always @* begin
    lane = 3'd0;
    part = 2'd0;
    syndrome = {SYNDROME_W{1'b0}};
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      for (part_index = 0; part_index < PARTS; part_index = part_index + 1) begin
        copy = PARTS * lane_index + part_index;
        lane = lane | (lane_index[2:0] & {3{lowest[copy]}});
        part = part | (part_index[1:0] & {2{lowest[copy]}});
        syndrome = syndrome | (copy_syndrome[copy*SYNDROME_W+:SYNDROME_W] & {SYNDROME_W{lowest[copy]}});
      end
    end
  end

  // Image and address of the picked copy
  wire              image;
  wire [ADDR_W-1:0] addr;

  generate
    if (PLACES == 1) begin : g_one_place
      assign image = place_image;
      assign addr  = place_addr;
    end else begin : g_copy_places
      reg                  copy_image;
      reg     [ADDR_W-1:0] copy_addr;
      integer              place;

      always @* begin
        copy_image = 1'b0;
        copy_addr  = {ADDR_W{1'b0}};
        for (place = 0; place < PLACES; place = place + 1) begin
          copy_image = copy_image | (place_image[place] & lowest[place]);
          copy_addr  = copy_addr | (place_addr[place*ADDR_W+:ADDR_W] & {ADDR_W{lowest[place]}});
        end
      end

      assign image = copy_image;
      assign addr  = copy_addr;
    end
  endgenerate

  assign entry[`TJW_LOG_KIND] = from_high ? `TJW_ECC_KIND_UNCORRECTABLE : low_kind;
  assign entry[`TJW_LOG_SOURCE] = SOURCE;
  assign entry[`TJW_LOG_LANE] = lane;
  assign entry[`TJW_LOG_IMAGE] = image;
  assign entry[`TJW_LOG_PART] = part;
  assign entry[`TJW_LOG_SYNDROME] = syndrome;

  generate
    if (ADDR_W < `TJW_ECC_ADDR_W) begin : g_addr_pad
      assign entry[`TJW_LOG_ADDR] = {{(`TJW_ECC_ADDR_W - ADDR_W) {1'b0}}, addr};
    end else begin : g_addr_direct
      assign entry[`TJW_LOG_ADDR] = addr;
    end
  endgenerate

endmodule
