// Line tables of one compacted beat. Every line that starts after a line
// feed of this beat is judged here as a header line and as a chunk-size line;
// the first line continues from the previous beat and is left to the step.
// Ranks count kept bytes only.

`include "tjw_defs.vh"
`include "tjw_framer.vh"

module tjw_framer_lines (
    input wire [`TJW_DATA_W-1:0] bytes,
    input wire [            5:0] count,

    // Byte classes by rank
    output reg [31:0] lf,
    output reg [31:0] cr,
    output reg [31:0] space,
    output reg [31:0] question,

    // First and last line feed
    output reg       has_first,
    output reg [5:0] first,
    output reg       first_blank,
    output reg       has_last,
    output reg [5:0] last,

    // Lines ending at each line feed
    output reg [31:0] blank_line,
    output reg [31:0] type_line,
    output reg [31:0] x_line,
    output reg        has_x,
    output reg [ 5:0] x_end,
    output reg [ 5:0] x_value,
    output reg        x_encoding,

    // Host lines that start after a line feed: their colon and value bytes
    output reg [31:0] host_colon,
    output reg [31:0] host_value,

    // Chunk-size lines ending at each line feed
    output reg [  31:0] size_bad,
    output reg [  31:0] size_zero,
    output reg [1023:0] size_value
);

  localparam [8*14-1:0] NAME_LENGTH = "content-length";
  localparam [8*17-1:0] NAME_ENCODING = "transfer-encoding";
  localparam [8*12-1:0] NAME_TYPE = "content-type";
  localparam [8*4-1:0] NAME_HOST = "host";

  reg [7:0] lower[0:32];
  reg [31:0] valid, hex, nonzero, term;
  reg [3:0] nibble[0:31];
  integer i, j;

  always @* begin
    for (i = 0; i < 32; i = i + 1) begin
      lower[i] = bytes[8*i+:8];
      if (lower[i] >= 8'h41 && lower[i] <= 8'h5a) begin
        lower[i] = lower[i] | 8'h20;
      end
      valid[i] = i < count;
      lf[i] = valid[i] && bytes[8*i+:8] == 8'h0a;
      cr[i] = valid[i] && bytes[8*i+:8] == 8'h0d;
      space[i] = valid[i] && bytes[8*i+:8] == 8'h20;
      question[i] = valid[i] && bytes[8*i+:8] == 8'h3f;
      hex[i] = valid[i] && ((bytes[8*i+:8] >= 8'h30 && bytes[8*i+:8] <= 8'h39) ||
                            (lower[i] >= 8'h61 && lower[i] <= 8'h66));
      nibble[i] = bytes[8*i+6] ? lower[i][3:0] + 4'd9 : bytes[8*i+:4];
      nonzero[i] = hex[i] && nibble[i] != 4'd0;
      term[i] = valid[i] && (bytes[8*i+:8] == 8'h20 || bytes[8*i+:8] == 8'h09 ||
                             bytes[8*i+:8] == 8'h0d || bytes[8*i+:8] == 8'h3b);
    end
    lower[32] = 8'd0;
  end

  // Index of the lowest set bit, or NONE; of the highest, or 0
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

  function [31:0] below;
    input [5:0] x;
    begin
      below = x[5] ? 32'hffffffff : (32'd1 << x[4:0]) - 32'd1;
    end
  endfunction

  // Line feeds and the line each rank belongs to
  reg [ 5:0] prev_lf   [0:32];
  reg        prev_valid[0:32];
  reg [ 5:0] prev_text [0:32];
  reg        text_valid[0:32];
  reg [31:0] text;

  always @* begin
    has_first = lf != 32'd0;
    first = first_one(lf, 6'd0);
    has_last = has_first;
    last = last_one(lf);
    text = valid & ~lf & ~cr;
    for (i = 0; i <= 32; i = i + 1) begin
      prev_valid[i] = (lf & below(i[5:0])) != 32'd0;
      prev_lf[i] = last_one(lf & below(i[5:0]));
      text_valid[i] = (text & below(i[5:0])) != 32'd0;
      prev_text[i] = last_one(text & below(i[5:0]));
    end
    first_blank = (text & below(first)) == 32'd0;
  end

  // Interpreted header names at each line start
  reg [1:0] kind_at       [0:32];
  reg [1:0] kind_after    [0:31];
  reg       same_length;
  reg       same_encoding;
  reg       same_type;
  reg [1:0] kind_line;
  reg       host_at       [0:32];
  reg       host_after    [0:31];
  reg [5:0] line_lf;

  always @* begin
    for (i = 0; i <= 32; i = i + 1) begin
      same_length = i + 14 < count && bytes[8*((i+14)%32)+:8] == 8'h3a;
      same_encoding = i + 17 < count && bytes[8*((i+17)%32)+:8] == 8'h3a;
      same_type = i + 12 < count && bytes[8*((i+12)%32)+:8] == 8'h3a;
      for (j = 0; j < 17; j = j + 1) begin
        if (j < 14 && (i + j > 31 || lower[(i+j)%33] != NAME_LENGTH[8*(13-j)+:8])) begin
          same_length = 1'b0;
        end
        if (i + j > 31 || lower[(i+j)%33] != NAME_ENCODING[8*(16-j)+:8]) begin
          same_encoding = 1'b0;
        end
        if (j < 12 && (i + j > 31 || lower[(i+j)%33] != NAME_TYPE[8*(11-j)+:8])) begin
          same_type = 1'b0;
        end
      end
      kind_at[i] = same_length ? `TJW_FR_KIND_LENGTH : same_encoding ? `TJW_FR_KIND_ENCODING :
          same_type ? `TJW_FR_KIND_TYPE : `TJW_FR_KIND_NONE;
      host_at[i] = i + 4 < count && bytes[8*((i+4)%32)+:8] == 8'h3a;
      for (j = 0; j < 4; j = j + 1) begin
        if (i + j > 31 || lower[(i+j)%33] != NAME_HOST[8*(3-j)+:8]) begin
          host_at[i] = 1'b0;
        end
      end
    end

    // Lines that start after a line feed of this beat
    for (i = 0; i < 32; i = i + 1) begin
      kind_after[i] = kind_at[i+1];
      host_after[i] = host_at[i+1];
    end

    // Host colons and the value bytes behind them, CR and LF excepted
    host_colon = 32'd0;
    host_value = 32'd0;
    for (i = 0; i < 32; i = i + 1) begin
      if (i >= 5) begin
        host_colon[i] = lf[i-5] && host_at[i-4];
      end
      line_lf = prev_lf[i];
      host_value[i] = valid[i] && !lf[i] && !cr[i] && prev_valid[i] && host_after[line_lf[4:0]] &&
          i[5:0] > line_lf + 6'd5;
    end
    blank_line = 32'd0;
    type_line = 32'd0;
    x_line = 32'd0;
    for (i = 0; i < 32; i = i + 1) begin
      kind_line = kind_after[prev_lf[i][4:0]];
      if (lf[i] && prev_valid[i]) begin
        blank_line[i] = !text_valid[i] || prev_text[i] < prev_lf[i];
        type_line[i] = kind_line == `TJW_FR_KIND_TYPE;
        x_line[i] = kind_line == `TJW_FR_KIND_LENGTH || kind_line == `TJW_FR_KIND_ENCODING;
      end
    end

    // At most one such Content-Length or Transfer-Encoding line fits in a beat
    has_x = x_line != 32'd0;
    x_end = first_one(x_line, 6'd0);
    x_encoding = kind_after[prev_lf[x_end][4:0]] == `TJW_FR_KIND_ENCODING;
    x_value = prev_lf[x_end] + (x_encoding ? 6'd19 : 6'd16);
  end

  // Chunk-size lines: the hex run from the line start, then a blank, CR or
  // semicolon or the line feed. The run's result is carried to the line feed
  // by a segmented scan.
  reg [31:0] run;
  reg [31:0] run_end;
  reg [31:0] run_nonzero;
  reg [31:0] run_value[0:31];
  reg [5:0] line_start;
  reg [5:0] run_length[0:31];
  reg [31:0] set[0:5];
  reg [33:0] held[0:5][0:31];

  always @* begin
    for (i = 0; i < 32; i = i + 1) begin
      line_start = prev_valid[i] ? prev_lf[i] + 6'd1 : 6'd0;
      run[i] = hex[i] && (valid & ~hex & below(i[5:0]) & ~below(line_start)) == 32'd0;
      run_nonzero[i] = run[i] && (nonzero & below(i[5:0] + 6'd1) & ~below(line_start)) != 32'd0;
      run_length[i] = i[5:0] - line_start + 6'd1;
      run_value[i] = 32'd0;
      for (j = 0; j < 8; j = j + 1) begin
        if (j < run_length[i] && i >= j) begin
          run_value[i][4*j+:4] = nibble[i-j];
        end
      end
    end
    for (i = 0; i < 32; i = i + 1) begin
      run_end[i] = run[i] && !(i < 31 && run[i+1]);
      set[0][i] = run_end[i] || i == 0 || lf[i-1];
      held[0][i] = {
        !run_end[i] || !(i < 31 && (lf[i+1] || term[i+1])) ||
            (run_length[i] > 6'd8 && run_nonzero[i >= 8 ? i - 8 : 0]),
        !run_nonzero[i],
        run_value[i]
      };
    end
    for (j = 0; j < 5; j = j + 1) begin
      for (i = 0; i < 32; i = i + 1) begin
        if (set[j][i] || i < (1 << j)) begin
          set[j+1][i]  = set[j][i];
          held[j+1][i] = held[j][i];
        end else begin
          set[j+1][i]  = set[j][i-(1<<j)];
          held[j+1][i] = held[j][i-(1<<j)];
        end
      end
    end
    for (i = 0; i < 32; i = i + 1) begin
      size_bad[i] = lf[i] && held[5][i][33];
      size_zero[i] = lf[i] && held[5][i][32];
      size_value[32*i+:32] = lf[i] ? held[5][i][31:0] : 32'd0;
    end
  end

endmodule
