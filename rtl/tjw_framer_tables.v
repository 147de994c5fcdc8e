// Tables for the state step, four stages ahead of it: the kept bytes are
// packed, the lines of the beat are judged, the lines cut by a colon, the
// Content-Length or Transfer-Encoding line and the last line are folded, and
// the end records are filled in from the end of the beat backwards.

`include "tjw_defs.vh"
`include "tjw_framer.vh"

module tjw_framer_tables (
    input  wire                       clk,
    input  wire                       load1,
    input  wire                       load2,
    input  wire                       load3,
    input  wire                       load4,
    input  wire                       load_work,
    input  wire [    `TJW_DATA_W-1:0] in_data,
    input  wire [`TJW_BEAT_BYTES-1:0] in_keep,
    output reg  [  `TJW_FR_TAB_W-1:0] work_table,
    output reg  [`TJW_FR_RANKS_W-1:0] work_ranks
);

  localparam W = `TJW_FR_REC_W;
  localparam PW = `TJW_FR_PARTIAL_W;
  localparam SW = `TJW_FR_SCAN_W;
  localparam VW = `TJW_FR_VALUES_W;

  // Stage 1: kept bytes packed by rank
  wire [`TJW_DATA_W-1:0] compact;
  wire [5:0] compact_count;
  wire [`TJW_DATA_W-1:0] last_compact;
  wire [5:0] last_count;
  wire [5:0] first_count;
  integer i;

  tjw_framer_bytes u_bytes (
      .in_data     (in_data),
      .in_keep     (in_keep),
      .compact     (compact),
      .count       (compact_count),
      .last_compact(last_compact),
      .last_count  (last_count),
      .first_count (first_count)
  );

  reg [`TJW_DATA_W-1:0] bytes1_reg;
  reg [5:0] count1_reg;
  reg [`TJW_DATA_W-1:0] last_bytes1_reg;
  reg [5:0] last_length1_reg;
  reg [5:0] first_length1_reg;

  always @(posedge clk) begin
    if (load1) begin
      bytes1_reg <= compact;
      count1_reg <= compact_count;
      last_bytes1_reg <= last_compact;
      last_length1_reg <= last_count;
      first_length1_reg <= first_count;
    end
  end

  // Stage 2: lines
  wire [31:0] lf;
  wire [31:0] cr;
  wire [31:0] space;
  wire [31:0] question;
  wire has_first;
  wire [5:0] first;
  wire first_blank;
  wire has_last;
  wire [5:0] last;
  wire [31:0] blank_line;
  wire [31:0] type_line;
  wire [31:0] x_line;
  wire has_x;
  wire [5:0] x_end;
  wire [5:0] x_value_at;
  wire x_encoding;
  wire [31:0] host_colon;
  wire [31:0] host_value;
  wire [31:0] size_bad;
  wire [31:0] size_zero;
  wire [1023:0] size_value;
  wire [SW-1:0] first_tables;
  wire [SW-1:0] last_tables;

  tjw_framer_scan #(
      .OFFSETS(1)
  ) u_first (
      .bytes (bytes1_reg),
      .length(first_length1_reg),
      .tables(first_tables)
  );

  tjw_framer_scan #(
      .OFFSETS(0)
  ) u_last_line (
      .bytes (last_bytes1_reg),
      .length(last_length1_reg),
      .tables(last_tables)
  );

  tjw_framer_lines u_lines (
      .bytes      (bytes1_reg),
      .count      (count1_reg),
      .lf         (lf),
      .cr         (cr),
      .space      (space),
      .question   (question),
      .has_first  (has_first),
      .first      (first),
      .first_blank(first_blank),
      .has_last   (has_last),
      .last       (last),
      .blank_line (blank_line),
      .type_line  (type_line),
      .x_line     (x_line),
      .has_x      (has_x),
      .x_end      (x_end),
      .x_value    (x_value_at),
      .x_encoding (x_encoding),
      .host_colon (host_colon),
      .host_value (host_value),
      .size_bad   (size_bad),
      .size_zero  (size_zero),
      .size_value (size_value)
  );

  // Bytes behind the first colon of the first and the last line, shifted
  // here so that the value scans of the next stage start from a register
  reg [31:0] first_colons;
  reg [31:0] last_colons;
  reg [ 5:0] first_colon_at;
  reg [ 5:0] last_colon_at;

  always @* begin
    for (i = 0; i < 32; i = i + 1) begin
      first_colons[i] = i < first_length1_reg && bytes1_reg[8*i+:8] == 8'h3a;
      last_colons[i]  = i < last_length1_reg && last_bytes1_reg[8*i+:8] == 8'h3a;
    end
    first_colon_at = 6'd0;
    last_colon_at  = 6'd0;
    for (i = 31; i >= 0; i = i - 1) begin
      if (first_colons[i]) begin
        first_colon_at = i[5:0];
      end
      if (last_colons[i]) begin
        last_colon_at = i[5:0];
      end
    end
  end

  reg [`TJW_DATA_W-1:0] bytes2_reg;
  reg [5:0] count2_reg;
  reg [31:0] lf2_reg, cr2_reg, space2_reg, question2_reg;
  reg has_first2_reg, first_blank2_reg, has_last2_reg, has_x2_reg, x_encoding2_reg;
  reg [5:0] first2_reg, last2_reg, x_end2_reg, x_value2_reg;
  reg [31:0] blank2_reg, type2_reg, x_line2_reg, size_bad2_reg, size_zero2_reg;
  reg [31:0] host_colon2_reg, host_value2_reg;
  reg [1023:0] size_value2_reg;
  reg [SW-1:0] first_tables2_reg, last_tables2_reg;
  reg [`TJW_DATA_W-1:0] first_value2_reg;
  reg [`TJW_DATA_W-1:0] last_value2_reg;
  reg [5:0] first_value_length2_reg;
  reg [5:0] last_value_length2_reg;

  always @(posedge clk) begin
    if (load2) begin
      bytes2_reg <= bytes1_reg;
      count2_reg <= count1_reg;
      lf2_reg <= lf;
      cr2_reg <= cr;
      space2_reg <= space;
      question2_reg <= question;
      has_first2_reg <= has_first;
      first2_reg <= first;
      first_blank2_reg <= first_blank;
      has_last2_reg <= has_last;
      last2_reg <= last;
      blank2_reg <= blank_line;
      type2_reg <= type_line;
      x_line2_reg <= x_line;
      host_colon2_reg <= host_colon;
      host_value2_reg <= host_value;
      has_x2_reg <= has_x;
      x_end2_reg <= x_end;
      x_value2_reg <= x_value_at;
      x_encoding2_reg <= x_encoding;
      size_bad2_reg <= size_bad;
      size_zero2_reg <= size_zero;
      size_value2_reg <= size_value;
      first_tables2_reg <= first_tables;
      last_tables2_reg <= last_tables;
      first_value2_reg <= bytes1_reg >> (8 * (first_colon_at + 6'd1));
      last_value2_reg <= last_bytes1_reg >> (8 * (last_colon_at + 6'd1));
      first_value_length2_reg <=
          first_colons != 32'd0 ? first_length1_reg - first_colon_at - 6'd1 : 6'd0;
      last_value_length2_reg <=
          last_colons != 32'd0 ? last_length1_reg - last_colon_at - 6'd1 : 6'd0;
    end
  end

  // Stage 3: values behind a colon, the last line, the one interpreted line
  wire [SW-1:0] first_value_tables;
  wire [SW-1:0] last_value_tables;
  wire [SW-1:0] x_tables;
  wire [VW-1:0] x_values;

  // The fresh-value folds are read for their value outputs only
  /* verilator lint_off PINCONNECTEMPTY */
  tjw_framer_scan #(
      .OFFSETS(0)
  ) u_first_value (
      .bytes (first_value2_reg),
      .length(first_value_length2_reg),
      .tables(first_value_tables)
  );

  tjw_framer_scan #(
      .OFFSETS(0)
  ) u_last_value (
      .bytes (last_value2_reg),
      .length(last_value_length2_reg),
      .tables(last_value_tables)
  );

  tjw_framer_scan #(
      .OFFSETS(0)
  ) u_x (
      .bytes (bytes2_reg >> (8 * x_value2_reg)),
      .length(x_end2_reg - x_value2_reg),
      .tables(x_tables)
  );

  tjw_framer_fold u_x_fresh (
      .tables      (x_tables),
      .partial_in  ({PW{1'b0}}),
      .fresh_values({VW{1'b0}}),
      .header_out  (),
      .size_out    (),
      .values_out  (x_values),
      .kind        (),
      .length_good (),
      .length_value(),
      .chunked     (),
      .form        (),
      .size_bad    (),
      .size_zero   (),
      .size_value  ()
  );

  // Only the Content-Length and Transfer-Encoding results of the one line are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VW-1:0] x_read = x_values;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on PINCONNECTEMPTY */

  wire [1:0] x_number = x_read[VW-1-:2];
  wire [39:0] x_bcd = x_read[VW-3-:40];
  wire [5:0] x_match = x_read[18:13];
  wire x_mismatch = x_read[12];
  wire x_good = x_number == `TJW_FR_NUM_DIGITS || x_number == `TJW_FR_NUM_AFTER;
  wire x_chunked = x_match == 6'd7 && !x_mismatch;
  wire x_small = x_bcd[39:8] == 32'd0;
  wire [6:0] x_short = {3'd0, x_bcd[7:4]} * 7'd10 + {3'd0, x_bcd[3:0]};

  // Blank lines after the first line feed and after the interpreted line
  reg has_blank2;
  reg [5:0] blank2;
  reg has_blank_x;
  reg [5:0] blank_x;
  reg type_in_block;
  reg [1:0] x_decision;
  reg x_beyond;
  reg [5:0] x_target;
  reg [5:0] x_after;
  reg [31:0] size_beyond;
  reg [191:0] size_target;
  reg [1023:0] size_rem;
  reg [5:0] after;
  reg [31:0] size_v;
  reg [`TJW_FR_HOST_W-1:0] host_block;

  // Host lines counted to two, pairwise
  function [`TJW_FR_HOST_W-1:0] host_count;
    input [31:0] lines;
    reg [63:0] level;
    integer step, pair;
    begin
      for (pair = 0; pair < 32; pair = pair + 1) begin
        level[2*pair+:2] = {1'b0, lines[pair]};
      end
      for (step = 16; step >= 1; step = step / 2) begin
        for (pair = 0; pair < step; pair = pair + 1) begin
          level[2*pair+:2] = {
            level[4*pair+1] || level[4*pair+3] || (level[4*pair] && level[4*pair+2]),
            level[4*pair] || level[4*pair+2]
          };
        end
      end
      host_count = level[1:0];
    end
  endfunction

  always @* begin
    has_blank2 = 1'b0;
    blank2 = 6'd0;
    has_blank_x = 1'b0;
    blank_x = 6'd0;
    for (i = 31; i >= 0; i = i - 1) begin
      if (blank2_reg[i] && i > first2_reg) begin
        has_blank2 = 1'b1;
        blank2 = i[5:0];
      end
      if (blank2_reg[i] && i > x_end2_reg) begin
        has_blank_x = 1'b1;
        blank_x = i[5:0];
      end
    end
    type_in_block = 1'b0;
    for (i = 0; i < 32; i = i + 1) begin
      if (type2_reg[i] && i > first2_reg && (!has_blank2 || i < blank2)) begin
        type_in_block = 1'b1;
      end
    end

    // Host lines of the header block after the first line feed
    host_block =
        host_count(host_colon2_reg & (has_blank2 ? (32'd1 << blank2[4:0]) - 32'd1 : 32'hffffffff));

    // Decision at the blank line after the interpreted line, fresh header block
    if (x_encoding2_reg) begin
      x_decision = x_chunked ? 2'd2 : 2'd1;
    end else if (!x_good) begin
      x_decision = 2'd1;
    end else if (x_bcd != 40'd0) begin
      x_decision = 2'd3;
    end else begin
      x_decision = 2'd0;
    end
    x_after = count2_reg - blank_x - 6'd1;
    x_beyond = !has_blank_x || !x_small || x_short > {1'b0, x_after};
    x_target = blank_x + 6'd1 + x_short[5:0];

    // Chunk data after each chunk-size line
    size_beyond = 32'd0;
    size_target = 192'd0;
    for (i = 0; i < 32; i = i + 1) begin
      after = count2_reg - i[5:0] - 6'd1;
      size_v = size_value2_reg[32*i+:32];
      size_beyond[i] = size_v > {26'd0, after};
      size_target[6*i+:6] = i[5:0] + 6'd1 + size_v[5:0];
      size_rem[32*i+:32] = size_v - {26'd0, after};
    end
  end

  reg [5:0] count3_reg;
  reg [31:0] lf3_reg, cr3_reg, space3_reg, question3_reg, x_line3_reg, type3_reg;
  reg [31:0] host_colon3_reg, host_value3_reg;
  reg [`TJW_FR_HOST_W-1:0] host_block3_reg;
  reg [31:0] size_bad3_reg, size_zero3_reg, size_beyond3_reg;
  reg [ 191:0] size_target3_reg;
  reg [1023:0] size_rem3_reg;
  reg has_first3_reg, first_blank3_reg, has_last3_reg, has_x3_reg, x_encoding3_reg;
  reg [5:0] first3_reg, last3_reg;
  reg [SW-1:0] first_tables3_reg;
  reg [SW-1:0] first_value3_reg, last_tables3_reg, last_value3_reg;
  reg x_good3_reg, x_chunked3_reg;
  reg [39:0] x_bcd3_reg;
  reg has_blank23_reg, x_in_block3_reg, type_in_block3_reg;
  reg [5:0] blank23_reg;
  reg [1:0] x_decision3_reg;
  reg x_beyond3_reg;
  reg [5:0] x_target3_reg;
  reg [5:0] x_after3_reg;

  always @(posedge clk) begin
    if (load3) begin
      count3_reg <= count2_reg;
      lf3_reg <= lf2_reg;
      cr3_reg <= cr2_reg;
      space3_reg <= space2_reg;
      question3_reg <= question2_reg;
      x_line3_reg <= x_line2_reg;
      host_colon3_reg <= host_colon2_reg;
      host_value3_reg <= host_value2_reg;
      host_block3_reg <= host_block;
      type3_reg <= type2_reg;
      size_bad3_reg <= size_bad2_reg;
      size_zero3_reg <= size_zero2_reg;
      size_beyond3_reg <= size_beyond;
      size_target3_reg <= size_target;
      size_rem3_reg <= size_rem;
      has_first3_reg <= has_first2_reg;
      first3_reg <= first2_reg;
      first_blank3_reg <= first_blank2_reg;
      has_last3_reg <= has_last2_reg;
      last3_reg <= last2_reg;
      first_tables3_reg <= first_tables2_reg;
      first_value3_reg <= first_value_tables;
      last_tables3_reg <= last_tables2_reg;
      last_value3_reg <= last_value_tables;
      has_x3_reg <= has_x2_reg;
      x_encoding3_reg <= x_encoding2_reg;
      x_good3_reg <= x_good;
      x_bcd3_reg <= x_bcd;
      x_chunked3_reg <= x_chunked;
      has_blank23_reg <= has_blank2;
      blank23_reg <= blank2;
      x_in_block3_reg <= has_x2_reg && (!has_blank2 || x_end2_reg < blank2);
      type_in_block3_reg <= type_in_block;
      x_decision3_reg <= x_decision;
      x_beyond3_reg <= x_beyond;
      x_target3_reg <= x_target;
      x_after3_reg <= x_after;
    end
  end

  // Stage 4: end records of the upper half
  function [W-1:0] terminal;
    input [3:0] phase;
    begin
      terminal = {W{1'b0}};
      terminal[`TJW_FR_R_PHASE] = phase;
    end
  endfunction

  wire [14*W-1:0] end_terminal = {
    terminal(`TJW_FR_CHUNK_END_CR),
    terminal(`TJW_FR_CHUNK_END),
    terminal(`TJW_FR_SIZE),
    terminal(`TJW_FR_TRAILER),
    terminal(`TJW_FR_TRAILER),
    terminal(`TJW_FR_HEADER) | 26'd64,
    terminal(`TJW_FR_HEADER) | 26'd64,
    terminal(`TJW_FR_HEADER),
    terminal(`TJW_FR_HEADER),
    terminal(`TJW_FR_VERSION),
    terminal(`TJW_FR_QUERY),
    terminal(`TJW_FR_URI),
    terminal(`TJW_FR_METHOD),
    terminal(`TJW_FR_IDLE)
  };
  wire [33*W-1:0] idle_terminal = {33{terminal(`TJW_FR_IDLE)}};
  wire [33*W-1:0] chunk_end_terminal = {33{terminal(`TJW_FR_CHUNK_END)}};
  wire [3*W-1:0] picks_terminal = {
    terminal(`TJW_FR_SIZE), terminal(`TJW_FR_TRAILER), terminal(`TJW_FR_SIZE)
  };

  wire [14*W-1:0] upper_records;
  wire [33*W-1:0] upper_idle;
  wire [33*W-1:0] upper_chunk_end;
  wire [3*W-1:0] upper_picks;

  tjw_framer_ends #(
      .FIRST_RANK(16),
      .LAST_RANK (31)
  ) u_upper (
      .count        (count3_reg),
      .lf           (lf3_reg),
      .cr           (cr3_reg),
      .space        (space3_reg),
      .question     (question3_reg),
      .x_line       (x_line3_reg),
      .host_colon   (host_colon3_reg),
      .type_line    (type3_reg),
      .size_bad     (size_bad3_reg),
      .size_zero    (size_zero3_reg),
      .size_beyond  (size_beyond3_reg),
      .size_target  (size_target3_reg),
      .x_decision   (x_decision3_reg),
      .x_beyond     (x_beyond3_reg),
      .x_target     (x_target3_reg),
      .first_next   (first3_reg + 6'd1),
      .blank_next   (blank23_reg + 6'd1),
      .records_in   (end_terminal),
      .records_out  (upper_records),
      .idle_in      (idle_terminal),
      .idle_out     (upper_idle),
      .chunk_end_in (chunk_end_terminal),
      .chunk_end_out(upper_chunk_end),
      .picks_in     (picks_terminal),
      .picks_out    (upper_picks)
  );

  reg [5:0] count4_reg;
  reg [31:0] lf4_reg, cr4_reg, space4_reg, question4_reg, x_line4_reg, type4_reg;
  reg [31:0] host_colon4_reg, host_value4_reg;
  reg [`TJW_FR_HOST_W-1:0] host_block4_reg;
  reg [31:0] size_bad4_reg, size_zero4_reg, size_beyond4_reg;
  reg [ 191:0] size_target4_reg;
  reg [1023:0] size_rem4_reg;
  reg has_first4_reg, first_blank4_reg, has_last4_reg, has_x4_reg, x_encoding4_reg;
  reg [5:0] first4_reg, last4_reg;
  reg [SW-1:0] first_tables4_reg;
  reg [VW-1:0] first_fresh4_reg;
  reg [PW-1:0] last_header4_reg, last_size4_reg;
  wire [VW-1:0] first_fresh;
  wire [VW-1:0] last_fresh;
  wire [PW-1:0] last_header;
  wire [PW-1:0] last_size;
  wire [  31:0] x_binary;

  // Values behind the colons, and the last line folded from its start
  /* verilator lint_off PINCONNECTEMPTY */
  tjw_framer_fold u_first_fresh (
      .tables      (first_value3_reg),
      .partial_in  ({PW{1'b0}}),
      .fresh_values({VW{1'b0}}),
      .header_out  (),
      .size_out    (),
      .values_out  (first_fresh),
      .kind        (),
      .length_good (),
      .length_value(),
      .chunked     (),
      .form        (),
      .size_bad    (),
      .size_zero   (),
      .size_value  ()
  );

  tjw_framer_fold u_last_fresh (
      .tables      (last_value3_reg),
      .partial_in  ({PW{1'b0}}),
      .fresh_values({VW{1'b0}}),
      .header_out  (),
      .size_out    (),
      .values_out  (last_fresh),
      .kind        (),
      .length_good (),
      .length_value(),
      .chunked     (),
      .form        (),
      .size_bad    (),
      .size_zero   (),
      .size_value  ()
  );

  // A line starts blank, in its name, with all four names still possible
  wire [PW-1:0] line_start = {1'b1, 1'b1, 5'd0, 4'b1111, {PW - 11{1'b0}}};

  tjw_framer_fold u_last (
      .tables      (last_tables3_reg),
      .partial_in  (line_start),
      .fresh_values(last_fresh),
      .header_out  (last_header),
      .size_out    (last_size),
      .values_out  (),
      .kind        (),
      .length_good (),
      .length_value(),
      .chunked     (),
      .form        (),
      .size_bad    (),
      .size_zero   (),
      .size_value  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  tjw_framer_bcd u_x_binary (
      .bcd   (x_bcd3_reg),
      .binary(x_binary)
  );
  reg x_good4_reg, x_chunked4_reg;
  reg [39:0] x_bcd4_reg;
  reg has_blank24_reg, x_in_block4_reg, type_in_block4_reg;
  reg [5:0] blank24_reg;
  reg [1:0] x_decision4_reg;
  reg x_beyond4_reg;
  reg [5:0] x_target4_reg;
  reg [31:0] x_rem4_reg;
  reg [14*W-1:0] records4_reg;
  reg [33*W-1:0] idle4_reg;
  reg [33*W-1:0] chunk_end4_reg;
  reg [3*W-1:0] picks4_reg;

  always @(posedge clk) begin
    if (load4) begin
      count4_reg <= count3_reg;
      lf4_reg <= lf3_reg;
      cr4_reg <= cr3_reg;
      space4_reg <= space3_reg;
      question4_reg <= question3_reg;
      x_line4_reg <= x_line3_reg;
      host_colon4_reg <= host_colon3_reg;
      host_value4_reg <= host_value3_reg;
      host_block4_reg <= host_block3_reg;
      type4_reg <= type3_reg;
      size_bad4_reg <= size_bad3_reg;
      size_zero4_reg <= size_zero3_reg;
      size_beyond4_reg <= size_beyond3_reg;
      size_target4_reg <= size_target3_reg;
      size_rem4_reg <= size_rem3_reg;
      has_first4_reg <= has_first3_reg;
      first4_reg <= first3_reg;
      first_blank4_reg <= first_blank3_reg;
      has_last4_reg <= has_last3_reg;
      last4_reg <= last3_reg;
      first_tables4_reg <= first_tables3_reg;
      first_fresh4_reg <= first_fresh;
      last_header4_reg <= last_header;
      last_size4_reg <= last_size;
      has_x4_reg <= has_x3_reg;
      x_encoding4_reg <= x_encoding3_reg;
      x_good4_reg <= x_good3_reg;
      x_bcd4_reg <= x_bcd3_reg;
      x_chunked4_reg <= x_chunked3_reg;
      has_blank24_reg <= has_blank23_reg;
      blank24_reg <= blank23_reg;
      x_in_block4_reg <= x_in_block3_reg;
      type_in_block4_reg <= type_in_block3_reg;
      x_decision4_reg <= x_decision3_reg;
      x_beyond4_reg <= x_beyond3_reg;
      x_target4_reg <= x_target3_reg;
      x_rem4_reg <= x_binary - {26'd0, x_after3_reg};
      records4_reg <= upper_records;
      idle4_reg <= upper_idle;
      chunk_end4_reg <= upper_chunk_end;
      picks4_reg <= upper_picks;
    end
  end

  // Lower half, then the tables of the step
  // Only the records at rank 0 of the starting states the step can carry in are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [14*W-1:0] lower_records;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [33*W-1:0] lower_idle;
  wire [33*W-1:0] lower_chunk_end;
  wire [ 3*W-1:0] lower_picks;

  tjw_framer_ends #(
      .FIRST_RANK(0),
      .LAST_RANK (15)
  ) u_lower (
      .count        (count4_reg),
      .lf           (lf4_reg),
      .cr           (cr4_reg),
      .space        (space4_reg),
      .question     (question4_reg),
      .x_line       (x_line4_reg),
      .host_colon   (host_colon4_reg),
      .type_line    (type4_reg),
      .size_bad     (size_bad4_reg),
      .size_zero    (size_zero4_reg),
      .size_beyond  (size_beyond4_reg),
      .size_target  (size_target4_reg),
      .x_decision   (x_decision4_reg),
      .x_beyond     (x_beyond4_reg),
      .x_target     (x_target4_reg),
      .first_next   (first4_reg + 6'd1),
      .blank_next   (blank24_reg + 6'd1),
      .records_in   (records4_reg),
      .records_out  (lower_records),
      .idle_in      (idle4_reg),
      .idle_out     (lower_idle),
      .chunk_end_in (chunk_end4_reg),
      .chunk_end_out(lower_chunk_end),
      .picks_in     (picks4_reg),
      .picks_out    (lower_picks)
  );

  wire [7*W-1:0] starts = {
    lower_records[13*W+:W],
    lower_records[10*W+:W],
    lower_records[9*W+:W],
    lower_records[4*W+:W],
    lower_records[3*W+:W],
    lower_records[2*W+:W],
    lower_records[1*W+:W]
  };

  always @(posedge clk) begin
    if (load_work) begin
      work_ranks <= {
        count4_reg,
        lf4_reg,
        cr4_reg,
        space4_reg,
        question4_reg,
        x_line4_reg,
        host_value4_reg,
        host_colon4_reg,
        size_bad4_reg,
        size_zero4_reg,
        size_beyond4_reg,
        size_target4_reg,
        x_decision4_reg,
        x_beyond4_reg,
        x_target4_reg
      };
      work_table <= {
        count4_reg,
        has_first4_reg,
        first4_reg,
        first_blank4_reg,
        has_last4_reg,
        last4_reg,
        first_tables4_reg,
        first_fresh4_reg,
        last_header4_reg,
        last_size4_reg,
        has_x4_reg,
        x_encoding4_reg,
        x_good4_reg,
        x_bcd4_reg,
        x_chunked4_reg,
        has_blank24_reg,
        blank24_reg,
        x_in_block4_reg,
        type_in_block4_reg,
        host_block4_reg,
        x_rem4_reg,
        size_rem4_reg,
        lower_idle,
        lower_chunk_end,
        starts,
        lower_picks
      };
    end
  end

endmodule
