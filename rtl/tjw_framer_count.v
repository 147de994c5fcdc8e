// Number of set bits below each position of a 32-bit vector, in five
// levels of adders
module tjw_framer_count (
    input  wire [ 31:0] bits,
    output wire [197:0] below
);

  reg [5:0] level[0:5][0:32];
  integer i, k;

  always @* begin
    level[0][0] = 6'd0;
    for (i = 1; i <= 32; i = i + 1) begin
      level[0][i] = {5'd0, bits[i-1]};
    end
    for (k = 0; k < 5; k = k + 1) begin
      for (i = 0; i <= 32; i = i + 1) begin
        level[k+1][i] = i >= (1 << k) ? level[k][i] + level[k][i-(1<<k)] : level[k][i];
      end
    end
  end

  genvar n;
  generate
    for (n = 0; n <= 32; n = n + 1) begin : g_below
      assign below[6*n+:6] = level[5][n];
    end
  endgenerate

endmodule
