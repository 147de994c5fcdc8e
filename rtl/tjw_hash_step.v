// One byte of a reflected CRC, or a restart from the initial value

module tjw_hash_step #(
    parameter [31:0] POLY = 32'hEDB88320
) (
    input  wire [31:0] state_in,
    input  wire [ 7:0] data_in,
    input  wire        restart,
    output wire [31:0] state_out
);

  localparam [31:0] INIT = 32'hFFFFFFFF;

  // Column c is the state after eight zero bits starting from bit c alone
  function [1023:0] byte_matrix;
    input [31:0] poly;
    integer column;
    integer row;
    integer bit_index;
    reg [31:0] value;
    begin
      byte_matrix = {1024{1'b0}};
      for (column = 0; column < 32; column = column + 1) begin
        value = 32'd1 << column;
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          value = value[0] ? ((value >> 1) ^ poly) : (value >> 1);
        end
        for (row = 0; row < 32; row = row + 1) begin
          byte_matrix[row*32+column] = value[row];
        end
      end
    end
  endfunction

  localparam [1023:0] MATRIX = byte_matrix(POLY);

  wire [31:0] mixed = (restart ? INIT : state_in) ^ {24'd0, data_in};

  genvar row;
  generate
    for (row = 0; row < 32; row = row + 1) begin : g_row
      assign state_out[row] = ^(MATRIX[row*32+:32] & mixed);
    end
  endgenerate

endmodule
