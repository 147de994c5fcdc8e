// Decision unit. Score records land in a flop FIFO that takes two a cycle and
// is sized for every credit, so it can never refuse one. One record a cycle
// has its thresholds, pairwise compares, winner and verdict record worked out
// straight into the output register of the skid buffer on m_axis_verdict. A
// record that finds the FIFO empty while the buffer takes one skips the FIFO.

`include "tjw_defs.vh"

module tjw_decision #(
    parameter FLOW_ID_WIDTH = 12,
    parameter FIFO_DEPTH    = `TJW_CREDITS
) (
    input wire clk,
    input wire rst_n,

    input wire [                         1:0] s_sr_valid,
    input wire [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] s_sr0,
    input wire [`TJW_SR_W(FLOW_ID_WIDTH)-1:0] s_sr1,

    input wire [`TJW_SCORES_W-1:0] cfg_thresh,

    output wire                      m_axis_verdict_tvalid,
    input  wire                      m_axis_verdict_tready,
    output wire [`TJW_VERDICT_W-1:0] m_axis_verdict_tdata,

    output wire                   credit_return,
    output wire                   img_release,
    output wire                   img_release_image,
    output wire                   ev_verdict,
    output wire [            2:0] ev_verdict_class,
    output wire                   ev_verdict_attack,
    output wire [`TJW_FLAG_W-1:0] ev_verdict_flags
);

  localparam SR_W = `TJW_SR_W(FLOW_ID_WIDTH);
  localparam ADDR_W = $clog2(FIFO_DEPTH);
  localparam PTR_W = ADDR_W + 1;
  localparam CLASSES = `TJW_CLASSES;
  localparam SCORE_W = `TJW_SCORE_W;
  localparam VERDICT_W = `TJW_VERDICT_W;
  localparam FLAG_W = `TJW_FLAG_W;
  localparam PAIRS = CLASSES * (CLASSES - 1) / 2;

  // Index of the compare of classes high > low in the pair vector
  function integer pair;
    input integer high;
    input integer low;
    begin
      pair = high * (high - 1) / 2 + low;
    end
  endfunction

  // Score compares built from byte compares. Area recovery would otherwise
  // turn each into a 32-bit ripple, which is too slow on the fall-through
  // path from s_sr0.
  function [3:0] byte_greater;
    input [SCORE_W-1:0] left;
    input [SCORE_W-1:0] right;
    integer part;
    begin
      for (part = 0; part < 4; part = part + 1) begin
        byte_greater[part] = left[part*8+:8] > right[part*8+:8];
      end
    end
  endfunction

  function [3:0] byte_equal;
    input [SCORE_W-1:0] left;
    input [SCORE_W-1:0] right;
    integer part;
    begin
      for (part = 0; part < 4; part = part + 1) begin
        byte_equal[part] = left[part*8+:8] == right[part*8+:8];
      end
    end
  endfunction

  function at_least;
    input [SCORE_W-1:0] left;
    input [SCORE_W-1:0] right;
    reg [3:0] greater;
    reg [3:0] equal;
    begin
      greater = byte_greater(left, right);
      equal = byte_equal(left, right);
      at_least = greater[3] || equal[3] && (greater[2] || equal[2] &&
          (greater[1] || equal[1] && (greater[0] || equal[0])));
    end
  endfunction

  function above;
    input [SCORE_W-1:0] left;
    input [SCORE_W-1:0] right;
    begin
      above = !at_least(right, left);
    end
  endfunction

  // Record FIFO, one flat vector so that synthesis builds flops and no memory
  reg [FIFO_DEPTH*SR_W-1:0] fifo_reg;
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [FIFO_DEPTH-1:0] read_select_reg;

  wire empty = write_ptr_reg == read_ptr_reg;
  wire advance;
  wire pop = advance && !empty;

  // A record that finds the FIFO empty and the path moving skips the FIFO.
  // The second record of that cycle then takes the first write slot.
  wire fall_through = advance && empty && s_sr_valid[0];
  wire take = pop || fall_through;
  wire [1:0] write_valid = fall_through ? {1'b0, s_sr_valid[1]} : s_sr_valid;
  wire [SR_W-1:0] write_first = fall_through ? s_sr1 : s_sr0;

  wire [ADDR_W-1:0] write_addr = write_ptr_reg[ADDR_W-1:0];
  wire [ADDR_W-1:0] write_addr_next = write_addr + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg   <= {PTR_W{1'b0}};
      read_ptr_reg    <= {PTR_W{1'b0}};
      read_select_reg <= {{(FIFO_DEPTH - 1) {1'b0}}, 1'b1};
    end else begin
      write_ptr_reg <= write_ptr_reg + {{(PTR_W - 1) {1'b0}}, write_valid[0]} +
          {{(PTR_W - 1) {1'b0}}, write_valid[1]};
      if (pop) begin
        read_ptr_reg    <= read_ptr_reg + 1'b1;
        read_select_reg <= {read_select_reg[FIFO_DEPTH-2:0], read_select_reg[FIFO_DEPTH-1]};
      end
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < FIFO_DEPTH; entry = entry + 1) begin : g_entry
      localparam [ADDR_W-1:0] ENTRY = entry;

      always @(posedge clk) begin
        if (write_valid[0] && write_addr == ENTRY) begin
          fifo_reg[entry*SR_W+:SR_W] <= write_first;
        end else if (write_valid[1] && write_addr_next == ENTRY) begin
          fifo_reg[entry*SR_W+:SR_W] <= s_sr1;
        end
      end
    end
  endgenerate

  // Head as a flat AND-OR on the one-hot read select, which keeps the read
  // mux shallow in front of the compares
  reg [SR_W-1:0] head;
  integer slot;

  always @(*) begin
    head = {SR_W{1'b0}};
    for (slot = 0; slot < FIFO_DEPTH; slot = slot + 1) begin
      head = head | (fifo_reg[slot*SR_W+:SR_W] & {SR_W{read_select_reg[slot]}});
    end
  end

  wire [SR_W-1:0] record = empty ? s_sr0 : head;
  wire [CLASSES*SCORE_W-1:0] scores = record[`TJW_SR_SCORES(FLOW_ID_WIDTH)];

  // Thresholds and pairwise compares side by side on the raw scores
  wire [CLASSES-1:0] passed;
  wire [PAIRS-1:0] raw_greater;

  genvar high;
  genvar low;
  generate
    for (high = 0; high < CLASSES; high = high + 1) begin : g_threshold
      wire [SCORE_W-1:0] score = scores[high*SCORE_W+:SCORE_W];

      assign passed[high] = at_least(score, cfg_thresh[high*SCORE_W+:SCORE_W]);
    end

    for (high = 1; high < CLASSES; high = high + 1) begin : g_high
      for (low = 0; low < high; low = low + 1) begin : g_low
        localparam PAIR = pair(high, low);

        assign raw_greater[PAIR] = above(
            scores[high*SCORE_W+:SCORE_W], scores[low*SCORE_W+:SCORE_W]
        );
      end
    end
  endgenerate

  // Compare of the effective scores, where a score below its threshold
  // counts as zero
  wire [PAIRS-1:0] greater;

  generate
    for (high = 1; high < CLASSES; high = high + 1) begin : g_effective_high
      wire nonzero = |scores[high*SCORE_W+:SCORE_W];

      for (low = 0; low < high; low = low + 1) begin : g_effective_low
        localparam PAIR = pair(high, low);

        assign greater[PAIR] = passed[high] && nonzero && (!passed[low] || raw_greater[PAIR]);
      end
    end
  endgenerate

  // A class wins when it beats every lower class and no higher class beats it
  reg [CLASSES-1:0] winner;
  reg [2:0] winner_class;
  integer candidate;
  integer other;

  always @(*) begin
    for (candidate = 0; candidate < CLASSES; candidate = candidate + 1) begin
      winner[candidate] = 1'b1;
      for (other = 0; other < CLASSES; other = other + 1) begin
        if (other < candidate) begin
          winner[candidate] = winner[candidate] && greater[pair(candidate, other)];
        end else if (other > candidate) begin
          winner[candidate] = winner[candidate] && !greater[pair(other, candidate)];
        end
      end
    end
    winner_class = 3'd0;
    for (candidate = 0; candidate < CLASSES; candidate = candidate + 1) begin
      if (winner[candidate]) begin
        winner_class = winner_class | candidate[2:0];
      end
    end
  end

  // Verdict record
  wire [FLAG_W-1:0] flags = record[`TJW_SR_FLAGS(FLOW_ID_WIDTH)];
  reg [VERDICT_W-1:0] verdict;

  always @(*) begin
    verdict = {VERDICT_W{1'b0}};
    verdict[`TJW_VD_FLOW] = {{(16 - FLOW_ID_WIDTH) {1'b0}}, record[`TJW_SR_FLOW(FLOW_ID_WIDTH)]};
    verdict[`TJW_VD_REQNUM] = record[`TJW_SR_REQNUM(FLOW_ID_WIDTH)];
    verdict[`TJW_VD_CLASS] = winner_class;
    verdict[`TJW_VD_ATTACK] = winner_class != 3'd0;
    verdict[`TJW_VD_IMAGE] = record[`TJW_SR_IMAGE(FLOW_ID_WIDTH)] && !flags[`TJW_FLAG_NO_DICT];
    verdict[`TJW_VD_TOKENS] = record[`TJW_SR_TOKENS(FLOW_ID_WIDTH)];
    verdict[`TJW_VD_FLAGS] = flags;
    verdict[`TJW_VD_SCORES] = scores;
  end

  // Output buffer, whose output register is the verdict stage. We take its
  // ready before the rst_n gate, because through the fall-through it reaches
  // every FIFO write enable and reset arrives late. A record taken in reset
  // goes nowhere, because the buffer gates its own input and the pointers
  // and credit are reset.
  wire skid_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  tjw_skid #(
      .WIDTH(VERDICT_W)
  ) u_output (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (take),
      .s_ready        (),
      .s_data         (verdict),
      .m_valid        (m_axis_verdict_tvalid),
      .m_ready        (m_axis_verdict_tready),
      .m_data         (m_axis_verdict_tdata),
      .s_ready_ungated(skid_ready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign advance = skid_ready;

  // Credits and events, one cycle after the take or the transfer
  wire              verdict_fire = m_axis_verdict_tvalid && m_axis_verdict_tready;
  wire [FLAG_W-1:0] verdict_flags = m_axis_verdict_tdata[`TJW_VD_FLAGS];
  reg               credit_reg;
  reg               release_reg;
  reg               event_reg;
  reg               release_image_reg;
  reg  [       2:0] event_class_reg;
  reg               event_attack_reg;
  reg  [FLAG_W-1:0] event_flags_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg  <= 1'b0;
      release_reg <= 1'b0;
      event_reg   <= 1'b0;
    end else begin
      credit_reg  <= take;
      release_reg <= verdict_fire && !verdict_flags[`TJW_FLAG_NO_DICT];
      event_reg   <= verdict_fire;
    end
  end

  always @(posedge clk) begin
    release_image_reg <= m_axis_verdict_tdata[`TJW_VD_IMAGE];
    event_class_reg   <= m_axis_verdict_tdata[`TJW_VD_CLASS];
    event_attack_reg  <= m_axis_verdict_tdata[`TJW_VD_ATTACK];
    event_flags_reg   <= verdict_flags;
  end

  assign credit_return     = credit_reg;
  assign img_release       = release_reg;
  assign img_release_image = release_image_reg;
  assign ev_verdict        = event_reg;
  assign ev_verdict_class  = event_class_reg;
  assign ev_verdict_attack = event_attack_reg;
  assign ev_verdict_flags  = event_flags_reg;

endmodule
