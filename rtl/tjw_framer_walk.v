// Walk over the kept bytes FIRST_RANK to LAST_RANK of a beat, from a start
// state the state step has already fixed. Every decision that needs a value
// (a blank line's verdict, a chunk size, where a body ends) comes in from the
// tables or the step, so a rank costs a small state machine. The walk gives
// each rank its section, keep and request-end flags.

`include "tjw_defs.vh"
`include "tjw_framer.vh"

module tjw_framer_walk #(
    parameter FIRST_RANK = 0,
    parameter LAST_RANK  = 7
) (
    input  wire [ `TJW_FR_WALK_W-1:0] state_in,
    output reg  [ `TJW_FR_WALK_W-1:0] state_out,
    input  wire [`TJW_FR_RANKS_W-1:0] ranks,
    input  wire [ `TJW_FR_HEAD_W-1:0] head,
    input  wire                       active_valid,
    input  wire                       active_image,
    input  wire                       vhost_enable,

    // By rank
    output reg [                     31:0] kept,
    output reg [                 32*3-1:0] section,
    output reg [                     31:0] plus,
    output reg [                     31:0] image,
    output reg [                     31:0] no_dict,
    output reg [                     31:0] end_here,
    output reg [                     31:0] end_before,
    output reg [                     31:0] end_count,
    output reg [32*`TJW_FRAMER_FLAG_W-1:0] end_flags,
    output reg [                     31:0] end_duplicate,
    output reg [                     31:0] start,
    output reg [                     31:0] discarded
);

  // Ranks
  wire [  5:0] count;
  wire [ 31:0] lf;
  wire [ 31:0] cr;
  wire [ 31:0] space;
  wire [ 31:0] question;
  wire [ 31:0] x_line;
  wire [ 31:0] host_value;
  wire [ 31:0] host_colon;
  wire [ 31:0] size_bad;
  wire [ 31:0] size_zero;
  wire [ 31:0] size_beyond;
  wire [191:0] size_target;
  wire [  1:0] x_decision;
  wire         x_beyond;
  wire [  5:0] x_target;

  assign {`TJW_FR_RANKS_FIELDS} = ranks;

  // Decisions the step took for the head of the beat
  wire [1:0] a_decision;
  wire       a_beyond;
  wire [5:0] a_target;
  wire [1:0] c_decision;
  wire       c_beyond;
  wire [5:0] c_target;
  wire       cut_valid;
  wire [5:0] cut_rank;
  wire       host_all;
  wire       host_colon_valid;
  wire [5:0] host_colon_at;

  assign {`TJW_FR_HEAD_FIELDS} = head;

  localparam [4:0] T_IDLE = 5'd0;
  localparam [4:0] T_METHOD = 5'd1;
  localparam [4:0] T_URI = 5'd2;
  localparam [4:0] T_QUERY = 5'd3;
  localparam [4:0] T_VERSION = 5'd4;
  localparam [4:0] T_HEAD_BLANK = 5'd5;
  localparam [4:0] T_HEAD_TEXT = 5'd6;
  localparam [4:0] T_X_BLANK = 5'd7;
  localparam [4:0] T_X_TEXT = 5'd8;
  localparam [4:0] T_OLD_BLANK = 5'd9;
  localparam [4:0] T_OLD_TEXT = 5'd10;
  localparam [4:0] T_TRAIL_BLANK = 5'd11;
  localparam [4:0] T_TRAIL_TEXT = 5'd12;
  localparam [4:0] T_SIZE = 5'd13;
  localparam [4:0] T_OLD_SIZE = 5'd14;
  localparam [4:0] T_CHUNK_END = 5'd15;
  localparam [4:0] T_CHUNK_END_CR = 5'd16;
  localparam [4:0] T_BODY = 5'd17;
  localparam [4:0] T_DATA = 5'd18;
  localparam [4:0] T_DISCARD = 5'd19;

  localparam [1:0] D_END = 2'd0;
  localparam [1:0] D_BAD = 2'd1;
  localparam [1:0] D_CHUNK = 2'd2;
  localparam [1:0] D_BODY = 2'd3;

  // Next kind of every kind at a rank, and the last body rank a kind enters
  // with. The walk then only looks these up, so its chain stays short.
  function [4:0] next_kind;
    input [4:0] k;
    input is_lf;
    input is_cr;
    input is_space;
    input is_question;
    input is_x;
    input [1:0] x_dec;
    input [1:0] a_dec;
    input [1:0] size_dec;
    input [1:0] c_dec;
    reg [1:0] dec;
    begin
      next_kind = k;
      dec = k == T_X_BLANK ? x_dec : a_dec;
      case (k)
        T_IDLE: next_kind = is_cr || is_lf ? T_IDLE : is_space ? T_URI : T_METHOD;
        T_METHOD, T_URI, T_QUERY, T_VERSION: begin
          if (is_lf) next_kind = T_HEAD_BLANK;
          else if (is_cr) next_kind = k;
          else if (is_space) next_kind = k == T_METHOD ? T_URI : T_VERSION;
          else if (k == T_URI && is_question) next_kind = T_QUERY;
        end
        T_HEAD_BLANK, T_TRAIL_BLANK: begin
          if (is_lf) next_kind = T_IDLE;
          else if (!is_cr) next_kind = k + 5'd1;
        end
        T_HEAD_TEXT: if (is_lf) next_kind = is_x ? T_X_BLANK : T_HEAD_BLANK;
        T_X_TEXT, T_OLD_TEXT, T_TRAIL_TEXT: if (is_lf) next_kind = k - 5'd1;
        T_X_BLANK, T_OLD_BLANK: begin
          if (is_lf) begin
            case (dec)
              D_END:   next_kind = T_IDLE;
              D_BAD:   next_kind = T_DISCARD;
              D_CHUNK: next_kind = T_SIZE;
              default: next_kind = T_BODY;
            endcase
          end else if (!is_cr) begin
            next_kind = k + 5'd1;
          end
        end
        T_SIZE, T_OLD_SIZE: begin
          if (is_lf) begin
            dec = k == T_SIZE ? size_dec : c_dec;
            next_kind = dec == D_BAD ? T_DISCARD : dec == D_END ? T_TRAIL_BLANK : T_DATA;
          end
        end
        T_CHUNK_END: next_kind = is_lf ? T_SIZE : is_cr ? T_CHUNK_END_CR : T_DISCARD;
        T_CHUNK_END_CR: next_kind = is_lf ? T_SIZE : T_DISCARD;
        default: begin
        end
      endcase
    end
  endfunction

  // Walk state: kind, muted, last body rank, form, image, no_dict, first line
  reg [4:0] kind;
  reg [5:0] last_rank;

  // Kinds and last body ranks in front of each rank
  reg [4:0] kind_at[0:31];
  reg [5:0] last_at[0:31];
  reg [4:0] table_kind[0:19];
  reg [1:0] size_dec;
  reg [5:0] enter;

  // Kinds 20 to 31 never occur. They read the rows of 16 to 19, which keeps
  // the lookup as small as a 20-entry one and inside the table.
  reg [4:0] kind_row;
  integer r, k;

  always @* begin
    kind = state_in[15:11];
    last_rank = state_in[9:4];
    for (r = 0; r < 32; r = r + 1) begin
      kind_at[r] = 5'd0;
      last_at[r] = 6'd0;
    end
    for (r = FIRST_RANK; r <= LAST_RANK; r = r + 1) begin
      kind_at[r] = kind;
      last_at[r] = last_rank;
      if (r < count) begin
        size_dec = size_bad[r] ? D_BAD : size_zero[r] ? D_END : D_BODY;
        for (k = 0; k < 20; k = k + 1) begin
          table_kind[k] = next_kind(
            k[4:0],
            lf[r],
            cr[r],
            space[r],
            question[r],
            x_line[r],
            x_decision,
            a_decision,
            size_dec,
            c_decision
          );
        end
        kind_row = kind[4] ? {3'b100, kind[1:0]} : {1'b0, kind[3:0]};
        case (kind)
          T_X_BLANK: enter = x_beyond ? 6'd63 : x_target - 6'd1;
          T_OLD_BLANK: enter = a_beyond ? 6'd63 : a_target - 6'd1;
          T_SIZE: enter = size_beyond[r] ? 6'd63 : size_target[6*r+:6] - 6'd1;
          default: enter = c_beyond ? 6'd63 : c_target - 6'd1;
        endcase
        if (kind == T_BODY || kind == T_DATA) begin
          if (r == {26'd0, last_rank}) begin
            kind = kind == T_BODY ? T_IDLE : T_CHUNK_END;
          end
        end else begin
          if (table_kind[kind_row] == T_BODY || table_kind[kind_row] == T_DATA) begin
            last_rank = enter;
          end
          kind = table_kind[kind_row];
        end
      end
    end
  end

  // Outputs by rank, from the kind in front of it
  reg [                   4:0] kind_now;
  reg [                   1:0] out_host;
  reg                          header_kind;
  reg                          host_byte;
  reg                          host_tick;
  reg                          out_muted;
  reg                          out_form;
  reg                          out_image;
  reg                          out_no_dict;
  reg                          out_first_line;
  reg [                   2:0] rank_section;
  reg                          line_kind;
  reg                          ends;
  reg                          ends_before;
  reg [`TJW_FRAMER_FLAG_W-1:0] flags;
  reg [                   1:0] decision;

  always @* begin
    out_muted = state_in[10];
    out_form = state_in[3];
    out_image = state_in[2];
    out_no_dict = state_in[1];
    out_first_line = state_in[0];
    out_host = state_in[17:16];
    header_kind = 1'b0;
    host_byte = 1'b0;
    host_tick = 1'b0;
    kind_now = state_in[15:11];
    line_kind = 1'b0;
    rank_section = `TJW_SEC_SEP;
    ends = 1'b0;
    ends_before = 1'b0;
    flags = {`TJW_FRAMER_FLAG_W{1'b0}};
    decision = D_END;
    kept = 32'd0;
    section = 96'd0;
    plus = 32'd0;
    image = 32'd0;
    no_dict = 32'd0;
    end_here = 32'd0;
    end_before = 32'd0;
    end_count = 32'd0;
    end_flags = {32 * `TJW_FRAMER_FLAG_W{1'b0}};
    end_duplicate = 32'd0;
    start = 32'd0;
    discarded = 32'd0;

    for (r = FIRST_RANK; r <= LAST_RANK; r = r + 1) begin
      if (r < count) begin
        kind_now = kind_at[r];
        rank_section = `TJW_SEC_SEP;
        ends = 1'b0;
        ends_before = 1'b0;
        flags = {`TJW_FRAMER_FLAG_W{1'b0}};

        // Request start
        if (kind_now == T_IDLE && !cr[r] && !lf[r]) begin
          kind_now = T_METHOD;
          out_muted = 1'b0;
          out_form = 1'b0;
          out_image = active_valid && active_image;
          out_no_dict = !active_valid;
          out_host = 2'd0;
          start[r] = active_valid;
        end

        // Host lines: the first line from the step, the others from the tables
        header_kind = kind_now == T_HEAD_BLANK || kind_now == T_HEAD_TEXT ||
            kind_now == T_X_BLANK || kind_now == T_X_TEXT || kind_now == T_OLD_BLANK ||
            kind_now == T_OLD_TEXT;
        host_byte = out_first_line ? host_all || (host_colon_valid && r > {26'd0, host_colon_at}) :
            host_value[r];
        host_tick = vhost_enable && header_kind &&
            (out_first_line ? host_colon_valid && r == {26'd0, host_colon_at} : host_colon[r]);

        // Long line cut, only in the line the beat started in
        line_kind = kind_now != T_IDLE && kind_now != T_BODY && kind_now != T_DATA &&
            kind_now != T_CHUNK_END && kind_now != T_CHUNK_END_CR && kind_now != T_DISCARD;
        if (line_kind && out_first_line && cut_valid && r == {26'd0, cut_rank} && !lf[r]) begin
          if (!out_muted) begin
            end_here[r] = 1'b1;
            end_before[r] = 1'b1;
            end_duplicate[r] = out_host[1];
            end_flags[`TJW_FRAMER_FLAG_W*r+`TJW_FLAG_MALFORMED_LINE] = 1'b1;
            end_flags[`TJW_FRAMER_FLAG_W*r+`TJW_FLAG_NO_DICT] = out_no_dict;
          end
          out_muted = 1'b1;
        end

        if (kind_now == T_DISCARD) begin
          discarded[r] = 1'b1;
        end else if (kind_now != T_IDLE) begin
          kept[r] = !out_muted;
          discarded[r] = out_muted;
        end

        case (kind_now)
          T_METHOD, T_URI, T_QUERY, T_VERSION: begin
            if (!lf[r] && !cr[r] && !space[r]) begin
              if (kind_now == T_URI) begin
                rank_section = question[r] ? `TJW_SEC_SEP : `TJW_SEC_URI;
              end else if (kind_now == T_QUERY) begin
                rank_section = `TJW_SEC_QUERY;
                plus[r] = 1'b1;
              end else begin
                rank_section = `TJW_SEC_LINE;
              end
            end
          end
          T_HEAD_BLANK, T_HEAD_TEXT, T_X_BLANK, T_X_TEXT, T_OLD_BLANK, T_OLD_TEXT,
          T_TRAIL_BLANK, T_TRAIL_TEXT: begin
            if (!lf[r] && !cr[r]) begin
              rank_section = kind_now != T_TRAIL_BLANK && kind_now != T_TRAIL_TEXT &&
                  vhost_enable && !out_muted && host_byte ? `TJW_SEC_HOST : `TJW_SEC_HDR;
            end
            if (lf[r]) begin
              decision = kind_now == T_X_BLANK ? x_decision : a_decision;
              if (kind_now == T_HEAD_BLANK || kind_now == T_TRAIL_BLANK) begin
                ends = 1'b1;
              end else if (kind_now == T_X_BLANK || kind_now == T_OLD_BLANK) begin
                ends = decision == D_END || decision == D_BAD;
                flags[`TJW_FLAG_MALFORMED_LENGTH] = decision == D_BAD;
              end
            end
          end
          T_BODY, T_DATA: begin
            rank_section = `TJW_SEC_BODY;
            plus[r] = out_form;
            ends = kind_now == T_BODY && r == {26'd0, last_at[r]};
          end
          T_SIZE, T_OLD_SIZE: begin
            rank_section = `TJW_SEC_DROP;
            if (lf[r] && (kind_now == T_SIZE ? size_bad[r] : c_decision == D_BAD)) begin
              ends = 1'b1;
              flags[`TJW_FLAG_MALFORMED_CHUNK] = 1'b1;
            end
          end
          T_CHUNK_END, T_CHUNK_END_CR: begin
            rank_section = `TJW_SEC_DROP;
            if (!lf[r] && !(cr[r] && kind_now == T_CHUNK_END)) begin
              ends = 1'b1;
              ends_before = 1'b1;
              flags[`TJW_FLAG_MALFORMED_CHUNK] = 1'b1;
              kept[r] = 1'b0;
              discarded[r] = 1'b1;
            end
          end
          default: begin
          end
        endcase

        // Request end
        if (ends) begin
          end_count[r] = 1'b1;
          if (!out_muted) begin
            end_here[r] = 1'b1;
            end_before[r] = ends_before;
            end_flags[`TJW_FRAMER_FLAG_W*r+:`TJW_FRAMER_FLAG_W] = flags |
                ({{`TJW_FRAMER_FLAG_W - 1{1'b0}}, out_no_dict} << `TJW_FLAG_NO_DICT);
            end_duplicate[r] = out_host[1];
          end
          out_muted = 1'b0;
        end
        if (host_tick) begin
          out_host = {out_host[1] || out_host[0], 1'b1};
        end

        if (lf[r]) begin
          out_first_line = 1'b0;
        end
        section[3*r+:3] = rank_section;
        image[r] = out_image;
        no_dict[r] = out_no_dict;
      end
    end
    state_out = {
      out_host, kind, out_muted, last_rank, out_form, out_image, out_no_dict, out_first_line
    };
  end

endmodule
