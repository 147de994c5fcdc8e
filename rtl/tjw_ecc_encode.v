// Check bits of the dictionary's (80,72) Hsiao code

`include "tjw_defs.vh"
`include "tjw_ecc_columns.vh"

module tjw_ecc_encode (
    input  wire [ `TJW_WORD_W-1:0] data,
    output wire [`TJW_CHECK_W-1:0] check
);

  localparam WORD_W = `TJW_WORD_W;
  localparam CHECK_W = `TJW_CHECK_W;
  localparam [8*WORD_W-1:0] COLUMNS = `TJW_ECC_COLUMNS;

  // Data bits covered by one check bit
  function [WORD_W-1:0] row_mask;
    input integer row;
    integer column;
    begin
      for (column = 0; column < WORD_W; column = column + 1) begin
        row_mask[column] = COLUMNS[8*column+row];
      end
    end
  endfunction

  genvar row;
  generate
    for (row = 0; row < CHECK_W; row = row + 1) begin : g_check
      localparam [WORD_W-1:0] MASK = row_mask(row);
      assign check[row] = ^(data & MASK);
    end
  endgenerate

endmodule
