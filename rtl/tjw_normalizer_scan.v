// Run breaks and the escapes that lie wholly inside one compacted beat.
// Escapes that a beat end cuts are left to the decode stage, which sees the
// held bytes.

`include "tjw_defs.vh"
`include "tjw_normalizer.vh"

module tjw_normalizer_scan (
    input  wire [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] in_section,
    input  wire [`TJW_BEAT_BYTES*`TJW_TAG_W-1:0] in_tag,
    input  wire [              `TJW_MARKERS-1:0] in_mark_valid,
    input  wire [    `TJW_MARKERS*`TJW_MK_W-1:0] in_mark,
    input  wire                                  nested,
    output reg  [             `TJW_BEAT_BYTES:0] mark_at,
    output reg  [           `TJW_BEAT_BYTES-1:0] run_break,
    output wire [           `TJW_BEAT_BYTES-1:0] escape_one,
    output wire [           `TJW_BEAT_BYTES-1:0] escape_two,
    output wire [            `TJW_NORM_NEXT-1:0] level_one_hex
);

  localparam BYTES = `TJW_BEAT_BYTES;
  localparam SEC_W = `TJW_SEC_W;
  localparam POS_W = `TJW_POS_W;
  localparam MK_W = `TJW_MK_W;
  localparam TAG_W = `TJW_TAG_W;
  localparam PAD = `TJW_NORM_NEXT;

  reg     [(BYTES+2)*TAG_W-1:0] tag;
  reg     [      BYTES+PAD-1:0] broken;
  reg     [          POS_W-1:0] mark_pos;
  integer                       k;
  integer                       m;

  // Lanes past the beat read as no byte and a break. Only request ends break
  // runs, because a check marker ends nothing.
  always @* begin
    tag = {{(2 * TAG_W) {1'b0}}, in_tag};

    mark_at = {(BYTES + 1) {1'b0}};
    for (m = 0; m < `TJW_MARKERS; m = m + 1) begin
      mark_pos = in_mark[m*MK_W+:POS_W];
      if (in_mark_valid[m] && !in_mark[m*MK_W+`TJW_MK_CHECK] && (mark_pos <= BYTES[POS_W-1:0])) begin
        mark_at[mark_pos] = 1'b1;
      end
    end

    broken = {(BYTES + PAD) {1'b1}};
    broken[0] = mark_at[0];
    for (k = 1; k < BYTES; k = k + 1) begin
      broken[k] = (in_section[k*SEC_W+:SEC_W] != in_section[(k-1)*SEC_W+:SEC_W]) || mark_at[k];
    end
    run_break = broken[BYTES-1:0];
  end

  // Escapes, with nothing after the beat
  wire [BYTES-1:0] open;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the level-1 hex flags of the lanes that a held tail reads leave the beat
  wire [BYTES-1:0] one_hex;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar lane;
  generate
    for (lane = 0; lane < BYTES; lane = lane + 1) begin : g_open
      assign open[lane] = in_section[lane*SEC_W+:SEC_W] != `TJW_SEC_SEP;
    end
  endgenerate

  tjw_normalizer_escape #(
      .LANES(BYTES)
  ) u_escape (
      .tag          (tag),
      .run_break    (broken),
      .open         (open),
      .nested       (nested),
      .next_one     ({PAD{1'b0}}),
      .next_one_hex ({PAD{1'b0}}),
      .level_one    (escape_one),
      .level_one_hex(one_hex),
      .level_two    (escape_two)
  );

  assign level_one_hex = one_hex[PAD-1:0];

endmodule
