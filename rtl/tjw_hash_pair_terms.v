// One slot's share in a bigram hash, as first and as second token of the pair

module tjw_hash_pair_terms #(
    parameter [31:0] POLY  = 32'hEDB88320,
    parameter        WIDTH = 11
) (
    input  wire [     31:0] state,
    input  wire [     15:0] length,
    output wire [WIDTH-1:0] first,
    output wire [WIDTH-1:0] second
);

  localparam INPUTS = 48;
  localparam ROW_W = INPUTS + 1;

  // The token's hash is the state run over the two length bytes and
  // inverted, and the pair's CRC runs over both hashes and two 0xFF bytes.
  // Both are affine, so each output bit is an xor of state and length bits
  // plus a constant. Row r in bits ROW_W*r+ROW_W-1:ROW_W*r holds the
  // coefficients of {length, state} and, in its top bit, the constant. The
  // first token's rows carry the pair's constant and the second's carry
  // none, so the xor of the two shares is the pair's hash.
  function [WIDTH*ROW_W-1:0] share_rows;
    input [31:0] poly;
    input second_token;
    integer column;
    integer byte_index;
    integer bit_index;
    integer row;
    reg [INPUTS-1:0] operand;
    reg [31:0] value;
    reg [31:0] token_hash;
    reg [31:0] no_token;
    reg [7:0] data;
    reg [WIDTH-1:0] zero_share;
    reg [WIDTH-1:0] share;
    begin
      share_rows = {(WIDTH * ROW_W) {1'b0}};
      zero_share = {WIDTH{1'b0}};

      // The second token's share leaves out the hash of two zero hashes
      no_token   = 32'd0;
      if (second_token) begin
        no_token = 32'hFFFFFFFF;
        for (byte_index = 0; byte_index < 10; byte_index = byte_index + 1) begin
          no_token = no_token ^ ((byte_index < 8) ? 32'd0 : 32'd255);
          for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
            no_token = no_token[0] ? ((no_token >> 1) ^ poly) : (no_token >> 1);
          end
        end
        no_token = ~no_token;
      end

      // Column INPUTS is the all-zero operand, which gives the constant
      for (column = INPUTS; column >= 0; column = column - 1) begin
        operand = (column == INPUTS) ? {INPUTS{1'b0}} : ({{(INPUTS - 1) {1'b0}}, 1'b1} << column);

        value   = operand[31:0];
        for (byte_index = 0; byte_index < 2; byte_index = byte_index + 1) begin
          value = value ^ {24'd0, operand[32+8*byte_index+:8]};
          for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
            value = value[0] ? ((value >> 1) ^ poly) : (value >> 1);
          end
        end
        token_hash = ~value;

        value = 32'hFFFFFFFF;
        for (byte_index = 0; byte_index < 10; byte_index = byte_index + 1) begin
          if (byte_index < 4) begin
            data = second_token ? 8'd0 : token_hash[8*byte_index+:8];
          end else if (byte_index < 8) begin
            data = second_token ? token_hash[8*(byte_index-4)+:8] : 8'd0;
          end else begin
            data = 8'hFF;
          end
          value = value ^ {24'd0, data};
          for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
            value = value[0] ? ((value >> 1) ^ poly) : (value >> 1);
          end
        end
        value = ~value ^ no_token;
        share = value[WIDTH-1:0];

        if (column == INPUTS) begin
          zero_share = share;
        end
        for (row = 0; row < WIDTH; row = row + 1) begin
          if (column == INPUTS) begin
            share_rows[row*ROW_W+INPUTS] = share[row];
          end else begin
            share_rows[row*ROW_W+column] = share[row] ^ zero_share[row];
          end
        end
      end
    end
  endfunction

  localparam [WIDTH*ROW_W-1:0] FIRST_ROWS = share_rows(POLY, 1'b0);
  localparam [WIDTH*ROW_W-1:0] SECOND_ROWS = share_rows(POLY, 1'b1);

  wire [ROW_W-1:0] operand = {1'b1, length, state};

  genvar row;
  generate
    for (row = 0; row < WIDTH; row = row + 1) begin : g_row
      assign first[row]  = ^(FIRST_ROWS[row*ROW_W+:ROW_W] & operand);
      assign second[row] = ^(SECOND_ROWS[row*ROW_W+:ROW_W] & operand);
    end
  endgenerate

endmodule
