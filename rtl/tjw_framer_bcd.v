// Ten BCD digits to binary, modulo 2^32
module tjw_framer_bcd (
    input  wire [39:0] bcd,
    output wire [31:0] binary
);

  assign binary = {28'd0, bcd[3:0]} + {28'd0, bcd[7:4]} * 32'd10 + {28'd0, bcd[11:8]} * 32'd100 +
      {28'd0, bcd[15:12]} * 32'd1000 + {28'd0, bcd[19:16]} * 32'd10000 +
      {28'd0, bcd[23:20]} * 32'd100000 + {28'd0, bcd[27:24]} * 32'd1000000 +
      {28'd0, bcd[31:28]} * 32'd10000000 + {28'd0, bcd[35:32]} * 32'd100000000 +
      {28'd0, bcd[39:36]} * 32'd1000000000;

endmodule
