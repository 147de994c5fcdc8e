// Eight CRC bytes at once, from the incoming state and the byte restarts

module tjw_hash_lookahead #(
    parameter [31:0] POLY = 32'hEDB88320
) (
    input  wire [ 31:0] state_in,
    input  wire [ 63:0] data_in,
    input  wire [  7:0] restart,
    input  wire [  7:0] state_live,
    // Only the bits of sources at least two bytes before a position are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 63:0] source_live,
    input  wire [ 63:0] restart_live,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [255:0] state_out
);

  localparam [31:0] INIT = 32'hFFFFFFFF;

  // Coefficients of every output row at one position, row r in bits
  // 104r+103:104r. Bits 31:0 of a row act on the carried state. Byte s acts
  // through bits 9s+39:9s+32, and bit 9s+40 adds the initial value where a
  // token starts at byte s, each advanced by its distance to the position.
  function [3327:0] position_coefficients;
    input [31:0] poly;
    input integer position;
    integer column;
    integer distance;
    integer bit_index;
    integer row;
    integer source;
    reg [31:0] value;
    reg [1023:0] matrix;
    begin
      position_coefficients = {104{32'd0}};
      for (distance = 1; distance <= position; distance = distance + 1) begin
        source = position - distance;
        for (column = 0; column < 32; column = column + 1) begin
          value = 32'd1 << column;
          for (bit_index = 0; bit_index < 8 * distance; bit_index = bit_index + 1) begin
            value = value[0] ? ((value >> 1) ^ poly) : (value >> 1);
          end
          for (row = 0; row < 32; row = row + 1) begin
            matrix[row*32+column] = value[row];
          end
        end
        for (row = 0; row < 32; row = row + 1) begin
          if (distance == position) begin
            position_coefficients[row*104+:32] = matrix[row*32+:32];
          end
          position_coefficients[row*104+32+9*source+:8] = matrix[row*32+:8];
          position_coefficients[row*104+40+9*source] = ^(matrix[row*32+:32] & INIT);
        end
      end
    end
  endfunction

  // The state after each byte is the xor of every byte since the last
  // restart, each advanced by its distance. We build it as one xor tree
  // rather than a byte-by-byte chain, so the depth grows with log2 of the
  // byte count. A restart enters as a single bit whose coefficients carry
  // the advanced initial value. The masks that drop what came before a
  // restart arrive ready-made from the stage before, and so do the masked
  // restart bits, which keep the start bits' fan-out out of the chains.
  genvar position;
  genvar source;
  genvar row;
  generate
    for (position = 1; position <= 8; position = position + 1) begin : g_position
      wire [103:0] operand;

      assign operand[31:0] = state_live[position-1] ? state_in : 32'd0;

      for (source = 0; source < 8; source = source + 1) begin : g_source
        if (source + 1 < position) begin : g_masked
          wire live = source_live[(position-1)*8+source];
          assign operand[32+9*source+:9] = {
            restart_live[(position-1)*8+source], live ? data_in[source*8+:8] : 8'd0
          };
        end else if (source + 1 == position) begin : g_next
          assign operand[32+9*source+:9] = {restart[source], data_in[source*8+:8]};
        end else begin : g_unused
          assign operand[32+9*source+:9] = 9'd0;
        end
      end

      localparam [3327:0] COEFFICIENTS = position_coefficients(POLY, position);
      for (row = 0; row < 32; row = row + 1) begin : g_row
        assign state_out[(position-1)*32+row] = ^(COEFFICIENTS[row*104+:104] & operand);
      end
    end
  endgenerate

endmodule
