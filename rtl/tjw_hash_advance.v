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

  // Power-of-two steps, applied for each set bit of the count
  wire [31:0] partial[0:6];
  assign partial[0] = state_in;

  genvar step;
  genvar row;
  generate
    for (step = 0; step < 6; step = step + 1) begin : g_step
      localparam [1023:0] MATRIX = advance_matrix(POLY, 1 << step);
      wire [31:0] advanced;
      for (row = 0; row < 32; row = row + 1) begin : g_row
        assign advanced[row] = ^(MATRIX[row*32+:32] & partial[step]);
      end
      assign partial[step+1] = bytes[step] ? advanced : partial[step];
    end
  endgenerate

  assign state_out = partial[6];

endmodule
