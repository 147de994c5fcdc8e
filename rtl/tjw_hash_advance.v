// Matrix that advances a reflected CRC state over 0 to 63 zero bytes

module tjw_hash_advance #(
    parameter [31:0] POLY = 32'hEDB88320
) (
    input  wire [   5:0] bytes,
    output wire [1023:0] matrix
);

  // Row r in bits 32r+31:32r, column c is the state after 8 * count zero
  // bits starting from bit c alone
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

  wire [1023:0] table_entry[0:63];

  genvar count;
  generate
    for (count = 0; count < 64; count = count + 1) begin : g_count
      localparam [1023:0] ENTRY = advance_matrix(POLY, count);
      assign table_entry[count] = ENTRY;
    end
  endgenerate

  assign matrix = table_entry[bytes];

endmodule
