// Exclusive prefix count of the set lanes of a mask

`include "tjw_defs.vh"

module tjw_normalizer_count #(
    parameter LANES = 32
) (
    input  wire [               LANES-1:0] mask,
    output reg  [(LANES+1)*`TJW_POS_W-1:0] prefix
);

  localparam POS_W = `TJW_POS_W;

  integer i;
  integer d;

  always @* begin
    prefix = {((LANES + 1) * POS_W) {1'b0}};
    for (i = 1; i <= LANES; i = i + 1) begin
      prefix[i*POS_W+:POS_W] = {{(POS_W - 1) {1'b0}}, mask[i-1]};
    end
    for (d = 1; d <= LANES; d = d * 2) begin
      for (i = LANES; i >= d; i = i - 1) begin
        prefix[i*POS_W+:POS_W] = prefix[i*POS_W+:POS_W] + prefix[(i-d)*POS_W+:POS_W];
      end
    end
  end

endmodule
