// Decoder of the dictionary's (80,72) Hsiao code. The syndrome is the
// stored check bits against those recomputed from the data. A syndrome equal
// to one column flips that bit back, and any other non-zero syndrome marks
// the word uncorrectable with its bits passed through unchanged.

`include "tjw_defs.vh"
`include "tjw_ecc_columns.vh"

module tjw_ecc_decode (
    input  wire [    `TJW_CODE_W-1:0] codeword,
    output wire [`TJW_SYNDROME_W-1:0] syndrome,
    output wire                       corrected,
    output wire                       uncorrectable,
    output wire [    `TJW_WORD_W-1:0] corrected_data,
    output wire [    `TJW_CODE_W-1:0] corrected_codeword
);

  localparam WORD_W = `TJW_WORD_W;
  localparam CHECK_W = `TJW_CHECK_W;
  localparam CODE_W = `TJW_CODE_W;
  localparam [8*WORD_W-1:0] COLUMNS = `TJW_ECC_COLUMNS;

  wire [CHECK_W-1:0] check;

  tjw_ecc_encode u_encode (
      .data (codeword[WORD_W-1:0]),
      .check(check)
  );

  assign syndrome = check ^ codeword[CODE_W-1:WORD_W];

  // One compare per codeword bit
  wire [CODE_W-1:0] flip;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WORD_W; bit_index = bit_index + 1) begin : g_data
      assign flip[bit_index] = syndrome == COLUMNS[8*bit_index+:8];
    end
    for (bit_index = 0; bit_index < CHECK_W; bit_index = bit_index + 1) begin : g_check
      localparam [CHECK_W-1:0] COLUMN = 1 << bit_index;
      assign flip[WORD_W+bit_index] = syndrome == COLUMN;
    end
  endgenerate

  assign corrected = |flip;
  assign uncorrectable = syndrome != {CHECK_W{1'b0}} && !corrected;
  assign corrected_codeword = codeword ^ flip;
  assign corrected_data = corrected_codeword[WORD_W-1:0];

endmodule
