// Hash engine. Every kept token gets its IEEE CRC-32 and CRC-32C over its
// bytes and 16-bit length, and the three Bloom indices h1 + i * h2. Per-byte
// chains run in four eight-byte stages without the state carried from earlier
// beats, and only the carry itself loops, advanced by the beat's byte count
// through a matrix picked one stage ahead. The open token's state is kept per
// flow in a context slice between segments, looked up two stages ahead.
// A bigram slot gets its hash from the shares of its two tokens in the last
// stage, and the last kept token's share is kept per flow in a second slice.

`include "tjw_defs.vh"

module tjw_hash #(
    parameter FLOW_ID_WIDTH   = 12,
    parameter DICT_ADDR_WIDTH = 11
) (
    input wire clk,
    input wire rst_n,

    input  wire                                 s_tok_valid,
    output wire                                 s_tok_ready,
    input  wire [              `TJW_DATA_W-1:0] s_tok_data,
    input  wire [          `TJW_BEAT_BYTES-1:0] s_tok_keep,
    // Starts and end positions give every token's bytes, so member is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `TJW_BEAT_BYTES-1:0] s_tok_member,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          `TJW_BEAT_BYTES-1:0] s_tok_start,
    input  wire [          `TJW_TOKEN_ENDS-1:0] s_tok_end_valid,
    input  wire [`TJW_TOKEN_ENDS*`TJW_TE_W-1:0] s_tok_end,
    input  wire [             `TJW_MARKERS-1:0] s_tok_mark_valid,
    input  wire [   `TJW_MARKERS*`TJW_MK_W-1:0] s_tok_mark,
    input  wire [            FLOW_ID_WIDTH-1:0] s_tok_flow,
    input  wire                                 s_tok_first,
    input  wire                                 s_tok_last,
    input  wire                                 s_tok_init,
    input  wire                                 s_tok_close,

    output wire                                                  m_rec_valid,
    input  wire                                                  m_rec_ready,
    output wire [                           `TJW_TOKEN_ENDS-1:0] m_rec_slot_valid,
    output wire [`TJW_TOKEN_ENDS*`TJW_TR_W(DICT_ADDR_WIDTH)-1:0] m_rec_slot,
    output wire [                              `TJW_MARKERS-1:0] m_rec_mark_valid,
    output wire [                    `TJW_MARKERS*`TJW_MK_W-1:0] m_rec_mark,
    output wire [                             FLOW_ID_WIDTH-1:0] m_rec_flow,
    output wire                                                  m_rec_first,
    output wire                                                  m_rec_last,
    output wire                                                  m_rec_init,
    output wire                                                  m_rec_close,

    output wire ev_slice_wait
);

  localparam ENDS = `TJW_TOKEN_ENDS;
  localparam TR_W = `TJW_TR_W(DICT_ADDR_WIDTH);
  localparam END_W = ENDS * `TJW_TE_W;
  localparam MARK_W = `TJW_MARKERS * `TJW_MK_W;
  localparam CARRY_W = 64;

  // Beat fields as kept along the pipeline
  localparam DATA_LO = 0;
  localparam START_LO = DATA_LO + `TJW_DATA_W;
  localparam COUNT_LO = START_LO + `TJW_BEAT_BYTES;
  localparam END_VALID_LO = COUNT_LO + `TJW_BYTE_COUNT_W;
  localparam END_LO = END_VALID_LO + ENDS;
  localparam MARK_VALID_LO = END_LO + END_W;
  localparam MARK_LO = MARK_VALID_LO + `TJW_MARKERS;
  localparam FLOW_LO = MARK_LO + MARK_W;
  localparam FIRST_BIT = FLOW_LO + FLOW_ID_WIDTH;
  localparam LAST_BIT = FIRST_BIT + 1;
  localparam INIT_BIT = FIRST_BIT + 2;
  localparam CLOSE_BIT = FIRST_BIT + 3;
  localparam BEAT_W = FIRST_BIT + 4;

  localparam OUT_W = ENDS + ENDS * TR_W + `TJW_MARKERS + MARK_W + FLOW_ID_WIDTH + 4;

  // Byte count of a dense beat
  reg [`TJW_BYTE_COUNT_W-1:0] in_count;
  integer lane;
  always @(*) begin
    in_count = {`TJW_BYTE_COUNT_W{1'b0}};
    for (lane = 0; lane < `TJW_BEAT_BYTES; lane = lane + 1) begin
      in_count = in_count + {{(`TJW_BYTE_COUNT_W - 1) {1'b0}}, s_tok_keep[lane]};
    end
  end

  wire [BEAT_W-1:0] in_beat = {
    s_tok_close,
    s_tok_init,
    s_tok_last,
    s_tok_first,
    s_tok_flow,
    s_tok_mark,
    s_tok_mark_valid,
    s_tok_end,
    s_tok_end_valid,
    in_count,
    s_tok_start,
    s_tok_data
  };

  // Restart masks of one eight-byte group. Bit p-1 is set where no token
  // starts in bytes 0 to p-1, so the carried state reaches position p. Bit
  // 8 + 8(p-1) + s is set where none starts in bytes s+1 to p-1, so byte s
  // reaches position p. Bit 72 + 8(p-1) + s is that mask and a start at
  // byte s together, so the restart bit reaches the chains without a gate.
  localparam LIVE_W = 136;

  function [LIVE_W-1:0] live_masks;
    input [7:0] restart;
    integer position;
    integer source;
    reg live;
    begin
      live_masks = {LIVE_W{1'b0}};
      for (position = 1; position <= 8; position = position + 1) begin
        live_masks[position-1] = (restart & ((8'd1 << position) - 8'd1)) == 8'd0;
        for (source = 0; source + 1 < position; source = source + 1) begin
          live = (restart & ((8'd1 << position) - (8'd1 << (source + 1)))) == 8'd0;
          live_masks[8+8*(position-1)+source] = live;
          live_masks[72+8*(position-1)+source] = live && restart[source];
        end
      end
    end
  endfunction

  wire advance;

  // Input buffer, two entries, head is stage 1
  reg [BEAT_W-1:0] head_reg;
  reg [BEAT_W-1:0] spare_reg;
  reg [LIVE_W-1:0] head_live_reg;
  reg [LIVE_W-1:0] spare_live_reg;
  reg head_valid_reg;
  reg spare_valid_reg;
  reg ready_reg;

  // The ready register leaves reset high and is masked during reset, so a
  // beat can be taken in the first cycle after reset.
  assign s_tok_ready = ready_reg && rst_n;

  wire push = s_tok_valid && s_tok_ready;
  wire pop = head_valid_reg && advance;
  wire head_valid_next = (pop || !head_valid_reg) ? (spare_valid_reg || push) : 1'b1;
  wire spare_valid_next = pop ? (spare_valid_reg && push) :
                                (spare_valid_reg || (head_valid_reg && push));

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg  <= 1'b0;
      spare_valid_reg <= 1'b0;
      ready_reg       <= 1'b1;
    end else begin
      head_valid_reg  <= head_valid_next;
      spare_valid_reg <= spare_valid_next;
      ready_reg       <= !(head_valid_next && spare_valid_next);
    end
  end

  always @(posedge clk) begin
    if (pop || !head_valid_reg) begin
      head_reg      <= spare_valid_reg ? spare_reg : in_beat;
      head_live_reg <= spare_valid_reg ? spare_live_reg : live_masks(s_tok_start[7:0]);
    end
    if (push && (spare_valid_reg ? pop : (head_valid_reg && !pop))) begin
      spare_reg      <= in_beat;
      spare_live_reg <= live_masks(s_tok_start[7:0]);
    end
  end

  // Pipeline stages 1 to 6
  reg  [      BEAT_W-1:0] beat_reg         [2:6];
  wire [      BEAT_W-1:0] stage_beat       [1:6];
  reg                     valid_reg        [2:6];
  wire                    stage_valid      [1:6];
  reg  [     CARRY_W-1:0] chain_reg        [2:4];
  reg                     anchored_reg     [2:4];
  reg  [ENDS*CARRY_W-1:0] slot_reg         [2:5];
  reg  [        ENDS-1:0] slot_anchored_reg[2:5];
  reg  [     CARRY_W-1:0] last_reg         [2:5];
  reg                     last_anchored_reg[2:5];

  assign stage_beat[1]  = head_reg;
  assign stage_valid[1] = head_valid_reg;

  genvar stage;
  generate
    for (stage = 2; stage <= 6; stage = stage + 1) begin : g_valid
      assign stage_valid[stage] = valid_reg[stage];
      assign stage_beat[stage]  = beat_reg[stage];

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[stage] <= 1'b0;
        end else if (advance) begin
          valid_reg[stage] <= stage_valid[stage-1];
        end
      end

      always @(posedge clk) begin
        if (advance) begin
          beat_reg[stage] <= stage_beat[stage-1];
        end
      end
    end
  endgenerate

  // End positions per slot
  function [ENDS*`TJW_POS_W-1:0] end_positions;
    input [BEAT_W-1:0] beat;
    integer slot;
    begin
      for (slot = 0; slot < ENDS; slot = slot + 1) begin
        end_positions[slot*`TJW_POS_W+:`TJW_POS_W] = beat[END_LO+slot*`TJW_TE_W+:`TJW_POS_W];
      end
    end
  endfunction

  // Chain groups 0 to 3
  wire [     CARRY_W-1:0] group_chain        [0:3];
  wire                    group_anchored     [0:3];
  wire [ENDS*CARRY_W-1:0] group_slot         [0:3];
  wire [        ENDS-1:0] group_slot_anchored[0:3];
  wire [     CARRY_W-1:0] group_last         [0:3];
  wire                    group_last_anchored[0:3];

  // Every group's masks are registered from the stage before, to keep the
  // start bits' fan-out out of the chain stages
  reg  [      LIVE_W-1:0] live_reg           [2:4];

  genvar group;
  generate
    for (group = 0; group < 4; group = group + 1) begin : g_group
      wire [      BEAT_W-1:0] beat = stage_beat[group+1];
      wire [     CARRY_W-1:0] chain_in;
      wire                    anchored_in;
      wire [ENDS*CARRY_W-1:0] slot_in;
      wire [        ENDS-1:0] slot_anchored_in;
      wire [     CARRY_W-1:0] last_in;
      wire                    last_anchored_in;
      wire [      LIVE_W-1:0] live;

      if (group == 0) begin : g_first
        assign live             = head_live_reg;
        assign chain_in         = {CARRY_W{1'b0}};
        assign anchored_in      = 1'b0;
        assign slot_in          = {(ENDS * CARRY_W) {1'b0}};
        assign slot_anchored_in = {ENDS{1'b0}};
        assign last_in          = {CARRY_W{1'b0}};
        assign last_anchored_in = 1'b0;
      end else begin : g_next
        assign live             = live_reg[group+1];
        assign chain_in         = chain_reg[group+1];
        assign anchored_in      = anchored_reg[group+1];
        assign slot_in          = slot_reg[group+1];
        assign slot_anchored_in = slot_anchored_reg[group+1];
        assign last_in          = last_reg[group+1];
        assign last_anchored_in = last_anchored_reg[group+1];
      end

      tjw_hash_chain #(
          .BASE(group * 8)
      ) u_chain (
          .data_in          (beat[DATA_LO+group*64+:64]),
          .start_in         (beat[START_LO+group*8+:8]),
          .state_live       (live[7:0]),
          .source_live      (live[71:8]),
          .restart_live     (live[135:72]),
          .byte_count       (beat[COUNT_LO+:`TJW_BYTE_COUNT_W]),
          .end_pos          (end_positions(beat)),
          .chain_in         (chain_in),
          .anchored_in      (anchored_in),
          .slot_in          (slot_in),
          .slot_anchored_in (slot_anchored_in),
          .last_in          (last_in),
          .last_anchored_in (last_anchored_in),
          .chain_out        (group_chain[group]),
          .anchored_out     (group_anchored[group]),
          .slot_out         (group_slot[group]),
          .slot_anchored_out(group_slot_anchored[group]),
          .last_out         (group_last[group]),
          .last_anchored_out(group_last_anchored[group])
      );

      // The last group's running chain is only needed through its captures
      if (group < 3) begin : g_chain
        always @(posedge clk) begin
          if (advance) begin
            chain_reg[group+2]    <= group_chain[group];
            anchored_reg[group+2] <= group_anchored[group];
            live_reg[group+2]     <= live_masks(beat[START_LO+(group+1)*8+:8]);
          end
        end
      end

      always @(posedge clk) begin
        if (advance) begin
          slot_reg[group+2]          <= group_slot[group];
          slot_anchored_reg[group+2] <= group_slot_anchored[group];
          last_reg[group+2]          <= group_last[group];
          last_anchored_reg[group+2] <= group_last_anchored[group];
        end
      end
    end
  endgenerate

  // Context slices
  localparam TERMS_W = 2 * DICT_ADDR_WIDTH;

  wire lookup_ready;
  wire [CARRY_W-1:0] ctx_data;
  reg store_pending_reg;
  reg [FLOW_ID_WIDTH-1:0] work_flow_reg;
  reg work_valid_reg;
  reg [CARRY_W-1:0] carry_reg;

  wire pair_lookup_ready;
  wire [TERMS_W-1:0] pair_ctx_data;
  reg pair_store_pending_reg;
  reg [FLOW_ID_WIDTH-1:0] pair_flow_reg;
  reg pair_valid_reg;
  wire [TERMS_W-1:0] pair_store_data;

  wire [BEAT_W-1:0] beat3 = stage_beat[3];
  wire [BEAT_W-1:0] beat4 = stage_beat[4];
  wire lookup_needed = stage_valid[3] && beat3[FIRST_BIT] && !beat3[INIT_BIT];
  wire pair_lookup_needed = stage_valid[4] && beat4[FIRST_BIT] && !beat4[INIT_BIT];
  wire out_room;

  // Each lookup waits for the output and for the other slice, so that it
  // always moves on with the beat, and ctx_data is still held when the beat
  // leaves the stage after.
  wire lookup_valid = lookup_needed && out_room && (!pair_lookup_needed || pair_lookup_ready);
  wire pair_lookup_valid = pair_lookup_needed && out_room && (!lookup_needed || lookup_ready);
  assign advance = out_room && (!lookup_needed || lookup_ready) &&
      (!pair_lookup_needed || pair_lookup_ready);
  assign ev_slice_wait = out_room &&
      ((lookup_needed && !lookup_ready) || (pair_lookup_needed && !pair_lookup_ready));

  // The wait cycles of both slices are counted here, so their own events stay open
  /* verilator lint_off PINCONNECTEMPTY */
  tjw_ctx_slice #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .DATA_WIDTH   (CARRY_W)
  ) u_slice (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(lookup_valid),
      .lookup_flow (beat3[FLOW_LO+:FLOW_ID_WIDTH]),
      .lookup_ready(lookup_ready),
      .ctx_data    (ctx_data),
      .store_valid (store_pending_reg),
      .store_flow  (work_flow_reg),
      .store_data  (carry_reg),
      .wait_event  ()
  );

  // The last kept token's first-token share, looked up a stage later than
  // the carry because it is stored a stage later
  tjw_ctx_slice #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .DATA_WIDTH   (TERMS_W)
  ) u_pair_slice (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(pair_lookup_valid),
      .lookup_flow (beat4[FLOW_LO+:FLOW_ID_WIDTH]),
      .lookup_ready(pair_lookup_ready),
      .ctx_data    (pair_ctx_data),
      .store_valid (pair_store_pending_reg),
      .store_flow  (pair_flow_reg),
      .store_data  (pair_store_data),
      .wait_event  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Carry source and advance matrices, picked in stage 4
  wire [BEAT_W-1:0] beat5 = stage_beat[5];
  wire [FLOW_ID_WIDTH-1:0] flow4 = beat4[FLOW_LO+:FLOW_ID_WIDTH];
  wire [FLOW_ID_WIDTH-1:0] flow5 = beat5[FLOW_LO+:FLOW_ID_WIDTH];
  wire [`TJW_BYTE_COUNT_W-1:0] count4 = beat4[COUNT_LO+:`TJW_BYTE_COUNT_W];

  // A bigram in slot 0 belongs to the previous piece, so the token that can
  // continue from the carry is then in slot 1
  wire bigram4 = beat4[END_LO+`TJW_TE_BIGRAM];
  wire [`TJW_POS_W-1:0] pos4 = bigram4 ? beat4[END_LO+`TJW_TE_W+:`TJW_POS_W] :
                                         beat4[END_LO+:`TJW_POS_W];

  // A segment that follows one of its own flow takes the carry register,
  // because that store reaches the slice after the lookup. Any earlier
  // store is forwarded by the slice.
  wire bypass = stage_valid[5] ? (flow5 == flow4) : (work_valid_reg && work_flow_reg == flow4);
  wire start4 = beat4[FIRST_BIT];
  wire init4 = beat4[INIT_BIT];

  wire [2*1024-1:0] count_matrix;
  wire [2*1024-1:0] pos_matrix;

  tjw_hash_advance #(
      .POLY(32'hEDB88320)
  ) u_count_crc32 (
      .bytes (count4),
      .matrix(count_matrix[0+:1024])
  );

  tjw_hash_advance #(
      .POLY(32'h82F63B78)
  ) u_count_crc32c (
      .bytes (count4),
      .matrix(count_matrix[1024+:1024])
  );

  // Only the first token slot can hold a token that began in an earlier beat
  tjw_hash_advance #(
      .POLY(32'hEDB88320)
  ) u_pos_crc32 (
      .bytes (pos4),
      .matrix(pos_matrix[0+:1024])
  );

  tjw_hash_advance #(
      .POLY(32'h82F63B78)
  ) u_pos_crc32c (
      .bytes (pos4),
      .matrix(pos_matrix[1024+:1024])
  );

  reg [2*1024-1:0] count_matrix_reg;
  reg [2*1024-1:0] pos_matrix_reg;
  reg [CARRY_W-1:0] ctx_reg;
  reg use_ctx_reg;
  reg use_carry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      use_ctx_reg   <= 1'b0;
      use_carry_reg <= 1'b0;
    end else if (advance) begin
      use_ctx_reg   <= start4 && !init4 && !bypass;
      use_carry_reg <= !start4 || (!init4 && bypass);
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      count_matrix_reg <= count_matrix;
      pos_matrix_reg   <= pos_matrix;
      ctx_reg          <= ctx_data;
    end
  end

  // Carry stage. The loop is a two-way select, one matrix product and the
  // xor with the beat's own chain.
  wire [CARRY_W-1:0] carry_in = ({CARRY_W{use_ctx_reg}} & ctx_reg) |
                                ({CARRY_W{use_carry_reg}} & carry_reg);
  wire [CARRY_W-1:0] carry_by_count;
  wire [CARRY_W-1:0] carry_by_pos;

  genvar row;
  generate
    for (row = 0; row < CARRY_W; row = row + 1) begin : g_product
      localparam HALF = row / 32;
      assign carry_by_count[row] = ^(count_matrix_reg[row*32+:32] & carry_in[HALF*32+:32]);
      assign carry_by_pos[row]   = ^(pos_matrix_reg[row*32+:32] & carry_in[HALF*32+:32]);
    end
  endgenerate

  wire [CARRY_W-1:0] carry_next = last_anchored_reg[5] ? last_reg[5] :
                                  (last_reg[5] ^ carry_by_count);

  wire bigram5 = beat5[END_LO+`TJW_TE_BIGRAM];
  wire [ENDS*CARRY_W-1:0] final_slots = {
    slot_reg[5][ENDS*CARRY_W-1:2*CARRY_W],
    (bigram5 && !slot_anchored_reg[5][1]) ?
        (slot_reg[5][CARRY_W+:CARRY_W] ^ carry_by_pos) : slot_reg[5][CARRY_W+:CARRY_W],
    slot_anchored_reg[5][0] ? slot_reg[5][CARRY_W-1:0] : (slot_reg[5][CARRY_W-1:0] ^ carry_by_pos)
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      work_valid_reg    <= 1'b0;
      store_pending_reg <= 1'b0;
    end else begin
      store_pending_reg <= advance && stage_valid[5] && beat5[LAST_BIT];
      if (advance && stage_valid[5]) begin
        work_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (advance && stage_valid[5]) begin
      carry_reg     <= carry_next;
      work_flow_reg <= flow5;
    end
  end

  reg [ENDS*CARRY_W-1:0] final_reg;
  always @(posedge clk) begin
    if (advance) begin
      final_reg <= final_slots;
    end
  end

  // Bigram shares. As for the carry, a segment that follows one of its own
  // flow takes the working registers, because that store reaches the slice
  // after the lookup.
  wire [BEAT_W-1:0] beat6 = stage_beat[6];
  wire [FLOW_ID_WIDTH-1:0] flow6 = beat6[FLOW_LO+:FLOW_ID_WIDTH];
  wire pair_bypass = stage_valid[6] ? (flow6 == flow5) : (pair_valid_reg && pair_flow_reg == flow5);
  wire start5 = beat5[FIRST_BIT];
  wire init5 = beat5[INIT_BIT];
  wire [ENDS*TERMS_W-1:0] pair_hash;

  tjw_hash_pair #(
      .ADDR_WIDTH(DICT_ADDR_WIDTH)
  ) u_pair (
      .clk        (clk),
      .advance    (advance),
      .end_valid5 (beat5[END_VALID_LO+:ENDS]),
      .end5       (beat5[END_LO+:END_W]),
      .use_ctx5   (start5 && !init5 && !pair_bypass),
      .use_work5  (!start5 || (!init5 && pair_bypass)),
      .ctx_terms5 (pair_ctx_data),
      .valid6     (stage_valid[6]),
      .final_state(final_reg),
      .end6       (beat6[END_LO+:END_W]),
      .pair_hash  (pair_hash),
      .last_terms (pair_store_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_reg         <= 1'b0;
      pair_store_pending_reg <= 1'b0;
    end else begin
      pair_store_pending_reg <= advance && stage_valid[6] && beat6[LAST_BIT];
      if (advance && stage_valid[6]) begin
        pair_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (advance && stage_valid[6]) begin
      pair_flow_reg <= flow6;
    end
  end

  // Length bytes, final xor and indices
  wire [ENDS-1:0] out_slot_valid;
  wire [ENDS*TR_W-1:0] out_slot;

  genvar slot;
  generate
    for (slot = 0; slot < ENDS; slot = slot + 1) begin : g_slot
      // The position was used up in the chain stages
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`TJW_TE_W-1:0] token_end = beat6[END_LO+slot*`TJW_TE_W+:`TJW_TE_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [`TJW_TOKEN_LEN_W-1:0] length = token_end[`TJW_TE_LEN];
      wire image = token_end[`TJW_TE_IMAGE];
      wire no_dict = token_end[`TJW_TE_NO_DICT];
      wire keep = token_end[`TJW_TE_KEEP];
      wire bigram = token_end[`TJW_TE_BIGRAM];
      wire [CARRY_W-1:0] low_byte;
      // Only the index bits of h1 and h2 are used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CARRY_W-1:0] high_byte;
      /* verilator lint_on UNUSEDSIGNAL */

      tjw_hash_step #(
          .POLY(32'hEDB88320)
      ) u_low_crc32 (
          .state_in (final_reg[slot*CARRY_W+:32]),
          .data_in  (length[7:0]),
          .restart  (1'b0),
          .state_out(low_byte[31:0])
      );

      tjw_hash_step #(
          .POLY(32'h82F63B78)
      ) u_low_crc32c (
          .state_in (final_reg[slot*CARRY_W+32+:32]),
          .data_in  (length[7:0]),
          .restart  (1'b0),
          .state_out(low_byte[63:32])
      );

      tjw_hash_step #(
          .POLY(32'hEDB88320)
      ) u_high_crc32 (
          .state_in (low_byte[31:0]),
          .data_in  (length[15:8]),
          .restart  (1'b0),
          .state_out(high_byte[31:0])
      );

      tjw_hash_step #(
          .POLY(32'h82F63B78)
      ) u_high_crc32c (
          .state_in (low_byte[63:32]),
          .data_in  (length[15:8]),
          .restart  (1'b0),
          .state_out(high_byte[63:32])
      );

      wire [TERMS_W-1:0] pair = pair_hash[slot*TERMS_W+:TERMS_W];
      wire [DICT_ADDR_WIDTH-1:0] h1 = bigram ? pair[DICT_ADDR_WIDTH-1:0] :
                                               ~high_byte[DICT_ADDR_WIDTH-1:0];
      wire [DICT_ADDR_WIDTH-1:0] h2 = bigram ? pair[TERMS_W-1:DICT_ADDR_WIDTH] :
                                               ~high_byte[32+:DICT_ADDR_WIDTH];
      wire [DICT_ADDR_WIDTH-1:0] index0 = h1;
      wire [DICT_ADDR_WIDTH-1:0] index1 = h1 + h2;
      wire [DICT_ADDR_WIDTH-1:0] index2 = h1 + {h2[DICT_ADDR_WIDTH-2:0], 1'b0};

      assign out_slot[slot*TR_W+:TR_W] = {bigram, no_dict, image, index2, index1, index0};
      assign out_slot_valid[slot] = beat6[END_VALID_LO+slot] && keep;
    end
  endgenerate

  // Output buffer
  wire [OUT_W-1:0] out_data = {
    beat6[CLOSE_BIT],
    beat6[INIT_BIT],
    beat6[LAST_BIT],
    beat6[FIRST_BIT],
    beat6[FLOW_LO+:FLOW_ID_WIDTH],
    beat6[MARK_LO+:MARK_W],
    beat6[MARK_VALID_LO+:`TJW_MARKERS],
    out_slot,
    out_slot_valid
  };
  wire [OUT_W-1:0] rec_data;

  // The stage enables take the buffer's ready before its rst_n gate, to keep
  // the late reset input off every stage register. The stages may then move
  // in reset, which does no harm because every control register they feed
  // is reset in that cycle.
  tjw_skid #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (stage_valid[6] && advance),
      .s_ready        (),
      .s_ready_ungated(out_room),
      .s_data         (out_data),
      .m_valid        (m_rec_valid),
      .m_ready        (m_rec_ready),
      .m_data         (rec_data)
  );

  assign {
    m_rec_close,
    m_rec_init,
    m_rec_last,
    m_rec_first,
    m_rec_flow,
    m_rec_mark,
    m_rec_mark_valid,
    m_rec_slot,
    m_rec_slot_valid
  } = rec_data;

endmodule
