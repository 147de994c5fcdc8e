// Tables over the first LENGTH bytes of a packed byte string, enough to
// fold any header-line or chunk-size-line state over those bytes without
// walking them. With OFFSETS set, the name and value matches are given for
// every position the carried match may have reached; else for the line start.

`include "tjw_defs.vh"
`include "tjw_framer.vh"

module tjw_framer_scan #(
    parameter OFFSETS = 1
) (
    input  wire [   `TJW_DATA_W-1:0] bytes,
    input  wire [               5:0] length,
    output wire [`TJW_FR_SCAN_W-1:0] tables
);

  // Name up to the first colon
  reg        has_colon;
  reg [ 5:0] colon;
  reg        name_empty;
  reg        name_cr;
  reg [ 5:0] name_count;
  reg [14:0] name_length;
  reg [17:0] name_encoding;
  reg [12:0] name_type;
  reg [ 4:0] name_host;
  reg        all_cr;
  reg        any_cr;

  // Content-Length digits
  reg        lead_all;
  reg        lead_rest_blank;
  reg [ 5:0] lead_count;
  reg [39:0] lead_bcd;
  reg [ 3:0] lead_digits;
  reg        all_blank;
  reg        first_digit;
  reg        first_all;
  reg        first_rest_blank;
  reg [39:0] first_bcd;
  reg [ 3:0] first_digits;

  // Transfer-Encoding codings
  reg        has_comma;
  reg [ 5:0] comma_match;
  reg        comma_mismatch;
  reg        comma_pending;
  reg [ 5:0] te_letters;
  reg        te_cr_before;
  reg        te_cr_after;
  reg        te_cr_between;
  reg [ 7:0] te_match;

  // Content-Type media type
  reg        has_semi;
  reg [ 5:0] ct_letters;
  reg        ct_cr_before;
  reg        ct_cr_after;
  reg        ct_cr_between;
  reg        ct_cr_past_semi;
  reg [33:0] ct_match;

  // Chunk size
  reg        hex_all;
  reg        hex_term;
  reg [ 5:0] hex_count;
  reg [31:0] hex_value;
  reg [ 3:0] hex_digits;

  assign tables = {`TJW_FR_SCAN_FIELDS};

  localparam [8*14-1:0] NAME_LENGTH = "content-length";
  localparam [8*17-1:0] NAME_ENCODING = "transfer-encoding";
  localparam [8*12-1:0] NAME_TYPE = "content-type";
  localparam [8*4-1:0] NAME_HOST = "host";
  localparam [8*7-1:0] VALUE_CHUNKED = "chunked";
  localparam [8*8-1:0] CHUNKED_PADDED = {VALUE_CHUNKED, 8'h00};
  localparam [8*33-1:0] VALUE_FORM = "application/x-www-form-urlencoded";

  // Byte classes
  reg [7:0] lower [0:31];
  reg [3:0] nibble[0:31];
  reg [31:0] valid, cr, blank, digit, hex, letter, colon_at, comma_at, semi_at, nonzero;
  integer i, j, m;

  always @* begin
    for (i = 0; i < 32; i = i + 1) begin
      lower[i] = bytes[8*i+:8];
      if (lower[i] >= 8'h41 && lower[i] <= 8'h5a) begin
        lower[i] = lower[i] | 8'h20;
      end
      valid[i] = i < length;
      cr[i] = valid[i] && bytes[8*i+:8] == 8'h0d;
      blank[i] = valid[i] && (bytes[8*i+:8] == 8'h20 || bytes[8*i+:8] == 8'h09);
      digit[i] = valid[i] && bytes[8*i+:8] >= 8'h30 && bytes[8*i+:8] <= 8'h39;
      hex[i] = digit[i] || (valid[i] && lower[i] >= 8'h61 && lower[i] <= 8'h66);
      nibble[i] = digit[i] ? bytes[8*i+:4] : lower[i][3:0] + 4'd9;
      nonzero[i] = hex[i] && nibble[i] != 4'd0;
      letter[i] = valid[i] && !cr[i] && !blank[i];
      colon_at[i] = valid[i] && bytes[8*i+:8] == 8'h3a;
      comma_at[i] = valid[i] && bytes[8*i+:8] == 8'h2c;
      semi_at[i] = valid[i] && bytes[8*i+:8] == 8'h3b;
    end
  end

  // Index of the lowest set bit, or NONE
  function [5:0] first_one;
    input [31:0] v;
    input [5:0] none;
    reg [31:0] low;
    begin
      low = v & (~v + 32'd1);
      first_one = {
        1'b0,
        |(low & 32'hffff0000),
        |(low & 32'hff00ff00),
        |(low & 32'hf0f0f0f0),
        |(low & 32'hcccccccc),
        |(low & 32'haaaaaaaa)
      };
      if (v == 32'd0) begin
        first_one = none;
      end
    end
  endfunction

  function [5:0] last_one;
    input [31:0] v;
    reg [31:0] flipped;
    integer b;
    begin
      for (b = 0; b < 32; b = b + 1) begin
        flipped[b] = v[31-b];
      end
      last_one = 6'd31 - first_one(flipped, 6'd31);
    end
  endfunction

  // Positions below X
  function [31:0] below;
    input [5:0] x;
    begin
      below = x[5] ? 32'hffffffff : (32'd1 << x[4:0]) - 32'd1;
    end
  endfunction

  wire [197:0] letter_below;
  wire [197:0] plain_below;

  tjw_framer_count u_letters (
      .bits (letter),
      .below(letter_below)
  );

  tjw_framer_count u_plain (
      .bits (valid & ~cr),
      .below(plain_below)
  );

  // Name
  reg [5:0] name_end;
  reg       same_name;

  always @* begin
    has_colon = colon_at != 32'd0;
    colon = first_one(colon_at, 6'd0);
    name_end = has_colon ? colon : length;
    name_empty = name_end == 6'd0;
    name_cr = (cr & below(name_end)) != 32'd0;
    name_count = name_end[5] ? plain_below[6*32+:6] : plain_below[6*name_end[4:0]+:6];
    all_cr = (valid & ~cr) == 32'd0;
    any_cr = cr != 32'd0;
    name_length = 15'd0;
    name_encoding = 18'd0;
    name_type = 13'd0;
    name_host = 5'd0;
    for (m = 0; m <= 17; m = m + 1) begin
      if (OFFSETS != 0 || m == 0) begin
        if (m <= 14) begin
          same_name = m + {26'd0, name_end} <= 14;
          for (i = 0; i < 14; i = i + 1) begin
            if (i < name_end && i + m < 14 && lower[i] != NAME_LENGTH[8*(13-i-m)+:8]) begin
              same_name = 1'b0;
            end
          end
          name_length[m] = same_name || name_end == 6'd0;
        end
        same_name = m + {26'd0, name_end} <= 17;
        for (i = 0; i < 17; i = i + 1) begin
          if (i < name_end && i + m < 17 && lower[i] != NAME_ENCODING[8*(16-i-m)+:8]) begin
            same_name = 1'b0;
          end
        end
        name_encoding[m] = same_name || name_end == 6'd0;
        if (m <= 12) begin
          same_name = m + {26'd0, name_end} <= 12;
          for (i = 0; i < 12; i = i + 1) begin
            if (i < name_end && i + m < 12 && lower[i] != NAME_TYPE[8*(11-i-m)+:8]) begin
              same_name = 1'b0;
            end
          end
          name_type[m] = same_name || name_end == 6'd0;
        end
        if (m <= 4) begin
          same_name = m + {26'd0, name_end} <= 4;
          for (i = 0; i < 4; i = i + 1) begin
            if (i < name_end && i + m < 4 && lower[i] != NAME_HOST[8*(3-i-m)+:8]) begin
              same_name = 1'b0;
            end
          end
          name_host[m] = same_name || name_end == 6'd0;
        end
      end
    end
  end

  // Content-Length digits, from a run already going and from the first digit
  reg [31:0] other;
  reg [31:0] zero_digit;
  reg [ 5:0] first_at;
  reg [ 5:0] run_end;
  reg [ 5:0] lead_zero_end;
  reg [ 5:0] first_zero_end;

  always @* begin
    other = valid & ~blank & ~cr;
    for (i = 0; i < 32; i = i + 1) begin
      zero_digit[i] = digit[i] && bytes[8*i+:8] == 8'h30;
    end
    lead_count = first_one(valid & ~digit, length);
    lead_all = lead_count == length;
    lead_rest_blank = (other & ~below(lead_count)) == 32'd0;
    first_at = first_one(other, length);
    all_blank = first_at == length;
    first_digit = (digit & other & ~below(first_at) & below(first_at + 6'd1)) != 32'd0;
    run_end = first_one(valid & ~digit & ~below(first_at), length);
    first_all = run_end == length;
    first_rest_blank = (other & ~below(run_end)) == 32'd0;
    lead_zero_end = first_one(digit & ~zero_digit & below(lead_count), lead_count);
    first_zero_end = first_one(digit & ~zero_digit & ~below(first_at) & below(run_end), run_end);
    lead_digits = lead_count - lead_zero_end > 6'd15 ? 4'd15 : lead_count[3:0] - lead_zero_end[3:0];
    first_digits = run_end - first_zero_end > 6'd15 ? 4'd15 : run_end[3:0] - first_zero_end[3:0];

    // Last ten digits of each run, lowest digit at the bottom
    lead_bcd = 40'd0;
    first_bcd = 40'd0;
    for (i = 0; i < 32; i = i + 1) begin
      for (j = 0; j < 10; j = j + 1) begin
        lead_bcd[4*j+:4] = lead_bcd[4*j+:4] |
            ({4{i + j + 1 == {26'd0, lead_count}}} & bytes[8*i+:4]);
        first_bcd[4*j+:4] = first_bcd[4*j+:4] |
            ({4{i + j + 1 == {26'd0, run_end} && i >= {26'd0, first_at}}} & bytes[8*i+:4]);
      end
    end
  end

  // Letters packed in order, for the value matches
  reg [7:0] letter_list[0:31];
  reg [5:0] rank;
  reg [5:0] last_comma;
  reg [31:0] after_comma;
  reg [5:0] comma_rank;
  reg [5:0] segment_rank;
  reg [2:0] chunked_byte;
  reg [5:0] first_letter;
  reg [31:0] after_first;
  reg same_te;

  always @* begin
    for (j = 0; j < 32; j = j + 1) begin
      letter_list[j] = 8'd0;
    end
    for (i = 0; i < 32; i = i + 1) begin
      rank = letter_below[6*i+:6];
      for (j = 0; j < 32; j = j + 1) begin
        letter_list[j] = letter_list[j] | ({8{letter[i] && {26'd0, rank} == j}} & lower[i]);
      end
    end
    te_letters = letter_below[6*32+:6];

    // Transfer-Encoding, the part after the last comma
    has_comma = comma_at != 32'd0;
    last_comma = last_one(comma_at);
    after_comma = has_comma ? ~below(last_comma + 6'd1) : 32'd0;
    comma_rank = letter_below[6*(last_comma+6'd1)+:6];
    comma_match = te_letters - comma_rank;
    comma_pending = (cr & after_comma) != 32'd0;
    comma_mismatch = comma_match > 6'd7 || first_one(cr & after_comma, 6'd32) <
        last_one(letter & after_comma) && (letter & after_comma) != 32'd0;
    for (i = 0; i < 32; i = i + 1) begin
      segment_rank = letter_below[6*i+:6] - comma_rank;
      chunked_byte = 3'd7 - segment_rank[2:0];
      if (letter[i] && after_comma[i] &&
          (segment_rank > 6'd6 || lower[i] != CHUNKED_PADDED[8*chunked_byte+:8])) begin
        comma_mismatch = 1'b1;
      end
    end

    // Transfer-Encoding without a comma
    first_letter = first_one(letter, length);
    after_first = ~below(first_letter + 6'd1);
    te_cr_before = (cr & below(first_letter)) != 32'd0;
    te_cr_after = (cr & after_first) != 32'd0;
    te_cr_between = (letter & after_first) != 32'd0 &&
        first_one(cr & after_first, 6'd32) < last_one(letter);
    for (m = 0; m < 8; m = m + 1) begin
      same_te = m + {26'd0, te_letters} <= 7;
      for (j = 0; j < 7; j = j + 1) begin
        if (j < te_letters && j + m < 7 && letter_list[j] != VALUE_CHUNKED[8*(6-j-m)+:8]) begin
          same_te = 1'b0;
        end
      end
      te_match[m] = (OFFSETS != 0 || m == 0) && same_te;
    end
  end

  // Content-Type, up to the first semicolon
  reg [5:0] semi;
  reg [5:0] type_end;
  reg [31:0] in_type;
  reg [5:0] type_first;
  reg [31:0] type_after;
  reg same_ct;

  always @* begin
    has_semi = semi_at != 32'd0;
    semi = first_one(semi_at, 6'd0);
    type_end = has_semi ? semi : length;
    in_type = below(type_end);
    ct_letters = type_end[5] ? letter_below[6*32+:6] : letter_below[6*type_end[4:0]+:6];
    type_first = first_one(letter & in_type, type_end);
    type_after = ~below(type_first + 6'd1) & in_type;
    ct_cr_before = (cr & below(type_first)) != 32'd0;
    ct_cr_after = (cr & type_after) != 32'd0;
    ct_cr_between = (letter & type_after) != 32'd0 &&
        first_one(cr & type_after, 6'd32) < last_one(letter & in_type);
    ct_cr_past_semi = has_semi && (cr & ~below(semi + 6'd1)) != 32'd0;
    for (m = 0; m < 34; m = m + 1) begin
      same_ct = m + {26'd0, ct_letters} <= 33;
      for (j = 0; j < 33; j = j + 1) begin
        if (j < ct_letters && j + m < 33 && letter_list[j] != VALUE_FORM[8*(32-j-m)+:8]) begin
          same_ct = 1'b0;
        end
      end
      ct_match[m] = (OFFSETS != 0 || m == 0) && same_ct;
    end
  end

  // Chunk size
  reg [5:0] hex_zero_end;

  always @* begin
    hex_count = first_one(valid & ~hex, length);
    hex_all = hex_count == length;
    hex_term = ((blank | cr | semi_at) & ~below(hex_count) & below(hex_count + 6'd1)) != 32'd0;
    hex_zero_end = first_one(nonzero & below(hex_count), hex_count);
    hex_digits = hex_count - hex_zero_end > 6'd15 ? 4'd15 : hex_count[3:0] - hex_zero_end[3:0];
    hex_value = 32'd0;
    for (i = 0; i < 32; i = i + 1) begin
      for (j = 0; j < 8; j = j + 1) begin
        hex_value[4*j+:4] = hex_value[4*j+:4] | ({4{i + j + 1 == {26'd0, hex_count}}} & nibble[i]);
      end
    end
  end

endmodule
