// Judges the overlong UTF-8 sequence or character reference that may start at
// one lane, from that lane's byte and the nine after it. A sequence is either
// decoded (its byte, its length), pending (a viable prefix cut by the data end
// while its run goes on) or left literal. Every check is a compare, and only
// the chosen digits of a decimal reference go through an add.

`include "tjw_defs.vh"

module tjw_normalizer_match #(
    parameter WINDOW = 10
) (
    input  wire                entity_on,
    input  wire                overlong_on,
    input  wire [WINDOW*8-1:0] window,
    input  wire [  WINDOW-1:0] usable,
    input  wire [  WINDOW-1:1] at_end,
    input  wire                end_open,
    output reg                 decode,
    output reg  [         3:0] length,
    output reg  [         7:0] value,
    output reg                 pending
);

  localparam NAMED = 5;
  localparam DEC_DIGITS = 7;
  localparam HEX_DIGITS = 6;

  function automatic [7:0] named_char;
    input integer entity;
    input integer position;
    reg [47:0] text;
    integer size;
    begin
      case (entity)
        0: begin
          text = {16'd0, "&lt;"};
          size = 4;
        end
        1: begin
          text = {16'd0, "&gt;"};
          size = 4;
        end
        2: begin
          text = {8'd0, "&amp;"};
          size = 5;
        end
        3: begin
          text = "&quot;";
          size = 6;
        end
        default: begin
          text = "&apos;";
          size = 6;
        end
      endcase
      named_char = text[(size-1-position)*8+:8];
    end
  endfunction

  function automatic [3:0] named_size;
    input integer entity;
    begin
      named_size = (entity < 2) ? 4'd4 : (entity == 2) ? 4'd5 : 4'd6;
    end
  endfunction

  function automatic [7:0] named_value;
    input integer entity;
    begin
      case (entity)
        0: named_value = "<";
        1: named_value = ">";
        2: named_value = "&";
        3: named_value = "\"";
        default: named_value = "'";
      endcase
    end
  endfunction

  function automatic is_dec;
    input [7:0] code;
    begin
      is_dec = (code >= "0") && (code <= "9");
    end
  endfunction

  function automatic is_hex;
    input [7:0] code;
    begin
      is_hex = is_dec(code) || ((code >= "a") && (code <= "f")) || ((code >= "A") && (code <= "F"));
    end
  endfunction

  function automatic [3:0] hex_value;
    input [7:0] code;
    begin
      hex_value = (code <= "9") ? code[3:0] : code[3:0] + 4'd9;
    end
  endfunction

  function automatic continuation;
    input [1:0] top;
    begin
      continuation = (top == 2'b10);
    end
  endfunction

  // Below 256 for the last three decimal digits
  function automatic below_256;
    input [3:0] hundreds;
    input [3:0] tens;
    input [3:0] ones;
    begin
      below_256 = (hundreds < 4'd2) ||
          ((hundreds == 4'd2) && ((tens < 4'd5) || ((tens == 4'd5) && (ones < 4'd6))));
    end
  endfunction

  // The usable bytes reach the data end, and the run goes on past it
  wire open = end_open && |(at_end[WINDOW-1:1] & usable[WINDOW-2:0]);

  wire [7:0] byte0 = window[0+:8];
  wire [7:0] byte1 = window[8+:8];
  wire [7:0] byte2 = window[16+:8];
  wire [7:0] byte3 = window[24+:8];

  // Named references
  reg [NAMED-1:0] named_full;
  reg [NAMED-1:0] named_pending;
  reg agree;
  integer e;
  integer j;

  always @* begin
    for (e = 0; e < NAMED; e = e + 1) begin
      agree = 1'b1;
      named_pending[e] = 1'b0;
      for (j = 0; j < 6; j = j + 1) begin
        if (j < named_size(e)) begin
          if (j > 0) begin
            named_pending[e] = named_pending[e] || (agree && !usable[j] && open);
          end
          agree = agree && usable[j] && (window[j*8+:8] == named_char(e, j));
        end
      end
      named_full[e] = agree;
    end
  end

  // Digit runs and their leading zeros
  reg [WINDOW-1:0] dec_run;
  reg [WINDOW-1:0] dec_zero;
  reg [WINDOW-1:0] hex_run;
  reg [WINDOW-1:0] hex_zero;
  reg run;
  reg zeros;

  always @* begin
    dec_run  = {WINDOW{1'b0}};
    dec_zero = {WINDOW{1'b0}};
    hex_run  = {WINDOW{1'b0}};
    hex_zero = {WINDOW{1'b0}};
    run      = 1'b1;
    zeros    = 1'b1;
    for (j = 2; j < WINDOW; j = j + 1) begin
      run         = run && usable[j] && is_dec(window[j*8+:8]);
      zeros       = zeros && (window[j*8+:8] == "0");
      dec_run[j]  = run;
      dec_zero[j] = run && zeros;
    end
    run   = 1'b1;
    zeros = 1'b1;
    for (j = 3; j < WINDOW; j = j + 1) begin
      run         = run && usable[j] && is_hex(window[j*8+:8]);
      zeros       = zeros && (window[j*8+:8] == "0");
      hex_run[j]  = run;
      hex_zero[j] = run && zeros;
    end
  end

  // Numeric references, one candidate per digit count
  wire amp = usable[0] && (byte0 == "&");
  wire hash_sign = usable[1] && (byte1 == "#");
  wire hex_form = usable[2] && ((byte2 == "x") || (byte2 == "X"));

  reg numeric_valid;
  reg numeric_pending;
  reg [3:0] numeric_length;
  reg [3:0] hundreds;
  reg [3:0] tens;
  reg [3:0] ones;
  reg [3:0] high_nibble;
  reg [3:0] low_nibble;
  reg exact_count;
  reg lead;
  integer n;
  integer stop;

  always @* begin
    numeric_valid = 1'b0;
    numeric_pending = 1'b0;
    numeric_length = 4'd0;
    hundreds = 4'd0;
    tens = 4'd0;
    ones = 4'd0;
    high_nibble = 4'd0;
    low_nibble = 4'd0;
    if (!hex_form) begin
      numeric_pending = !usable[2] && open;
      for (n = 1; n <= DEC_DIGITS; n = n + 1) begin
        stop = 2 + n;
        exact_count = dec_run[stop-1] && !dec_run[stop];
        lead = (n <= 3) || dec_zero[(n<=3)?2 : stop-4];
        if (exact_count && lead && below_256(
                (n >= 3) ? window[(stop-3)*8+:4] : 4'd0,
                (n >= 2) ? window[(stop-2)*8+:4] : 4'd0,
                window[(stop-1)*8+:4]
            )) begin
          hundreds = (n >= 3) ? window[(stop-3)*8+:4] : 4'd0;
          tens = (n >= 2) ? window[(stop-2)*8+:4] : 4'd0;
          ones = window[(stop-1)*8+:4];
          if (usable[stop] || !open) begin
            numeric_valid  = 1'b1;
            numeric_length = stop[3:0] + {3'd0, usable[stop] && (window[stop*8+:8] == ";")};
          end else begin
            numeric_pending = 1'b1;
          end
        end
      end
    end else begin
      numeric_pending = !usable[3] && open;
      for (n = 1; n <= HEX_DIGITS; n = n + 1) begin
        stop = 3 + n;
        exact_count = hex_run[stop-1] && !hex_run[stop];
        lead = (n <= 2) || hex_zero[(n<=2)?3 : stop-3];
        if (exact_count && lead) begin
          high_nibble = (n >= 2) ? hex_value(window[(stop-2)*8+:8]) : 4'd0;
          low_nibble  = hex_value(window[(stop-1)*8+:8]);
          if (usable[stop] || !open) begin
            numeric_valid  = 1'b1;
            numeric_length = stop[3:0] + {3'd0, usable[stop] && (window[stop*8+:8] == ";")};
          end else begin
            numeric_pending = 1'b1;
          end
        end
      end
    end
  end

  wire [7:0] decimal_value = {4'd0, hundreds} * 8'd100 + {4'd0, tens} * 8'd10 + {4'd0, ones};

  // Overlong forms
  wire lead_two = usable[0] && ((byte0 == 8'hC0) || (byte0 == 8'hC1));
  wire lead_three = usable[0] && (byte0 == 8'hE0);
  wire lead_four = usable[0] && (byte0 == 8'hF0);
  wire low_pair1 = usable[1] && ((byte1 == 8'h80) || (byte1 == 8'h81));
  wire low_pair2 = usable[2] && ((byte2 == 8'h80) || (byte2 == 8'h81));
  wire zero1 = usable[1] && (byte1 == 8'h80);

  reg overlong_valid;
  reg overlong_pending;
  reg [3:0] overlong_length;
  reg [7:0] overlong_value;

  always @* begin
    overlong_valid   = 1'b0;
    overlong_pending = 1'b0;
    overlong_length  = 4'd2;
    overlong_value   = {1'b0, byte0[0], byte1[5:0]};
    if (lead_two) begin
      overlong_valid   = usable[1] && continuation(byte1[7:6]);
      overlong_pending = !usable[1] && open;
    end
    if (lead_three) begin
      overlong_valid   = low_pair1 && usable[2] && continuation(byte2[7:6]);
      overlong_pending = (!usable[1] || (low_pair1 && !usable[2])) && open;
      overlong_length  = 4'd3;
      overlong_value   = {1'b0, byte1[0], byte2[5:0]};
    end
    if (lead_four) begin
      overlong_valid = zero1 && low_pair2 && usable[3] && continuation(byte3[7:6]);
      overlong_pending = (!usable[1] || (zero1 && !usable[2]) || (zero1 && low_pair2 && !usable[3])) &&
          open;
      overlong_length = 4'd4;
      overlong_value = {1'b0, byte2[0], byte3[5:0]};
    end
  end

  // Result
  reg [7:0] named_byte;
  reg [3:0] named_length;

  always @* begin
    named_byte   = 8'd0;
    named_length = 4'd0;
    for (e = 0; e < NAMED; e = e + 1) begin
      if (named_full[e]) begin
        named_byte   = named_value(e);
        named_length = named_size(e);
      end
    end
  end

  always @* begin
    decode  = 1'b0;
    pending = 1'b0;
    length  = 4'd0;
    value   = 8'd0;
    if (entity_on && amp) begin
      if (|named_full) begin
        decode = 1'b1;
        length = named_length;
        value  = named_byte;
      end else if (hash_sign) begin
        decode  = numeric_valid;
        pending = numeric_pending;
        length  = numeric_length;
        value   = hex_form ? {high_nibble, low_nibble} : decimal_value;
      end else begin
        pending = |named_pending || (!usable[1] && open);
      end
    end
    if (overlong_on && (lead_two || lead_three || lead_four)) begin
      decode  = overlong_valid;
      pending = overlong_pending;
      length  = overlong_length;
      value   = overlong_value;
    end
  end

endmodule
