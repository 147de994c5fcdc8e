// Advances a reflected CRC state over 0 to 63 zero bytes

module tjw_hash_advance #(
    parameter [31:0] POLY = 32'hEDB88320
) (
    input  wire [31:0] state_in,
    input  wire [ 5:0] bytes,
    output wire [31:0] state_out
);

  // Column c is the state after 8 * count zero bits starting from bit c alone
  function [1023:0] advance_matrix;
    input [31:0] poly;
    input integer count;
    integer column;
    integer row;
    integer bit_index;
    reg [31:0] value;
    begin
      advance_matrix = {1024{1'b0}};
      for (column = 0; column < 32; column = column + 1) begin
        value = 32'd1 << column;
        for (bit_index = 0; bit_index < 8 * count; bit_index = bit_index + 1) begin
          value = value[0] ? ((value >> 1) ^ poly) : (value >> 1);
        end
        for (row = 0; row < 32; row = row + 1) begin
          advance_matrix[row*32+column] = value[row];
        end
      end
    end
  endfunction

  // Two table steps: 0 to 7 bytes, then 0 to 7 times eight bytes. Every
  // candidate of a step is its own xor tree and the count only picks one,
  // which is about half the depth of a binary ladder of six steps.
  wire [31:0] near[0:7];
  wire [31:0] far[0:7];
  wire [31:0] partial = near[bytes[2:0]];

  genvar count;
  genvar row;
  generate
    for (count = 0; count < 8; count = count + 1) begin : g_count
      localparam [1023:0] NEAR = advance_matrix(POLY, count);
      localparam [1023:0] FAR = advance_matrix(POLY, 8 * count);
      for (row = 0; row < 32; row = row + 1) begin : g_row
        assign near[count][row] = ^(NEAR[row*32+:32] & state_in);
        assign far[count][row]  = ^(FAR[row*32+:32] & partial);
      end
    end
  endgenerate

  assign state_out = far[bytes[5:3]];

endmodule
