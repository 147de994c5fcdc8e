// Cover points on percent escapes entering the normalizer

`include "tjw_defs.vh"

module tjw_normalizer_cover #(
    parameter FLOW_ID_WIDTH = 12
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  s_byte_valid,
    input logic                                  s_byte_ready,
    input logic [               `TJW_DATA_W-1:0] s_byte_data,
    input logic [           `TJW_BEAT_BYTES-1:0] s_byte_keep,
    input logic [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] s_byte_section,
    input logic [           `TJW_BEAT_BYTES-1:0] s_byte_plus,
    input logic [              `TJW_MARKERS-1:0] s_byte_mark_valid,
    input logic [    `TJW_MARKERS*`TJW_MK_W-1:0] s_byte_mark,
    input logic [             FLOW_ID_WIDTH-1:0] s_byte_flow,
    input logic                                  s_byte_first,
    input logic                                  s_byte_last,
    input logic                                  s_byte_init,
    input logic                                  s_byte_close
);

  localparam BYTES = `TJW_BEAT_BYTES;
  localparam MARKERS = `TJW_MARKERS;
  localparam MK_W = `TJW_MK_W;
  localparam SEC_W = `TJW_SEC_W;
  localparam FLOWS = 1 << FLOW_ID_WIDTH;

  // Where an escape was cut, one bit each
  localparam BEAT_AFTER_PERCENT = 0;
  localparam BEAT_AFTER_DIGIT = 1;
  localparam SEGMENT_AFTER_PERCENT = 2;
  localparam SEGMENT_AFTER_DIGIT = 3;

  wire in_fire = s_byte_valid && s_byte_ready;

  function automatic logic [3:0] hex_value(input logic [7:0] value);
    hex_value = value <= "9" ? value[3:0] : value[3:0] + 4'd9;
  endfunction

  function automatic logic hex_digit(input logic [7:0] value);
    hex_digit = value >= "0" && value <= "9" || value >= "a" && value <= "f" ||
        value >= "A" && value <= "F";
  endfunction

  covergroup cg_escape_cut with function sample (int cut);
    cp_cut: coverpoint cut {
      bins beat_after_percent = {BEAT_AFTER_PERCENT};
      bins beat_after_digit = {BEAT_AFTER_DIGIT};
      bins segment_after_percent = {SEGMENT_AFTER_PERCENT};
      bins segment_after_digit = {SEGMENT_AFTER_DIGIT};
    }
  endgroup

  cg_escape_cut escape_cut = new();

  // Escape in progress per flow: digits seen (0 none, 1 after the %, 2 after one digit)
  typedef struct packed {
    logic [1:0]       digits;
    logic [3:0]       high;
    logic [SEC_W-1:0] section;
    logic [3:0]       cuts;
    logic             other_flows;
    logic             dropped;
  } escape_t;

  escape_t escape[FLOWS];
  escape_t current;
  logic [FLOW_ID_WIDTH-1:0] last_segment_flow_reg;
  logic [SEC_W-1:0] section;
  logic [7:0] value;
  logic [MK_W-1:0] mark;

  logic whole_reg;
  logic other_flows_reg;
  logic dropped_reg;
  logic upper_case_reg;
  logic cut_by_request_end_reg;
  logic cut_by_section_reg;
  logic plus_in_query_reg;
  logic plus_in_body_reg;

  always @(posedge clk) begin
    whole_reg = 1'b0;
    other_flows_reg = 1'b0;
    dropped_reg = 1'b0;
    upper_case_reg = 1'b0;
    cut_by_request_end_reg = 1'b0;
    cut_by_section_reg = 1'b0;
    plus_in_query_reg = 1'b0;
    plus_in_body_reg = 1'b0;
    if (!rst_n) begin
      last_segment_flow_reg = '0;
    end else if (in_fire) begin
      current = s_byte_first && s_byte_init ? '0 : escape[s_byte_flow];
      if (s_byte_first && current.digits != 0 && last_segment_flow_reg != s_byte_flow) begin
        current.other_flows = 1'b1;
      end
      for (int position = 0; position <= BYTES; position++) begin
        for (int slot = 0; slot < MARKERS; slot++) begin
          mark = s_byte_mark[slot*MK_W+:MK_W];
          if (s_byte_mark_valid[slot] && mark[`TJW_MK_POS] == position) begin
            if (current.digits != 0) cut_by_request_end_reg = 1'b1;
            current = '0;
          end
        end
        if (position < BYTES && s_byte_keep[position]) begin
          section = s_byte_section[position*SEC_W+:SEC_W];
          value   = s_byte_data[position*8+:8];
          if (section == `TJW_SEC_DROP) begin
            if (current.digits != 0) current.dropped = 1'b1;
            continue;
          end
          if (s_byte_plus[position] && value == "+") begin
            if (section == `TJW_SEC_QUERY) plus_in_query_reg = 1'b1;
            if (section == `TJW_SEC_BODY) plus_in_body_reg = 1'b1;
          end
          if (current.digits != 0) begin
            if (section == current.section && hex_digit(value)) begin
              if (current.digits == 1) current.high = hex_value(value);
              else if ({current.high, hex_value(value)} inside {[8'h41 : 8'h5A]})
                upper_case_reg = 1'b1;
              current.digits = current.digits + 1'b1;
            end else begin
              if (section != current.section) cut_by_section_reg = 1'b1;
              current = '0;
            end
          end
          if (current.digits == 3) begin
            if (current.cuts == 0) whole_reg = 1'b1;
            for (int cut = 0; cut < 4; cut++) begin
              if (current.cuts[cut]) escape_cut.sample(cut);
            end
            if (current.other_flows) other_flows_reg = 1'b1;
            if (current.dropped) dropped_reg = 1'b1;
            current = '0;
          end else if (current.digits == 0 && value == "%" && section >= `TJW_SEC_LINE) begin
            current.digits  = 1;
            current.section = section;
          end
        end
      end
      if (current.digits == 1)
        current.cuts[s_byte_last?SEGMENT_AFTER_PERCENT : BEAT_AFTER_PERCENT] = 1'b1;
      if (current.digits == 2)
        current.cuts[s_byte_last?SEGMENT_AFTER_DIGIT : BEAT_AFTER_DIGIT] = 1'b1;
      if (s_byte_last && s_byte_close) current = '0;
      escape[s_byte_flow] = current;
      if (s_byte_last) last_segment_flow_reg = s_byte_flow;
    end
  end

  c_escape_in_one_beat :
  cover property (@(posedge clk) disable iff (!rst_n) whole_reg);

  c_escape_across_other_flows :
  cover property (@(posedge clk) disable iff (!rst_n) other_flows_reg);

  c_escape_across_drop :
  cover property (@(posedge clk) disable iff (!rst_n) dropped_reg);

  c_escape_gives_upper_case :
  cover property (@(posedge clk) disable iff (!rst_n) upper_case_reg);

  c_escape_cut_by_request_end :
  cover property (@(posedge clk) disable iff (!rst_n) cut_by_request_end_reg);

  c_escape_cut_by_section :
  cover property (@(posedge clk) disable iff (!rst_n) cut_by_section_reg);

  c_plus_in_query :
  cover property (@(posedge clk) disable iff (!rst_n) plus_in_query_reg);

  c_plus_in_form_body :
  cover property (@(posedge clk) disable iff (!rst_n) plus_in_body_reg);

endmodule

bind tjw_normalizer tjw_normalizer_cover #(
    .FLOW_ID_WIDTH(FLOW_ID_WIDTH)
) u_normalizer_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_byte_valid     (s_byte_valid),
    .s_byte_ready     (s_byte_ready),
    .s_byte_data      (s_byte_data),
    .s_byte_keep      (s_byte_keep),
    .s_byte_section   (s_byte_section),
    .s_byte_plus      (s_byte_plus),
    .s_byte_mark_valid(s_byte_mark_valid),
    .s_byte_mark      (s_byte_mark),
    .s_byte_flow      (s_byte_flow),
    .s_byte_first     (s_byte_first),
    .s_byte_last      (s_byte_last),
    .s_byte_init      (s_byte_init),
    .s_byte_close     (s_byte_close)
);
