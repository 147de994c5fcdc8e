// Kept bytes of a beat packed by rank, the bytes after its last line feed
// packed on their own, and the number of kept bytes before its first line feed

`include "tjw_defs.vh"

module tjw_framer_bytes (
    input  wire [    `TJW_DATA_W-1:0] in_data,
    input  wire [`TJW_BEAT_BYTES-1:0] in_keep,
    output reg  [    `TJW_DATA_W-1:0] compact,
    output wire [                5:0] count,
    output reg  [    `TJW_DATA_W-1:0] last_compact,
    output wire [                5:0] last_count,
    output wire [                5:0] first_count
);

  wire [197:0] keep_below;
  reg  [  5:0] rank;
  integer i, j;

  tjw_framer_count u_keep (
      .bits (in_keep),
      .below(keep_below)
  );

  always @* begin
    compact = {`TJW_DATA_W{1'b0}};
    for (i = 0; i < 32; i = i + 1) begin
      rank = keep_below[6*i+:6];
      for (j = 0; j < 32; j = j + 1) begin
        compact[8*j+:8] = compact[8*j+:8] |
            ({8{in_keep[i] && {26'd0, rank} == j}} & in_data[8*i+:8]);
      end
    end
  end

  // The last line packed on its own, and the length of the first line
  reg  [ 31:0] lf_lanes;
  reg  [ 31:0] last_lanes;
  reg  [  4:0] last_lf_lane;
  reg  [  4:0] first_lf_lane;
  reg  [  5:0] last_rank;
  wire [197:0] last_below;

  always @* begin
    first_lf_lane = 5'd0;
    last_lf_lane  = 5'd0;
    for (i = 0; i < 32; i = i + 1) begin
      lf_lanes[i] = in_keep[i] && in_data[8*i+:8] == 8'h0a;
    end
    for (i = 31; i >= 0; i = i - 1) begin
      if (lf_lanes[i]) begin
        first_lf_lane = i[4:0];
      end
    end
    for (i = 0; i < 32; i = i + 1) begin
      if (lf_lanes[i]) begin
        last_lf_lane = i[4:0];
      end
    end
    for (i = 0; i < 32; i = i + 1) begin
      last_lanes[i] = in_keep[i] && lf_lanes != 32'd0 && i > last_lf_lane;
    end
  end

  tjw_framer_count u_last_keep (
      .bits (last_lanes),
      .below(last_below)
  );

  always @* begin
    last_compact = {`TJW_DATA_W{1'b0}};
    for (i = 0; i < 32; i = i + 1) begin
      last_rank = last_below[6*i+:6];
      for (j = 0; j < 32; j = j + 1) begin
        last_compact[8*j+:8] = last_compact[8*j+:8] |
            ({8{last_lanes[i] && {26'd0, last_rank} == j}} & in_data[8*i+:8]);
      end
    end
  end

  assign count = keep_below[6*32+:6];
  assign last_count = last_below[6*32+:6];
  assign first_count = lf_lanes != 32'd0 ? keep_below[6*first_lf_lane+:6] : keep_below[6*32+:6];

endmodule
