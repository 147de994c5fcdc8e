// Tokenizer: delimiter classes, token starts and ends, lengths and the keep
// decision for every normalized beat.
// We classify all 32 bytes against DELIM_CLASS, then find and count the ends
// that lie inside the beat, and last resolve the token left open by the flow's
// earlier bytes and fill the end slots. That open token is the per-flow state
// and sits in the context slice between segments. A beat with more than 16
// listed ends leaves in pieces.
// Term bigrams take a second slot after every end whose token can pair, which
// we reserve in stage D from the token alone. Whether the pair forms is a scan
// over the ends, also done in stage D up to the flow's chain state, which the
// last stage applies.
// The first HOST token end of each request is its Host key. Stage I lists every
// HOST end that can be the key, and the last stage sets KEY on it unless the
// flow's earlier bytes gave the request its key already. A piece carries two
// keys at most, so a beat is also cut before the second and the fourth key
// candidate that follows a request end.

`include "tjw_defs.vh"

module tjw_tokenizer #(
    parameter FLOW_ID_WIDTH = 12
) (
    input wire clk,
    input wire rst_n,

    input  wire                                  s_norm_valid,
    output wire                                  s_norm_ready,
    input  wire [               `TJW_DATA_W-1:0] s_norm_data,
    input  wire [           `TJW_BEAT_BYTES-1:0] s_norm_keep,
    input  wire [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] s_norm_section,
    input  wire [           `TJW_BEAT_BYTES-1:0] s_norm_image,
    input  wire [           `TJW_BEAT_BYTES-1:0] s_norm_no_dict,
    input  wire [              `TJW_MARKERS-1:0] s_norm_mark_valid,
    input  wire [    `TJW_MARKERS*`TJW_MK_W-1:0] s_norm_mark,
    input  wire [             FLOW_ID_WIDTH-1:0] s_norm_flow,
    input  wire [ `TJW_CTX_W(FLOW_ID_WIDTH)-1:0] s_norm_ctx,
    input  wire                                  s_norm_first,
    input  wire                                  s_norm_last,
    input  wire                                  s_norm_init,
    input  wire                                  s_norm_conn,
    input  wire                                  s_norm_close,
    input  wire [              `TJW_VHOST_W-1:0] s_norm_vhost,
    input  wire                                  s_norm_bound,

    input wire [ `TJW_DELIM_TABLE_W-1:0] cfg_delim,
    input wire [        `TJW_MASK_W-1:0] cfg_section_mask,
    input wire [   `TJW_TOKEN_LEN_W-1:0] cfg_min_len,
    input wire [2*`TJW_BIGRAM_OPT_W-1:0] cfg_bigram,

    output reg                                  m_tok_valid,
    input  wire                                 m_tok_ready,
    output reg  [              `TJW_DATA_W-1:0] m_tok_data,
    output reg  [          `TJW_BEAT_BYTES-1:0] m_tok_keep,
    output reg  [          `TJW_BEAT_BYTES-1:0] m_tok_member,
    output reg  [          `TJW_BEAT_BYTES-1:0] m_tok_start,
    output reg  [          `TJW_TOKEN_ENDS-1:0] m_tok_end_valid,
    output reg  [`TJW_TOKEN_ENDS*`TJW_TE_W-1:0] m_tok_end,
    output reg  [             `TJW_MARKERS-1:0] m_tok_mark_valid,
    output reg  [   `TJW_MARKERS*`TJW_MK_W-1:0] m_tok_mark,
    output reg  [            FLOW_ID_WIDTH-1:0] m_tok_flow,
    output reg  [`TJW_CTX_W(FLOW_ID_WIDTH)-1:0] m_tok_ctx,
    output reg                                  m_tok_first,
    output reg                                  m_tok_last,
    output reg                                  m_tok_init,
    output reg                                  m_tok_conn,
    output reg                                  m_tok_close,
    output reg  [             `TJW_VHOST_W-1:0] m_tok_vhost,
    output reg                                  m_tok_bound,

    output reg  ev_slow,
    output wire ev_slice_wait
);

  localparam CTX_W = `TJW_CTX_W(FLOW_ID_WIDTH);
  localparam BYTES = `TJW_BEAT_BYTES;
  localparam SEC_W = `TJW_SEC_W;
  localparam POS_W = `TJW_POS_W;
  localparam MARKERS = `TJW_MARKERS;
  localparam MK_W = `TJW_MK_W;
  localparam SLOTS = `TJW_TOKEN_ENDS;
  localparam TE_W = `TJW_TE_W;
  localparam DELIM_W = `TJW_DELIM_W;
  localparam OPT_W = `TJW_BIGRAM_OPT_W;
  localparam VHOST_W = `TJW_VHOST_W;
  localparam CARRY_W = 27;
  localparam SKID_W = `TJW_DATA_W + BYTES * (SEC_W + 3) + MARKERS * (MK_W + 1) + FLOW_ID_WIDTH +
      CTX_W + VHOST_W + 6;

  `include "tjw_tokenizer.vh"

  // Sum of two counts up to four, each as a thermometer
  function [3:0] tally_sum;
    input [3:0] a;
    input [3:0] b;
    begin
      tally_sum[0] = a[0] || b[0];
      tally_sum[1] = a[1] || b[1] || (a[0] && b[0]);
      tally_sum[2] = a[2] || b[2] || (a[1] && b[0]) || (a[0] && b[1]);
      tally_sum[3] = a[3] || b[3] || (a[2] && b[0]) || (a[1] && b[1]) || (a[0] && b[2]);
    end
  endfunction

  // Input skid buffer
  wire                     in_valid;
  wire                     in_ready;
  wire [       SKID_W-1:0] in_bus;
  wire [  `TJW_DATA_W-1:0] in_data;
  wire [        BYTES-1:0] in_keep;
  wire [  BYTES*SEC_W-1:0] in_section;
  wire [        BYTES-1:0] in_image;
  wire [        BYTES-1:0] in_no_dict;
  wire [      MARKERS-1:0] in_mark_valid;
  wire [ MARKERS*MK_W-1:0] in_mark;
  wire [FLOW_ID_WIDTH-1:0] in_flow;
  wire [        CTX_W-1:0] in_ctx;
  wire                     in_first;
  wire                     in_last;
  wire                     in_init;
  wire                     in_conn;
  wire                     in_close;
  wire [      VHOST_W-1:0] in_vhost;
  wire                     in_bound;

  tjw_skid #(
      .WIDTH(SKID_W)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_norm_valid),
      .s_ready(s_norm_ready),
      .s_data({
        s_norm_data,
        s_norm_keep,
        s_norm_section,
        s_norm_image,
        s_norm_no_dict,
        s_norm_mark_valid,
        s_norm_mark,
        s_norm_flow,
        s_norm_ctx,
        s_norm_first,
        s_norm_last,
        s_norm_init,
        s_norm_conn,
        s_norm_close,
        s_norm_vhost,
        s_norm_bound
      }),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data(in_bus),
      .s_ready_ungated()
  );

  assign {in_data, in_keep, in_section, in_image, in_no_dict, in_mark_valid, in_mark, in_flow,
          in_ctx, in_first, in_last, in_init, in_conn, in_close, in_vhost, in_bound} = in_bus;

  // Delimiter lookup
  reg     [  BYTES-1:0] token;
  reg     [  BYTES-1:0] link;
  reg     [    BYTES:0] mark_at;
  reg     [  POS_W-1:0] mark_pos;
  reg     [  POS_W-1:0] count;
  reg     [DELIM_W-1:0] delim_class;
  reg     [  SEC_W-1:0] section;
  integer               i;
  integer               m;

  always @* begin
    count = {POS_W{1'b0}};
    for (i = 0; i < BYTES; i = i + 1) begin
      delim_class = cfg_delim[in_data[i*8+:8]*DELIM_W+:DELIM_W];
      section     = in_section[i*SEC_W+:SEC_W];
      token[i]    = in_keep[i] && section_bit(section, ~delim_class);
      if (in_keep[i]) begin
        count = i[POS_W-1:0] + 1'b1;
      end
    end
  end

  // Request ends and the ends inside the beat
  reg                             boundary;
  reg                             closing;
  reg     [              BYTES:0] kept_above;
  reg     [              BYTES:0] at_end;
  reg     [              BYTES:0] end_inner;
  reg     [              BYTES:0] listed_inner;
  reg     [MARKERS*(BYTES+1)-1:0] mark_upto;
  integer                         p;
  integer                         d;

  always @* begin
    mark_at = {(BYTES + 1) {1'b0}};
    for (m = 0; m < MARKERS; m = m + 1) begin
      mark_pos = in_mark[m*MK_W+:POS_W];
      if (in_mark_valid[m] && !in_mark[m*MK_W+`TJW_MK_CHECK] && (mark_pos <= BYTES[POS_W-1:0])) begin
        mark_at[mark_pos] = 1'b1;
      end
    end
    link[0] = token[0] && !mark_at[0];
    for (i = 1; i < BYTES; i = i + 1) begin
      link[i] = token[i] && token[i-1] &&
          (in_section[i*SEC_W+:SEC_W] == in_section[(i-1)*SEC_W+:SEC_W]) && !mark_at[i];
    end
    for (m = 0; m < MARKERS; m = m + 1) begin
      for (p = 0; p <= BYTES; p = p + 1) begin
        mark_upto[m*(BYTES+1)+p] = (p <= in_mark[m*MK_W+:POS_W]);
      end
    end

    // The beat's end lane and whether a lane lies before it, from the keep
    // flags rather than the count, so that no end waits for a count-indexed
    // select. Lane p is before the end when a byte at p or later is kept.
    kept_above[BYTES] = 1'b0;
    for (p = BYTES - 1; p >= 0; p = p - 1) begin
      kept_above[p] = kept_above[p+1] || in_keep[p];
    end
    at_end[0] = !kept_above[0];
    for (p = 1; p <= BYTES; p = p + 1) begin
      at_end[p] = in_keep[p-1] && !kept_above[p];
    end
    closing = in_last && in_close;
    boundary = closing || |(at_end & mark_at);

    end_inner = {(BYTES + 1) {1'b0}};
    listed_inner = {(BYTES + 1) {1'b0}};
    for (p = 1; p <= BYTES; p = p + 1) begin
      if (at_end[p]) begin
        end_inner[p] = token[p-1] && (mark_at[p] || closing);
      end else if ((p < BYTES) && kept_above[p]) begin
        end_inner[p] = token[p-1] && !link[p];
      end
      listed_inner[p] = end_inner[p] &&
          section_bit(in_section[(p-1)*SEC_W+:SEC_W], host_as_header(cfg_section_mask));
    end
  end

  // Key candidates. The first HOST end after a request end is the new request's
  // key. One before the beat's first request end is the key only when the
  // flow's earlier bytes gave none, which the last stage knows from the carry,
  // so it takes a slot either way. This stage has slack, the next has none.
  reg [BYTES:0] host_end;
  reg [BYTES:0] host_seen;
  reg [BYTES:0] host_pass;
  reg [BYTES:0] no_request_end;
  reg [BYTES:0] key_inner;
  reg [BYTES:0] key_open;
  reg [BYTES:0] slot_inner;

  always @* begin
    host_end = {(BYTES + 1) {1'b0}};
    for (p = 1; p <= BYTES; p = p + 1) begin
      host_end[p] = end_inner[p] && (in_section[(p-1)*SEC_W+:SEC_W] == `TJW_SEC_HOST);
    end

    // Segmented scans: a HOST end since the last request end, and no request end yet
    host_seen      = host_end & ~mark_at;
    host_pass      = ~mark_at;
    no_request_end = ~mark_at;
    for (d = 1; d <= BYTES; d = d * 2) begin
      for (p = BYTES; p >= d; p = p - 1) begin
        host_seen[p]      = host_seen[p] || (host_pass[p] && host_seen[p-d]);
        host_pass[p]      = host_pass[p] && host_pass[p-d];
        no_request_end[p] = no_request_end[p] && no_request_end[p-d];
      end
    end

    key_inner  = {(BYTES + 1) {1'b0}};
    key_open   = {(BYTES + 1) {1'b0}};
    slot_inner = listed_inner;
    for (p = 1; p <= BYTES; p = p + 1) begin
      key_inner[p]  = host_end[p] && !host_seen[p-1];
      key_open[p]   = key_inner[p] && no_request_end[p-1];
      slot_inner[p] = listed_inner[p] || key_inner[p];
    end
  end

  // Key cuts. Each candidate after a request end is its request's key, and the
  // request open at the beat's start counts as keyed whether or not its key
  // lies here, so the cut needs no carry. With at most four request ends a
  // second and a fourth such candidate are enough.
  reg [        BYTES:0] key_later;
  reg [4*(BYTES+1)-1:0] key_tally;
  reg [        BYTES:0] cut_second;
  reg [        BYTES:0] cut_fourth;

  always @* begin
    key_later = key_inner & ~key_open;
    for (p = 0; p <= BYTES; p = p + 1) begin
      key_tally[p*4+:4] = {3'b000, key_later[p]};
    end
    for (d = 1; d <= BYTES; d = d * 2) begin
      for (p = BYTES; p >= d; p = p - 1) begin
        key_tally[p*4+:4] = tally_sum(key_tally[(p-d)*4+:4], key_tally[p*4+:4]);
      end
    end
    for (p = 0; p <= BYTES; p = p + 1) begin
      cut_second[p] = key_later[p] && key_tally[p*4+1] && !key_tally[p*4+2];
      cut_fourth[p] = key_later[p] && key_tally[p*4+3];
    end
  end

  // Length windows: bit d - 1 of image i's window is set when a token of d
  // bytes is too short to pair under image i's options. Stage D tests them
  // against the link flags, which is shallower than comparing the spans. The
  // keep test takes the minimum length clipped to a beat, a narrower compare.
  reg [2*BYTES-1:0] window;
  reg [  POS_W-1:0] short_min_len;

  always @* begin
    short_min_len = (cfg_min_len > BYTES) ? BYTES + 1 : cfg_min_len[POS_W-1:0];
    for (m = 0; m < 2; m = m + 1) begin
      for (i = 0; i < BYTES; i = i + 1) begin
        window[m*BYTES+i] = (i + 1 < `TJW_BIGRAM_MIN_FLOOR) ||
            ({{(`TJW_TOKEN_LEN_W - POS_W) {1'b0}}, i[POS_W-1:0] + 1'b1} < cfg_min_len) ||
            ({{(`TJW_BIGRAM_MIN_LEN_W - POS_W) {1'b0}}, i[POS_W-1:0] + 1'b1} <
             cfg_bigram[m*OPT_W+8+:`TJW_BIGRAM_MIN_LEN_W]);
      end
    end
  end

  // Stage registers
  reg d_valid_reg;
  reg [`TJW_DATA_W-1:0] d_data_reg;
  reg [POS_W-1:0] d_count_reg;
  reg [BYTES-1:0] d_token_reg;
  reg [BYTES-1:0] d_link_reg;
  reg d_boundary_reg;
  reg [BYTES:0] d_end_reg;
  reg [BYTES:0] d_listed_reg;
  reg [BYTES:0] d_slot_reg;
  reg [BYTES:0] d_key_reg;
  reg [BYTES:0] d_key_open_reg;
  reg d_host_last_reg;
  reg [BYTES:0] d_cut_second_reg;
  reg [BYTES:0] d_cut_fourth_reg;
  reg [MARKERS*(BYTES+1)-1:0] d_mark_upto_reg;
  reg [`TJW_MASK_W-1:0] d_mask_reg;
  reg [2*OPT_W-1:0] d_bigram_reg;
  reg [BYTES-1:0] d_keep_reg;
  reg [BYTES:0] d_mark_at_reg;
  reg [`TJW_TOKEN_LEN_W-1:0] d_min_len_reg;
  reg [2*BYTES-1:0] d_window_reg;
  reg [POS_W-1:0] d_short_min_len_reg;
  reg [BYTES*SEC_W-1:0] d_section_reg;
  reg [BYTES-1:0] d_image_reg;
  reg [BYTES-1:0] d_no_dict_reg;
  reg [MARKERS-1:0] d_mark_valid_reg;
  reg [MARKERS*MK_W-1:0] d_mark_reg;
  reg [FLOW_ID_WIDTH-1:0] d_flow_reg;
  reg [CTX_W-1:0] d_ctx_reg;
  reg d_first_reg;
  reg d_last_reg;
  reg d_init_reg;
  reg d_conn_reg;
  reg d_close_reg;
  reg [VHOST_W-1:0] d_vhost_reg;
  reg d_bound_reg;

  reg t_valid_reg;
  reg [`TJW_DATA_W-1:0] t_data_reg;
  reg [POS_W-1:0] t_count_reg;
  reg [BYTES-1:0] t_token_reg;
  reg [BYTES-1:0] t_link_reg;
  reg [BYTES:0] t_listed_reg;
  reg [BYTES:0] t_key_reg;
  reg [BYTES:0] t_key_open_reg;
  reg t_host_last_reg;
  reg [BYTES:0] t_cut_second_reg;
  reg [BYTES:0] t_cut_fourth_reg;
  reg [POS_W-1:0] t_skip_second_reg;
  reg [POS_W-1:0] t_skip_fourth_reg;
  reg [BYTES-1:0] t_lanes_second_reg;
  reg [BYTES-1:0] t_lanes_fourth_reg;
  reg t_request_end_reg;
  reg t_first_masked_reg;
  reg [(BYTES+2)*POS_W-1:0] t_prefix_reg;
  reg [`TJW_MASK_W-1:0] t_mask_reg;
  reg t_boundary_reg;
  reg [BYTES*SEC_W-1:0] t_section_reg;
  reg [BYTES-1:0] t_image_reg;
  reg [BYTES-1:0] t_no_dict_reg;
  reg [MARKERS-1:0] t_mark_valid_reg;
  reg [MARKERS*MK_W-1:0] t_mark_reg;
  reg [FLOW_ID_WIDTH-1:0] t_flow_reg;
  reg [CTX_W-1:0] t_ctx_reg;
  reg t_first_reg;
  reg t_last_reg;
  reg t_init_reg;
  reg t_conn_reg;
  reg t_close_reg;
  reg [VHOST_W-1:0] t_vhost_reg;
  reg t_bound_reg;
  reg [BYTES*POS_W-1:0] t_span_reg;
  reg [BYTES-1:0] t_span_keep_reg;
  reg [BYTES-1:0] t_first_run_reg;
  reg [POS_W-1:0] t_run_reg;
  reg t_tail_open_reg;
  reg [SEC_W-1:0] t_tail_section_reg;
  reg t_tail_image_reg;
  reg t_tail_no_dict_reg;
  reg [POS_W-1:0] t_tail_span_reg;
  reg t_tail_first_run_reg;
  reg [MARKERS-1:0] t_mark_on_end_reg;
  reg [MARKERS*POS_W-1:0] t_mark_count_reg;
  reg [2*OPT_W-1:0] t_bigram_reg;
  reg [BYTES:0] t_reserve_reg;
  reg [BYTES:0] t_able_reg;
  reg [BYTES:0] t_chain_a_reg;
  reg [BYTES:0] t_chain_b_reg;
  reg [1:0] t_chain_all_reg;
  reg t_first_end_reg;
  reg t_first_keep_reg;
  reg t_first_able_reg;
  reg t_first_bigram_reg;
  reg [`TJW_TOKEN_LEN_W-1:0] t_keep_need_reg;
  reg [`TJW_BIGRAM_MIN_LEN_W-1:0] t_floor_need_reg;
  reg [`TJW_TOKEN_LEN_W-1:0] t_min_len_reg;
  reg t_byte_zero_reg;
  reg [SEC_W-1:0] t_last_section_reg;
  wire [CARRY_W-1:0] carry_in;
  wire [CARRY_W-1:0] carry_out;

  // Split state and the open token
  reg [POS_W-1:0] skip_reg;
  reg piece_first_reg;
  reg keyed_reg;
  reg [1:0] key_cuts_reg;
  reg [BYTES:0] piece_now_reg;
  reg [BYTES:0] piece_before_reg;
  reg [2:0] marks_done_reg;

  // Handshakes between stages
  wire out_free = !m_tok_valid || m_tok_ready;
  wire t_fire = t_valid_reg && out_free;
  wire more;
  wire t_done = t_fire && !more;
  wire t_free = !t_valid_reg || t_done;
  wire t_last_piece;
  wire d_move = d_valid_reg && (!t_valid_reg || (out_free && t_last_piece));
  wire d_free = !d_valid_reg || d_move;
  wire lookup_ready;

  assign in_ready = d_free && (!in_first || lookup_ready);

  wire d_load = in_valid && in_ready;

  // Open token of the flow, looked up as a segment's first beat enters stage D
  tjw_ctx_stage #(
      .FLOW_ID_WIDTH(CTX_W),
      .DATA_WIDTH   (CARRY_W)
  ) u_context (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(in_valid && in_first && d_free),
      .lookup_flow (in_ctx),
      .lookup_ready(lookup_ready),
      .wait_event  (ev_slice_wait),
      .load        (d_move),
      .load_flow   (d_ctx_reg),
      .load_first  (d_first_reg),
      .load_init   (d_init_reg),
      .stage_flow  (t_ctx_reg),
      .advance     (t_done),
      .advance_last(t_last_reg),
      .state_next  (carry_out),
      .state_in    (carry_in)
  );

  // Stage D: classified beat. The listed ends decide the split and so the
  // handshake, so they leave reset known like the valid.
  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg  <= 1'b0;
      d_listed_reg <= {(BYTES + 1) {1'b0}};
      d_slot_reg   <= {(BYTES + 1) {1'b0}};
    end else begin
      if (d_free) begin
        d_valid_reg <= d_load;
      end
      if (d_load) begin
        d_listed_reg <= listed_inner;
        d_slot_reg   <= slot_inner;
      end
    end
  end

  always @(posedge clk) begin
    if (d_load) begin
      d_data_reg          <= in_data;
      d_count_reg         <= count;
      d_token_reg         <= token;
      d_link_reg          <= link;
      d_boundary_reg      <= boundary;
      d_end_reg           <= end_inner;
      d_key_reg           <= key_inner;
      d_key_open_reg      <= key_open;
      d_host_last_reg     <= host_seen[BYTES];
      d_cut_second_reg    <= cut_second;
      d_cut_fourth_reg    <= cut_fourth;
      d_mark_upto_reg     <= mark_upto;
      d_mask_reg          <= cfg_section_mask;
      d_bigram_reg        <= cfg_bigram;
      d_keep_reg          <= in_keep;
      d_mark_at_reg       <= mark_at;
      d_min_len_reg       <= cfg_min_len;
      d_window_reg        <= window;
      d_short_min_len_reg <= short_min_len;
      d_section_reg       <= in_section;
      d_image_reg         <= in_image;
      d_no_dict_reg       <= in_no_dict;
      d_mark_valid_reg    <= in_mark_valid;
      d_mark_reg          <= in_mark;
      d_flow_reg          <= in_flow;
      d_ctx_reg           <= in_ctx;
      d_first_reg         <= in_first;
      d_last_reg          <= in_last;
      d_init_reg          <= in_init;
      d_conn_reg          <= in_conn;
      d_close_reg         <= in_close;
      d_vhost_reg         <= in_vhost;
      d_bound_reg         <= in_bound;
    end
  end

  wire [           31:0] d_count_wide = {{(32 - POS_W) {1'b0}}, d_count_reg};

  // Token spans inside the beat, as if byte 0 started a token. Whether it
  // continues the carried token is only known in the next stage.
  reg  [      BYTES-1:0] starts_inner;
  reg  [      BYTES-1:0] last_valid;
  reg  [BYTES*POS_W-1:0] last_index;
  reg  [BYTES*POS_W-1:0] span;
  reg  [      BYTES-1:0] span_keep;
  reg  [      BYTES-1:0] first_run;
  reg  [      POS_W-1:0] run;
  reg                    tail_open;
  reg  [      SEC_W-1:0] tail_section;
  reg                    tail_image;
  reg                    tail_no_dict;
  reg  [      POS_W-1:0] tail_span;
  reg                    tail_first_run;

  always @* begin
    starts_inner    = d_token_reg & ~d_link_reg;
    starts_inner[0] = d_token_reg[0];
    last_valid      = starts_inner;
    for (i = 0; i < BYTES; i = i + 1) begin
      last_index[i*POS_W+:POS_W] = i[POS_W-1:0];
    end
    for (d = 1; d < BYTES; d = d * 2) begin
      for (i = BYTES - 1; i >= d; i = i - 1) begin
        if (!last_valid[i]) begin
          last_valid[i] = last_valid[i-d];
          last_index[i*POS_W+:POS_W] = last_index[(i-d)*POS_W+:POS_W];
        end
      end
    end
    for (i = 0; i < BYTES; i = i + 1) begin
      span[i*POS_W+:POS_W] = i[POS_W-1:0] + 1'b1 - last_index[i*POS_W+:POS_W];
      span_keep[i] = (span[i*POS_W+:POS_W] >= d_short_min_len_reg);
      first_run[i] = !last_valid[i] || (last_index[i*POS_W+:POS_W] == 0);
    end
    tail_open      = 1'b0;
    tail_section   = {SEC_W{1'b0}};
    tail_image     = 1'b0;
    tail_no_dict   = 1'b0;
    tail_span      = {POS_W{1'b0}};
    tail_first_run = 1'b0;
    for (i = 0; i < BYTES; i = i + 1) begin
      if (d_count_wide == i + 1) begin
        tail_open      = d_token_reg[i] && !d_end_reg[i+1];
        tail_section   = d_section_reg[i*SEC_W+:SEC_W];
        tail_image     = d_image_reg[i];
        tail_no_dict   = d_no_dict_reg[i];
        tail_span      = span[i*POS_W+:POS_W];
        tail_first_run = first_run[i];
      end
    end
    run = BYTES[POS_W-1:0];
    for (i = BYTES - 1; i >= 1; i = i - 1) begin
      if (!d_link_reg[i]) begin
        run = i[POS_W-1:0];
      end
    end
  end

  // Bigram reservation and chain scan. An end is reserved a bigram slot when
  // its token can pair. The first run's token may still grow from the carried
  // token, so it is reserved whatever its length when byte 0 can continue it.
  // The scan gives, for each end, the chain before it as A | (B & chain after
  // the first run's end), with that first end left out because its keep flag
  // waits for the carried length.
  // Bits 7:5 of an option word are not used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [                OPT_W-1:0] option;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                             mask_in;
  reg                             long_enough;
  reg                             kept_later;
  reg                             joined;
  reg [                  BYTES:0] able;
  reg [                  BYTES:0] reserve;
  reg [                  BYTES:0] scan_a;
  reg [                  BYTES:0] scan_b;
  reg [                  BYTES:0] chain_a;
  reg [                  BYTES:0] chain_b;
  reg                             first_end;
  reg                             first_keep;
  reg                             first_able;
  reg                             first_bigram;
  reg                             first_masked;
  reg [                BYTES-1:0] too_short;
  reg [`TJW_BIGRAM_MIN_LEN_W-1:0] floor;
  reg [`TJW_BIGRAM_MIN_LEN_W-1:0] floor_need;
  reg [     `TJW_TOKEN_LEN_W-1:0] keep_need;
  reg [     `TJW_TOKEN_LEN_W-1:0] run_wide;
  reg                             byte_zero;
  reg [                SEC_W-1:0] last_section;

  always @* begin
    able       = {(BYTES + 1) {1'b0}};
    reserve    = {(BYTES + 1) {1'b0}};
    scan_a     = {(BYTES + 1) {1'b0}};
    scan_b     = {(BYTES + 1) {1'b0}};
    first_end  = 1'b0;
    first_keep = 1'b0;
    first_able = 1'b0;
    for (p = 1; p <= BYTES; p = p + 1) begin
      option = d_image_reg[p-1] ? d_bigram_reg[OPT_W+:OPT_W] : d_bigram_reg[0+:OPT_W];
      mask_in = section_bit(d_section_reg[(p-1)*SEC_W+:SEC_W],
                            host_as_header(option[`TJW_BIGRAM_MASK])) && !d_no_dict_reg[p-1];
      too_short = d_image_reg[p-1] ? d_window_reg[BYTES+:BYTES] : d_window_reg[0+:BYTES];
      long_enough = !too_short[p-1];
      for (d = 1; d < p; d = d + 1) begin
        long_enough = long_enough && (d_link_reg[p-d] || !too_short[d-1]);
      end
      able[p] = d_listed_reg[p] && mask_in && long_enough;
      reserve[p] = d_listed_reg[p] && mask_in && (long_enough || (first_run[p-1] && d_link_reg[0]));
      if (d_listed_reg[p] && first_run[p-1]) begin
        first_end  = 1'b1;
        first_keep = span_keep[p-1];
        first_able = able[p];
      end
      kept_later = d_listed_reg[p] && span_keep[p-1] && !first_run[p-1];
      scan_a[p]  = kept_later && able[p];
      scan_b[p]  = !kept_later;
      if (p < BYTES) begin
        joined = !d_keep_reg[p] ||
            ((d_section_reg[p*SEC_W+:SEC_W] == d_section_reg[(p-1)*SEC_W+:SEC_W]) &&
             (d_section_reg[p*SEC_W+:SEC_W] != `TJW_SEC_SEP) && !d_mark_at_reg[p]);
        scan_a[p] = scan_a[p] && joined;
        scan_b[p] = scan_b[p] && joined;
      end
    end
    for (d = 1; d < BYTES; d = d * 2) begin
      for (p = BYTES; p > d; p = p - 1) begin
        scan_a[p] = scan_a[p] || (scan_b[p] && scan_a[p-d]);
        scan_b[p] = scan_b[p] && scan_b[p-d];
      end
    end
    chain_a = {scan_a[BYTES-1:1], 2'b00};
    chain_b = {scan_b[BYTES-1:1], 2'b10};

    // First run against the carried length, as thresholds on that length
    option = d_image_reg[0] ? d_bigram_reg[OPT_W+:OPT_W] : d_bigram_reg[0+:OPT_W];
    first_bigram = section_bit(d_section_reg[0+:SEC_W], host_as_header(option[`TJW_BIGRAM_MASK])) &&
        !d_no_dict_reg[0];
    floor = (option[`TJW_BIGRAM_MIN_LEN] > `TJW_BIGRAM_MIN_FLOOR) ?
        option[`TJW_BIGRAM_MIN_LEN] : `TJW_BIGRAM_MIN_FLOOR;
    floor_need = (floor > {2'b00, run}) ? floor - {2'b00, run} : {`TJW_BIGRAM_MIN_LEN_W{1'b0}};
    run_wide = {{(`TJW_TOKEN_LEN_W - POS_W) {1'b0}}, run};
    keep_need = (d_min_len_reg > run_wide) ? d_min_len_reg - run_wide : {`TJW_TOKEN_LEN_W{1'b0}};
    first_masked = section_bit(d_section_reg[0+:SEC_W], host_as_header(d_mask_reg));

    // Byte 0 against the flow's last byte, and the beat's last byte
    byte_zero = d_keep_reg[0] && !d_mark_at_reg[0] && (d_section_reg[0+:SEC_W] != `TJW_SEC_SEP);
    last_section = {SEC_W{1'b0}};
    for (i = 0; i < BYTES; i = i + 1) begin
      if (d_count_wide == i + 1) begin
        last_section = d_section_reg[i*SEC_W+:SEC_W];
      end
    end
  end

  // Slots of the listed ends inside the beat and their prefix count. An end
  // takes two slots when a bigram slot is reserved after it.
  reg [(BYTES+2)*POS_W-1:0] prefix_inner;

  always @* begin
    prefix_inner = {((BYTES + 2) * POS_W) {1'b0}};
    for (p = 1; p <= BYTES + 1; p = p + 1) begin
      prefix_inner[p*POS_W+:POS_W] = {
        {(POS_W - 2) {1'b0}}, reserve[p-1], d_slot_reg[p-1] && !reserve[p-1]
      };
    end
    for (d = 1; d <= BYTES + 1; d = d * 2) begin
      for (p = BYTES + 1; p >= d; p = p - 1) begin
        prefix_inner[p*POS_W+:POS_W] = prefix_inner[p*POS_W+:POS_W] +
            prefix_inner[(p-d)*POS_W+:POS_W];
      end
    end
  end

  // Slots up to each marker, and the slots of the first piece
  reg [MARKERS-1:0] mark_on_end;
  reg [MARKERS*POS_W-1:0] mark_count;
  reg [BYTES:0] first_piece;
  reg [POS_W-1:0] mark_place;

  always @* begin
    for (m = 0; m < MARKERS; m = m + 1) begin
      mark_count[m*POS_W+:POS_W] = {POS_W{1'b0}};
      for (p = 1; p <= BYTES; p = p + 1) begin
        mark_count[m*POS_W+:POS_W] = mark_count[m*POS_W+:POS_W] + {
          {(POS_W - 2) {1'b0}},
          reserve[p] && d_mark_upto_reg[m*(BYTES+1)+p],
          d_slot_reg[p] && !reserve[p] && d_mark_upto_reg[m*(BYTES+1)+p]
        };
      end
      mark_place = d_mark_reg[m*MK_W+:POS_W];
      mark_on_end[m] = 1'b0;
      if (mark_place <= BYTES[POS_W-1:0]) begin
        mark_on_end[m] = d_slot_reg[mark_place];
      end

    end
    for (p = 0; p <= BYTES; p = p + 1) begin
      first_piece[p] = (prefix_inner[p*POS_W+4+:2] == 2'd0);
    end
  end

  // Where a key cut leaves the bytes. The next piece starts at the key token's
  // last byte, which lies after every slot before the key.
  reg [POS_W-1:0] skip_second;
  reg [POS_W-1:0] skip_fourth;
  reg [BYTES-1:0] lanes_second;
  reg [BYTES-1:0] lanes_fourth;

  always @* begin
    skip_second = {POS_W{1'b0}};
    skip_fourth = {POS_W{1'b0}};
    for (p = 1; p <= BYTES; p = p + 1) begin
      skip_second = skip_second | ({POS_W{d_cut_second_reg[p]}} & (p[POS_W-1:0] - 1'b1));
      skip_fourth = skip_fourth | ({POS_W{d_cut_fourth_reg[p]}} & (p[POS_W-1:0] - 1'b1));
    end
    for (i = 0; i < BYTES; i = i + 1) begin
      lanes_second[i] = 1'b0;
      lanes_fourth[i] = 1'b0;
      for (p = i + 2; p <= BYTES; p = p + 1) begin
        lanes_second[i] = lanes_second[i] || d_cut_second_reg[p];
        lanes_fourth[i] = lanes_fourth[i] || d_cut_fourth_reg[p];
      end
    end
  end

  // Stage T: counted beat and the open token it starts from. The slice result
  // is registered here, so its forwarding path never feeds the end logic.
  always @(posedge clk) begin
    if (!rst_n) begin
      t_valid_reg <= 1'b0;
    end else if (t_free) begin
      t_valid_reg <= d_move;
    end
  end

  always @(posedge clk) begin
    if (d_move) begin
      t_data_reg           <= d_data_reg;
      t_count_reg          <= d_count_reg;
      t_token_reg          <= d_token_reg;
      t_link_reg           <= d_link_reg;
      t_boundary_reg       <= d_boundary_reg;
      t_listed_reg         <= d_slot_reg;
      t_key_reg            <= d_key_reg;
      t_key_open_reg       <= d_key_open_reg;
      t_host_last_reg      <= d_host_last_reg;
      t_cut_second_reg     <= d_cut_second_reg;
      t_cut_fourth_reg     <= d_cut_fourth_reg;
      t_skip_second_reg    <= skip_second;
      t_skip_fourth_reg    <= skip_fourth;
      t_lanes_second_reg   <= lanes_second;
      t_lanes_fourth_reg   <= lanes_fourth;
      t_request_end_reg    <= |d_mark_at_reg;
      t_first_masked_reg   <= first_masked;
      t_span_reg           <= span;
      t_span_keep_reg      <= span_keep & d_listed_reg[BYTES:1];
      t_first_run_reg      <= first_run;
      t_run_reg            <= run;
      t_mark_on_end_reg    <= mark_on_end;
      t_tail_open_reg      <= tail_open;
      t_tail_section_reg   <= tail_section;
      t_tail_image_reg     <= tail_image;
      t_tail_no_dict_reg   <= tail_no_dict;
      t_tail_span_reg      <= tail_span;
      t_tail_first_run_reg <= tail_first_run;
      t_mask_reg           <= d_mask_reg;
      t_bigram_reg         <= d_bigram_reg;
      t_reserve_reg        <= reserve;
      t_able_reg           <= able;
      t_chain_a_reg        <= chain_a;
      t_chain_b_reg        <= chain_b;
      t_chain_all_reg      <= {scan_a[BYTES], scan_b[BYTES]};
      t_first_end_reg      <= first_end;
      t_first_keep_reg     <= first_keep;
      t_first_able_reg     <= first_able;
      t_first_bigram_reg   <= first_bigram;
      t_keep_need_reg      <= keep_need;
      t_floor_need_reg     <= floor_need;
      t_min_len_reg        <= d_min_len_reg;
      t_byte_zero_reg      <= byte_zero;
      t_last_section_reg   <= last_section;
      t_section_reg        <= d_section_reg;
      t_image_reg          <= d_image_reg;
      t_no_dict_reg        <= d_no_dict_reg;
      t_mark_valid_reg     <= d_mark_valid_reg;
      t_mark_reg           <= d_mark_reg;
      t_flow_reg           <= d_flow_reg;
      t_ctx_reg            <= d_ctx_reg;
      t_first_reg          <= d_first_reg;
      t_last_reg           <= d_last_reg;
      t_init_reg           <= d_init_reg;
      t_conn_reg           <= d_conn_reg;
      t_close_reg          <= d_close_reg;
      t_vhost_reg          <= d_vhost_reg;
      t_bound_reg          <= d_bound_reg;
    end
  end

  // The coming key cut, and its key's slot number counted from the piece
  wire key_pending = key_cuts_reg[0] ? |t_cut_fourth_reg : !key_cuts_reg[1] && |t_cut_second_reg;
  wire [BYTES:0] key_at = key_cuts_reg[0] ? t_cut_fourth_reg : t_cut_second_reg;
  wire [POS_W-1:0] key_skip = key_cuts_reg[0] ? t_skip_fourth_reg : t_skip_second_reg;
  wire [BYTES-1:0] key_lanes = key_cuts_reg[0] ? t_lanes_fourth_reg : t_lanes_second_reg;
  reg [POS_W-1:0] key_slot;

  always @* begin
    key_slot = {POS_W{1'b0}};
    for (p = 1; p <= BYTES; p = p + 1) begin
      key_slot = key_slot | ({POS_W{key_at[p]}} & t_prefix_reg[p*POS_W+:POS_W]);
    end
  end

  // Token ends

  wire key_cut;
  wire [`TJW_DATA_W-1:0] ends_data;
  wire [BYTES-1:0] ends_keep;
  wire [BYTES-1:0] ends_member;
  wire [BYTES-1:0] ends_start;
  wire [SLOTS-1:0] ends_valid;
  wire [SLOTS*TE_W-1:0] ends_slot;
  wire [MARKERS-1:0] ends_mark_valid;
  wire [MARKERS*MK_W-1:0] ends_mark;
  wire [POS_W-1:0] next_skip;
  wire [2:0] next_marks_done;

  tjw_tokenizer_ends #(
      .CARRY_W(CARRY_W)
  ) u_ends (
      .in_data         (t_data_reg),
      .in_count        (t_count_reg),
      .in_token        (t_token_reg),
      .in_link         (t_link_reg),
      .in_boundary     (t_boundary_reg),
      .in_section      (t_section_reg),
      .in_image        (t_image_reg),
      .in_no_dict      (t_no_dict_reg),
      .in_mark_valid   (t_mark_valid_reg),
      .in_mark         (t_mark_reg),
      .carry_in        (carry_in),
      .cfg_section_mask(t_mask_reg),
      .in_listed       (t_listed_reg),
      .in_key          (t_key_reg),
      .in_key_open     (t_key_open_reg),
      .in_host_last    (t_host_last_reg),
      .in_request_end  (t_request_end_reg),
      .in_first_masked (t_first_masked_reg),
      .in_prefix       (t_prefix_reg),
      .in_span         (t_span_reg),
      .in_span_keep    (t_span_keep_reg),
      .in_first_run    (t_first_run_reg),
      .in_run          (t_run_reg),
      .in_mark_on_end  (t_mark_on_end_reg),
      .in_mark_count   (t_mark_count_reg),
      .in_tail_open    (t_tail_open_reg),
      .in_tail_section (t_tail_section_reg),
      .in_tail_image   (t_tail_image_reg),
      .in_tail_no_dict (t_tail_no_dict_reg),
      .in_tail_span    (t_tail_span_reg),
      .in_tail_first   (t_tail_first_run_reg),
      .cfg_min_len     (t_min_len_reg),
      .cfg_bigram      (t_bigram_reg),
      .in_reserve      (t_reserve_reg),
      .in_able         (t_able_reg),
      .in_chain_a      (t_chain_a_reg),
      .in_chain_b      (t_chain_b_reg),
      .in_chain_all    (t_chain_all_reg),
      .in_first_end    (t_first_end_reg),
      .in_first_keep   (t_first_keep_reg),
      .in_first_able   (t_first_able_reg),
      .in_first_bigram (t_first_bigram_reg),
      .in_keep_need    (t_keep_need_reg),
      .in_floor_need   (t_floor_need_reg),
      .in_byte_zero    (t_byte_zero_reg),
      .in_last_section (t_last_section_reg),
      .skip            (skip_reg),
      .first_piece     (piece_first_reg),
      .keyed           (keyed_reg),
      .key_pending     (key_pending),
      .key_slot        (key_slot),
      .key_skip        (key_skip),
      .key_lanes       (key_lanes),
      .in_piece_now    (piece_now_reg),
      .in_piece_before (piece_before_reg),
      .marks_done      (marks_done_reg),
      .out_data        (ends_data),
      .out_keep        (ends_keep),
      .out_member      (ends_member),
      .out_start       (ends_start),
      .out_end_valid   (ends_valid),
      .out_end         (ends_slot),
      .out_mark_valid  (ends_mark_valid),
      .out_mark        (ends_mark),
      .more            (more),
      .key_cut         (key_cut),
      .next_skip       (next_skip),
      .next_marks_done (next_marks_done),
      .carry_out       (carry_out)
  );

  // D moves on only when T surely finishes this cycle. An open carried token can end at
  // position 0 and add a slot, two once either image has bigrams, so both cases are judged
  // from T's flops and its open bit picks one. A pending key cut always leaves a further piece.
  wire [POS_W-1:0] t_inner_slots = t_prefix_reg[(BYTES+1)*POS_W+:POS_W];
  wire [POS_W-1:0] t_zero_slots = keyed_reg ? {POS_W{1'b0}} : {
    {(POS_W - 2) {1'b0}},
    |{t_bigram_reg[OPT_W+:`TJW_MASK_W], t_bigram_reg[0+:`TJW_MASK_W]},
    !(|{t_bigram_reg[OPT_W+:`TJW_MASK_W], t_bigram_reg[0+:`TJW_MASK_W]})
  };
  wire t_fits_open = t_inner_slots + t_zero_slots <= SLOTS[POS_W-1:0];
  wire t_fits_shut = t_inner_slots <= SLOTS[POS_W-1:0];
  assign t_last_piece = !key_pending && (carry_in[0] ? t_fits_open : t_fits_shut);

  // Split progress
  always @(posedge clk) begin
    if (!rst_n) begin
      skip_reg        <= {POS_W{1'b0}};
      piece_first_reg <= 1'b1;
      marks_done_reg  <= 3'd0;
      ev_slow         <= 1'b0;
    end else begin
      if (t_done) begin
        skip_reg        <= {POS_W{1'b0}};
        piece_first_reg <= 1'b1;
        marks_done_reg  <= 3'd0;
      end else if (t_fire) begin
        skip_reg        <= next_skip;
        piece_first_reg <= 1'b0;
        marks_done_reg  <= next_marks_done;
      end
      ev_slow <= t_fire && more;
    end
  end

  // Slot numbers count from the coming piece's first slot. A full piece takes
  // 16 off every number and a key cut takes the key's number off. Both are
  // worked out ahead of the late key cut flag, which only picks one.
  reg [(BYTES+2)*POS_W-1:0] prefix_keyed;
  reg [(BYTES+2)*POS_W-1:0] prefix_full;
  reg [  MARKERS*POS_W-1:0] mark_count_keyed;
  reg [  MARKERS*POS_W-1:0] mark_count_full;

  always @* begin
    for (p = 0; p <= BYTES + 1; p = p + 1) begin
      prefix_keyed[p*POS_W+:POS_W] = t_prefix_reg[p*POS_W+:POS_W] - key_slot;
      prefix_full[p*POS_W+:POS_W]  = t_prefix_reg[p*POS_W+:POS_W] - SLOTS[POS_W-1:0];
    end
    for (m = 0; m < MARKERS; m = m + 1) begin
      mark_count_keyed[m*POS_W+:POS_W] = t_mark_count_reg[m*POS_W+:POS_W] - key_slot;
      mark_count_full[m*POS_W+:POS_W]  = t_mark_count_reg[m*POS_W+:POS_W] - SLOTS[POS_W-1:0];
    end
  end

  // Ends of the coming piece by the upper bits of their number
  always @(posedge clk) begin
    if (d_move) begin
      t_prefix_reg     <= prefix_inner;
      t_mark_count_reg <= mark_count;
      piece_now_reg    <= first_piece;
      piece_before_reg <= {(BYTES + 1) {1'b0}};
      keyed_reg        <= 1'b0;
      key_cuts_reg     <= 2'd0;
    end else if (t_fire && more) begin
      t_prefix_reg     <= key_cut ? prefix_keyed : prefix_full;
      t_mark_count_reg <= key_cut ? mark_count_keyed : mark_count_full;
      for (p = 0; p <= BYTES; p = p + 1) begin
        piece_now_reg[p] <= key_cut ? (prefix_keyed[p*POS_W+4+:2] == 2'd0) :
            (t_prefix_reg[p*POS_W+4+:2] == 2'd1);
        piece_before_reg[p] <= key_cut ? (prefix_keyed[p*POS_W+4+:2] == 2'd3) :
            (t_prefix_reg[p*POS_W+4+:2] == 2'd0);
      end
      if (key_cut) begin
        keyed_reg    <= 1'b1;
        key_cuts_reg <= {key_cuts_reg[0], !key_cuts_reg[0]};
      end
    end
  end

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      m_tok_valid <= 1'b0;
    end else if (out_free) begin
      m_tok_valid <= t_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (t_fire) begin
      m_tok_data       <= ends_data;
      m_tok_keep       <= ends_keep;
      m_tok_member     <= ends_member;
      m_tok_start      <= ends_start;
      m_tok_end_valid  <= ends_valid;
      m_tok_end        <= ends_slot;
      m_tok_mark_valid <= ends_mark_valid;
      m_tok_mark       <= ends_mark;
      m_tok_flow       <= t_flow_reg;
      m_tok_ctx        <= t_ctx_reg;
      m_tok_first      <= t_first_reg && piece_first_reg;
      m_tok_last       <= t_last_reg && !more;
      m_tok_init       <= t_init_reg && piece_first_reg;
      m_tok_conn       <= t_conn_reg && piece_first_reg;
      m_tok_close      <= t_close_reg && t_last_reg && !more;
      m_tok_vhost      <= piece_first_reg ? t_vhost_reg : {VHOST_W{1'b0}};
      m_tok_bound      <= t_bound_reg && piece_first_reg;
    end
  end

endmodule
