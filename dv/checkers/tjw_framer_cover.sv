// Cover points on the framer's byte beats

`include "tjw_defs.vh"

module tjw_framer_cover #(
    parameter FLOW_ID_WIDTH = 12
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  s_seg_valid,
    input logic                                  s_seg_ready,
    input logic                                  s_seg_last,
    input logic                                  m_byte_valid,
    input logic                                  m_byte_ready,
    input logic [               `TJW_DATA_W-1:0] m_byte_data,
    input logic [           `TJW_BEAT_BYTES-1:0] m_byte_keep,
    input logic [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] m_byte_section,
    input logic [              `TJW_MARKERS-1:0] m_byte_mark_valid,
    input logic [    `TJW_MARKERS*`TJW_MK_W-1:0] m_byte_mark,
    input logic [             FLOW_ID_WIDTH-1:0] m_byte_flow,
    input logic                                  m_byte_first,
    input logic                                  m_byte_last,
    input logic                                  m_byte_init,
    input logic                                  m_byte_close,
    input logic [              `TJW_VHOST_W-1:0] m_byte_vhost,
    input logic                                  m_byte_bound,

    // Walked beats entering the packing stage
    input logic       walk_done,
    input logic       walk_check,
    input logic [5:0] walk_marks
);

  localparam BYTES = `TJW_BEAT_BYTES;
  localparam MARKERS = `TJW_MARKERS;
  localparam MK_W = `TJW_MK_W;
  localparam SEC_W = `TJW_SEC_W;
  localparam FLOWS = 1 << FLOW_ID_WIDTH;

  // The split bin stands for a beat with more than four request ends
  localparam SPLIT = MARKERS + 1;

  wire in_fire = s_seg_valid && s_seg_ready;
  wire out_fire = m_byte_valid && m_byte_ready;

  function automatic logic token_byte(input logic [7:0] value, input logic [SEC_W-1:0] section);
    token_byte = section >= `TJW_SEC_LINE &&
        (value >= "0" && value <= "9" || value >= "a" && value <= "z" || value >= "A" && value <= "Z");
  endfunction

  // Delimiters of the reset DELIM_CLASS table, and SEP
  function automatic logic delimiter_byte(input logic [7:0] value, input logic [SEC_W-1:0] section);
    delimiter_byte = section == `TJW_SEC_SEP || value <= 8'h20 || value == 8'h7F ||
        value inside {"\"", "&", "'", "(", ")", "*", "+", ",", "/", ":", ";", "<", "=", ">", "?",
                      "[", "\\", "]", "^", "`", "{", "|", "}"};
  endfunction

  function automatic logic hex_digit(input logic [7:0] value);
    hex_digit = value >= "0" && value <= "9" || value >= "a" && value <= "f" ||
        value >= "A" && value <= "F";
  endfunction

  // Kept bytes ahead of a marker position
  function automatic logic [BYTES-1:0] kept_before(input logic [`TJW_POS_W-1:0] position);
    logic [BYTES:0] below;
    below = ({{BYTES{1'b0}}, 1'b1} << position) - 1'b1;
    kept_before = m_byte_keep & below[BYTES-1:0];
  endfunction

  covergroup cg_request_ends with function sample (int ends);
    cp_ends: coverpoint ends {bins ends[] = {[0 : MARKERS]}; bins over_four = {SPLIT};}
  endgroup

  // Section changes between neighbouring bytes of one request
  covergroup cg_section_change with function sample (logic [SEC_W-1:0] from, logic [SEC_W-1:0] to);
    cp_change: coverpoint {
      from, to
    } {
      bins line_to_sep = {{`TJW_SEC_LINE, `TJW_SEC_SEP}};
      bins sep_to_line = {{`TJW_SEC_SEP, `TJW_SEC_LINE}};
      bins sep_to_uri = {{`TJW_SEC_SEP, `TJW_SEC_URI}};
      bins uri_to_sep = {{`TJW_SEC_URI, `TJW_SEC_SEP}};
      bins sep_to_query = {{`TJW_SEC_SEP, `TJW_SEC_QUERY}};
      bins query_to_sep = {{`TJW_SEC_QUERY, `TJW_SEC_SEP}};
      bins sep_to_hdr = {{`TJW_SEC_SEP, `TJW_SEC_HDR}};
      bins hdr_to_sep = {{`TJW_SEC_HDR, `TJW_SEC_SEP}};
      bins sep_to_body = {{`TJW_SEC_SEP, `TJW_SEC_BODY}};
      bins sep_to_drop = {{`TJW_SEC_SEP, `TJW_SEC_DROP}};
      bins drop_to_body = {{`TJW_SEC_DROP, `TJW_SEC_BODY}};
      bins body_to_drop = {{`TJW_SEC_BODY, `TJW_SEC_DROP}};
      bins drop_to_hdr = {{`TJW_SEC_DROP, `TJW_SEC_HDR}};
      bins drop_to_sep = {{`TJW_SEC_DROP, `TJW_SEC_SEP}};
      bins hdr_to_host = {{`TJW_SEC_HDR, `TJW_SEC_HOST}};
      bins host_to_sep = {{`TJW_SEC_HOST, `TJW_SEC_SEP}};
      bins sep_to_host = {{`TJW_SEC_SEP, `TJW_SEC_HOST}};
    }
  endgroup

  cg_request_ends request_ends = new();
  cg_section_change section_change = new();

  // Request ends per beat, and beats with more than four split by the framer
  logic split;

  tjw_split_beats u_split (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_fire (in_fire),
      .in_last (s_seg_last),
      .out_fire(out_fire),
      .out_last(m_byte_last),
      .out_full($countones(m_byte_mark_valid) == MARKERS),
      .split   (split)
  );

  always @(posedge clk) begin
    if (rst_n && out_fire) request_ends.sample($countones(m_byte_mark_valid));
    if (rst_n && split) request_ends.sample(SPLIT);
  end

  // Last kept byte of each flow's open request
  typedef struct packed {
    logic             valid;
    logic [SEC_W-1:0] section;
    logic [7:0]       value;
    logic             beat_end;
    logic             segment_end;
  } last_byte_t;

  last_byte_t last_byte[FLOWS];
  last_byte_t previous;
  logic [SEC_W-1:0] section;
  logic [7:0] value;
  logic [MK_W-1:0] mark;
  logic [`TJW_MK_FLAG_W-1:0] flags;
  logic [`TJW_POS_W-1:0] last_position;

  logic chunk_line_split_reg;
  logic token_on_beat_end_reg;
  logic close_mid_token_reg;
  logic abort_mid_token_reg;
  logic two_and_a_half_reg;
  logic host_split_reg;

  always @(posedge clk) begin
    chunk_line_split_reg  = 1'b0;
    token_on_beat_end_reg = 1'b0;
    close_mid_token_reg   = 1'b0;
    abort_mid_token_reg   = 1'b0;
    two_and_a_half_reg    = 1'b0;
    host_split_reg        = 1'b0;
    if (rst_n && out_fire) begin
      previous = m_byte_first && m_byte_init ? '0 : last_byte[m_byte_flow];
      for (int position = 0; position <= BYTES; position++) begin
        // Request ends before this position
        for (int slot = 0; slot < MARKERS; slot++) begin
          mark  = m_byte_mark[slot*MK_W+:MK_W];
          flags = mark[`TJW_MK_FLAGS];
          if (m_byte_mark_valid[slot] && !mark[`TJW_MK_CHECK] && mark[`TJW_MK_POS] == position) begin
            if (flags[`TJW_FLAG_TRUNCATED] && !flags[`TJW_FLAG_EXPIRED] && previous.valid &&
                token_byte(
                    previous.value, previous.section
                )) begin
              if (flags[`TJW_FLAG_ABORTED]) abort_mid_token_reg = 1'b1;
              else close_mid_token_reg = 1'b1;
            end
            previous.valid = 1'b0;
          end
        end
        if (position < BYTES && m_byte_keep[position]) begin
          section = m_byte_section[position*SEC_W+:SEC_W];
          value   = m_byte_data[position*8+:8];
          if (previous.valid) begin
            if (previous.section != section) section_change.sample(previous.section, section);
            if (previous.segment_end && previous.section == `TJW_SEC_DROP && hex_digit(
                    previous.value
                ) && section == `TJW_SEC_DROP) begin
              chunk_line_split_reg = 1'b1;
            end
            if (previous.segment_end && previous.beat_end && token_byte(
                    previous.value, previous.section
                ) && delimiter_byte(
                    value, section
                )) begin
              token_on_beat_end_reg = 1'b1;
            end
            if (previous.segment_end && previous.section == `TJW_SEC_HOST &&
                section == `TJW_SEC_HOST) begin
              host_split_reg = 1'b1;
            end
          end
          previous.valid = 1'b1;
          previous.section = section;
          previous.value = value;
          previous.beat_end = position == BYTES - 1;
          previous.segment_end = 1'b0;
        end
      end
      if (m_byte_last) previous.segment_end = 1'b1;
      if (m_byte_last && m_byte_close) previous.valid = 1'b0;
      last_byte[m_byte_flow] = previous;

      // The end of one request, a whole second one and the start of a third
      if (m_byte_mark_valid[1]) begin
        last_position = m_byte_mark[0+:`TJW_POS_W];
        for (int slot = 1; slot < MARKERS; slot++) begin
          if (m_byte_mark_valid[slot]) last_position = m_byte_mark[slot*MK_W+:`TJW_POS_W];
        end
        two_and_a_half_reg = kept_before(m_byte_mark[0+:`TJW_POS_W]) != 0 &&
            kept_before(m_byte_mark[MK_W+:`TJW_POS_W]) != kept_before(m_byte_mark[0+:`TJW_POS_W]) &&
            (m_byte_keep & ~kept_before(last_position)) != 0;
      end
    end
  end

  // A request end right after a kept byte in lane 31
  logic end_at_beat_end;

  always_comb begin
    end_at_beat_end = 1'b0;
    for (int slot = 0; slot < MARKERS; slot++) begin
      if (m_byte_mark_valid[slot] && m_byte_mark[slot*MK_W+:`TJW_POS_W] == BYTES) begin
        end_at_beat_end = m_byte_keep[BYTES-1];
      end
    end
  end

  c_request_end_at_beat_end :
  cover property (@(posedge clk) disable iff (!rst_n) out_fire && end_at_beat_end);

  // Request numbers wrap at 2^16
  logic last_number;

  always_comb begin
    last_number = 1'b0;
    for (int slot = 0; slot < MARKERS; slot++) begin
      if (m_byte_mark_valid[slot] && m_byte_mark[slot*MK_W+6+:`TJW_REQNUM_W] == 16'hFFFF) begin
        last_number = 1'b1;
      end
    end
  end

  c_request_number_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) out_fire && last_number);

  // Check markers
  logic check_seen;

  always_comb begin
    check_seen = 1'b0;
    for (int slot = 0; slot < MARKERS; slot++) begin
      if (m_byte_mark_valid[slot] && m_byte_mark[slot*MK_W+`TJW_MK_CHECK]) check_seen = 1'b1;
    end
  end

  c_check_marker :
  cover property (@(posedge clk) disable iff (!rst_n) out_fire && check_seen);

  c_check_on_empty_segment :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_fire && check_seen && m_byte_first && m_byte_keep == '0);

  c_check_fifth_marker :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_done && walk_check && walk_marks == MARKERS + 1);

  c_two_and_a_half_requests :
  cover property (@(posedge clk) disable iff (!rst_n) two_and_a_half_reg);

  c_chunk_size_line_split :
  cover property (@(posedge clk) disable iff (!rst_n) chunk_line_split_reg);

  c_token_on_beat_end :
  cover property (@(posedge clk) disable iff (!rst_n) token_on_beat_end_reg);

  c_close_mid_token :
  cover property (@(posedge clk) disable iff (!rst_n) close_mid_token_reg);

  c_abort_mid_token :
  cover property (@(posedge clk) disable iff (!rst_n) abort_mid_token_reg);

  // Host values and duplicate Host lines
  logic duplicate_end;
  logic duplicate_check;

  always_comb begin
    duplicate_end   = 1'b0;
    duplicate_check = 1'b0;
    for (int slot = 0; slot < MARKERS; slot++) begin
      if (m_byte_mark_valid[slot] && m_byte_mark[slot*MK_W+`TJW_MK_HOST_DUPLICATE]) begin
        if (m_byte_mark[slot*MK_W+`TJW_MK_CHECK]) duplicate_check = 1'b1;
        else duplicate_end = 1'b1;
      end
    end
  end

  c_host_value_across_segments :
  cover property (@(posedge clk) disable iff (!rst_n) host_split_reg);

  c_host_duplicate_end :
  cover property (@(posedge clk) disable iff (!rst_n) out_fire && duplicate_end);

  c_host_duplicate_check :
  cover property (@(posedge clk) disable iff (!rst_n) out_fire && duplicate_check);

  c_bound_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_fire && m_byte_init && m_byte_bound && m_byte_vhost != '0);

endmodule

bind tjw_framer tjw_framer_cover #(
    .FLOW_ID_WIDTH(FLOW_ID_WIDTH)
) u_framer_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_seg_valid      (s_seg_valid),
    .s_seg_ready      (s_seg_ready),
    .s_seg_last       (s_seg_last),
    .m_byte_valid     (m_byte_valid),
    .m_byte_ready     (m_byte_ready),
    .m_byte_data      (m_byte_data),
    .m_byte_keep      (m_byte_keep),
    .m_byte_section   (m_byte_section),
    .m_byte_mark_valid(m_byte_mark_valid),
    .m_byte_mark      (m_byte_mark),
    .m_byte_flow      (m_byte_flow),
    .m_byte_first     (m_byte_first),
    .m_byte_last      (m_byte_last),
    .m_byte_init      (m_byte_init),
    .m_byte_close     (m_byte_close),
    .m_byte_vhost     (m_byte_vhost),
    .m_byte_bound     (m_byte_bound),
    .walk_done        (walk_valid[4] && walk_free[4]),
    .walk_check       (final_check_mark),
    .walk_marks       (final_marks)
);
