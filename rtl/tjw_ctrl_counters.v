// Event counters for the register block, 64 bits each

`include "tjw_defs.vh"

module tjw_ctrl_counters (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         clear,
    input  wire [`TJW_BYTE_COUNT_W-1:0] ev_bytes,
    input  wire                         ev_implicit_open,
    input  wire                         ev_repair,
    input  wire                         ev_input_stall,
    input  wire                         ev_slow_ingress,
    input  wire [`TJW_BYTE_COUNT_W-1:0] ev_discard_bytes,
    input  wire                         ev_slow_framer,
    input  wire                         ev_slow_tokenizer,
    input  wire                         ev_slow_lanes,
    input  wire [                  3:0] ev_tokens,
    input  wire [                  3:0] ev_slice_wait,
    input  wire                         ev_verdict,
    input  wire [                  2:0] ev_verdict_class,
    input  wire                         ev_verdict_attack,
    input  wire [      `TJW_FLAG_W-1:0] ev_verdict_flags,
    input  wire                         ev_dict_refused,
    input  wire [                  1:0] ev_reg_errors,
    input  wire [                  4:0] read_index,
    output wire [                 31:0] read_low,
    output wire [                 31:0] read_high,
    output wire                         read_carry
);

  localparam STEP_W = `TJW_BYTE_COUNT_W;

  integer k;

  // Increment per counter, registered
  reg [STEP_W-1:0] step_reg[0:`TJW_COUNTERS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < `TJW_COUNTERS; k = k + 1) begin
        step_reg[k] <= {STEP_W{1'b0}};
      end
    end else begin
      for (k = 0; k < `TJW_CLASSES; k = k + 1) begin
        step_reg[`TJW_CNT_CLASS0+k] <= {
          {(STEP_W - 1) {1'b0}}, ev_verdict && ev_verdict_class == k[2:0]
        };
      end
      for (k = 0; k < `TJW_FLAG_W; k = k + 1) begin
        step_reg[`TJW_CNT_FLAG0+k] <= {{(STEP_W - 1) {1'b0}}, ev_verdict && ev_verdict_flags[k]};
      end
      step_reg[`TJW_CNT_IMPLICIT_OPEN]  <= {{(STEP_W - 1) {1'b0}}, ev_implicit_open};
      step_reg[`TJW_CNT_FRAMING_REPAIR] <= {{(STEP_W - 1) {1'b0}}, ev_repair};
      step_reg[`TJW_CNT_DISCARD_BYTES]  <= ev_discard_bytes;
      step_reg[`TJW_CNT_DICT_REFUSED]   <= {{(STEP_W - 1) {1'b0}}, ev_dict_refused};
      step_reg[`TJW_CNT_REG_ERROR]      <= {{(STEP_W - 2) {1'b0}}, ev_reg_errors};
      step_reg[`TJW_CNT_BYTES]          <= ev_bytes;
      step_reg[`TJW_CNT_REQUESTS]       <= {{(STEP_W - 1) {1'b0}}, ev_verdict};
      step_reg[`TJW_CNT_TOKENS]         <= {{(STEP_W - 4) {1'b0}}, ev_tokens};
      step_reg[`TJW_CNT_INPUT_STALL]    <= {{(STEP_W - 1) {1'b0}}, ev_input_stall};
      step_reg[`TJW_CNT_SLOW_FRAMER]    <= {{(STEP_W - 1) {1'b0}}, ev_slow_framer};
      step_reg[`TJW_CNT_SLOW_TOKENIZER] <= {{(STEP_W - 1) {1'b0}}, ev_slow_tokenizer};
      step_reg[`TJW_CNT_SLOW_LANES]     <= {{(STEP_W - 1) {1'b0}}, ev_slow_lanes};
      step_reg[`TJW_CNT_SLOW_INGRESS]   <= {{(STEP_W - 1) {1'b0}}, ev_slow_ingress};
      step_reg[`TJW_CNT_SLICE_WAIT]     <= {{(STEP_W - 1) {1'b0}}, |ev_slice_wait};
      step_reg[`TJW_CNT_ATTACK]         <= {{(STEP_W - 1) {1'b0}}, ev_verdict && ev_verdict_attack};
    end
  end

  // Counter halves
  // The high word takes the low word's carry one cycle late, to keep a 64-bit
  // carry chain out of the cycle. A reader adds the pending carry itself.
  wire [`TJW_COUNTERS*32-1:0] low_flat;
  wire [`TJW_COUNTERS*32-1:0] high_flat;
  wire [`TJW_COUNTERS-1:0] carry_flat;

  genvar g;
  generate
    for (g = 0; g < `TJW_COUNTERS; g = g + 1) begin : g_counter
      reg  [31:0] low_reg;
      reg  [31:0] high_reg;
      reg         carry_reg;
      wire [32:0] low_sum = {1'b0, low_reg} + {{(33 - STEP_W) {1'b0}}, step_reg[g]};

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          low_reg   <= 32'd0;
          high_reg  <= 32'd0;
          carry_reg <= 1'b0;
        end else begin
          low_reg   <= low_sum[31:0];
          carry_reg <= low_sum[32];
          high_reg  <= high_reg + {31'd0, carry_reg};
        end
      end

      assign low_flat[32*g+:32]  = low_reg;
      assign high_flat[32*g+:32] = high_reg;
      assign carry_flat[g]       = carry_reg;
    end
  endgenerate

  // Read select
  assign read_low   = low_flat[32*read_index+:32];
  assign read_high  = high_flat[32*read_index+:32];
  assign read_carry = carry_flat[read_index];

endmodule
