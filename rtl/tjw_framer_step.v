// One beat of a flow's framing state in one cycle. Only the start of the
// beat depends on the carried state: a body or chunk that runs out, the end
// of the header block the beat starts in, or the line it continues. From the
// place where the walk falls back in step with the data, the end records
// built ahead of time give the rest, so the step is a few compares and
// selections. Decimal values stay in BCD; a long body converts its length a
// beat later, when it cannot end yet.

`include "tjw_defs.vh"
`include "tjw_framer.vh"

module tjw_framer_step (
    input  wire [`TJW_FR_STATE_W-1:0] state_in,
    input  wire [  `TJW_FR_TAB_W-1:0] table_in,
    input  wire                       close,
    input  wire                       expire,
    input  wire                       active_valid,
    input  wire                       active_image,
    input  wire                       vhost_enable,
    output reg  [`TJW_FR_STATE_W-1:0] state_out,

    // Start of the byte walk
    output reg  [`TJW_FR_WALK_W-1:0] walk_start,
    output wire [`TJW_FR_HEAD_W-1:0] walk_head,
    output wire                      expire_mark,
    output reg                       close_mark,
    output reg  [               5:0] request_starts
);

  localparam W = `TJW_FR_REC_W;
  localparam PW = `TJW_FR_PARTIAL_W;
  localparam [13:0] MAX_LINE = `TJW_MAX_LINE;

  // Tables
  wire [                 5:0] count;
  wire                        has_first;
  wire [                 5:0] first;
  wire                        first_blank;
  wire                        has_last;
  wire [                 5:0] last;
  wire [  `TJW_FR_SCAN_W-1:0] first_tables;
  wire [`TJW_FR_VALUES_W-1:0] first_fresh;
  wire [              PW-1:0] last_header;
  wire [              PW-1:0] last_size;
  wire                        has_x;
  wire                        x_encoding;
  wire                        x_good;
  wire [                39:0] x_value;
  wire                        x_chunked;
  wire                        has_blank2;
  wire [                 5:0] blank2;
  wire                        x_in_block;
  wire                        type_in_block;
  wire [  `TJW_FR_HOST_W-1:0] host_block;
  wire [                31:0] x_rem;
  wire [              1023:0] size_rem;
  wire [            33*W-1:0] idle;
  wire [            33*W-1:0] chunk_end;
  wire [             7*W-1:0] starts;
  wire [             3*W-1:0] picks;

  assign {`TJW_FR_WORK_FIELDS} = table_in;

  // Carried state
  wire [   3:0] phase = state_in[`TJW_FR_S_PHASE];
  wire          muted = state_in[`TJW_FR_S_MUTED];
  wire          image = state_in[`TJW_FR_S_IMAGE];
  wire          no_dict = state_in[`TJW_FR_S_NO_DICT];
  wire [  15:0] reqnum = state_in[`TJW_FR_S_REQNUM];
  wire [   1:0] host_in = state_in[`TJW_FR_S_HOST];
  wire [  13:0] line = state_in[`TJW_FR_S_LINE];
  wire          length_seen = state_in[`TJW_FR_S_LEN_SEEN];
  wire          length_bad = state_in[`TJW_FR_S_LEN_BAD];
  wire [  39:0] length_value = state_in[`TJW_FR_S_LEN_VALUE];
  wire          encoding_seen = state_in[`TJW_FR_S_ENC_SEEN];
  wire          encoding_chunked = state_in[`TJW_FR_S_ENC_CHUNKED];
  wire          form = state_in[`TJW_FR_S_FORM];
  wire [  31:0] remaining = state_in[`TJW_FR_S_REMAINING];
  wire          lazy = state_in[`TJW_FR_S_LAZY];
  wire [   5:0] lazy_sub = state_in[`TJW_FR_S_LAZY_SUB];
  wire [PW-1:0] partial = state_in[`TJW_FR_S_PARTIAL];

  // The line carried in, folded up to the first line feed
  wire [PW-1:0] header_fold;
  wire [PW-1:0] size_fold;
  wire [   1:0] c_kind;
  wire          c_length_good;
  wire [  39:0] c_length_value;
  wire          c_chunked;
  wire          c_form;
  wire          c_size_bad;
  wire          c_size_zero;
  wire [  31:0] c_size_value;

  // The step reads the fold's header and chunk-size results, not its value folds
  /* verilator lint_off PINCONNECTEMPTY */
  tjw_framer_fold u_fold (
      .tables      (first_tables),
      .partial_in  (partial),
      .fresh_values(first_fresh),
      .header_out  (header_fold),
      .size_out    (size_fold),
      .values_out  (),
      .kind        (c_kind),
      .length_good (c_length_good),
      .length_value(c_length_value),
      .chunked     (c_chunked),
      .form        (c_form),
      .size_bad    (c_size_bad),
      .size_zero   (c_size_zero),
      .size_value  (c_size_value)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Long value conversion for a body that started a beat ago
  wire [31:0] lazy_length;

  tjw_framer_bcd u_lazy (
      .bcd   (length_value),
      .binary(lazy_length)
  );

  // Header block bookkeeping
  reg        acc_seen;
  reg        acc_bad;
  reg [39:0] acc_value;
  reg        acc_enc;
  reg        acc_chunked;
  reg        acc_form;

  task automatic add_line;
    input [1:0] kind;
    input good;
    input [39:0] value;
    input chunked;
    input line_form;
    begin
      case (kind)
        `TJW_FR_KIND_LENGTH: begin
          if (good) begin
            if (acc_seen && acc_value != value) begin
              acc_bad = 1'b1;
            end
            acc_seen  = 1'b1;
            acc_value = value;
          end else begin
            acc_bad = 1'b1;
          end
        end
        `TJW_FR_KIND_ENCODING: begin
          acc_enc = 1'b1;
          acc_chunked = chunked;
        end
        `TJW_FR_KIND_TYPE: acc_form = line_form;
        default: begin
        end
      endcase
    end
  endtask

  function [W-1:0] pick;
    input [33*W-1:0] records;
    input [5:0] rank;
    begin
      pick = rank[5] ? records[32*W+:W] : records[W*rank[4:0]+:W];
    end
  endfunction

  // Line feeds and line lengths
  wire [5:0] first_line = has_first ? first : count;
  wire [14:0] line_sum = {1'b0, line} + {9'd0, count};
  wire [13:0] line_more = line_sum > {1'b0, MAX_LINE} ? MAX_LINE : line_sum[13:0];
  wire line_phase = phase == `TJW_FR_METHOD || phase == `TJW_FR_URI ||
      phase == `TJW_FR_QUERY || phase == `TJW_FR_VERSION || phase == `TJW_FR_HEADER ||
      phase == `TJW_FR_TRAILER || phase == `TJW_FR_SIZE;
  wire [14:0] cut_sum = {1'b0, line} + {9'd0, first_line};
  wire cut = line_phase && cut_sum > {1'b0, MAX_LINE};
  wire open_in = phase != `TJW_FR_IDLE && phase != `TJW_FR_DISCARD;
  wire expire_cut = expire && open_in && !muted && !no_dict &&
      !(active_valid && image == active_image);

  // Head of the beat: up to the first place in step with the data
  reg sync;
  reg [W-1:0] record;
  reg head_end;
  reg [3:0] end_phase;
  reg [31:0] end_remaining;
  reg end_lazy;
  reg [5:0] end_sub;
  reg [13:0] end_line;
  reg [PW-1:0] end_partial;
  reg carried_form;
  reg [5:0] blank_at;
  reg [5:0] after_blank;
  reg [6:0] body_length;
  reg [5:0] after_first;
  reg [31:0] data_length;
  reg decide;
  reg [1:0] a_decision;
  reg a_beyond;
  reg [5:0] a_target;
  reg [1:0] c_decision;
  reg c_beyond;
  reg [5:0] c_target;

  always @* begin
    sync = 1'b1;
    record = pick(idle, 6'd0);
    head_end = 1'b0;
    end_phase = phase;
    end_remaining = remaining;
    end_lazy = lazy;
    end_sub = lazy_sub;
    end_line = line;
    end_partial = partial;
    carried_form = form;
    acc_seen = length_seen;
    acc_bad = length_bad;
    acc_value = length_value;
    acc_enc = encoding_seen;
    acc_chunked = encoding_chunked;
    acc_form = form;
    blank_at = first;
    after_blank = count - first - 6'd1;
    body_length = {3'd0, length_value[7:4]} * 7'd10 + {3'd0, length_value[3:0]};
    after_first = count - first - 6'd1;
    data_length = c_size_value;
    decide = 1'b0;
    a_decision = 2'd0;
    a_beyond = 1'b1;
    a_target = 6'd0;
    c_decision = c_size_bad ? 2'd1 : c_size_zero ? 2'd0 : 2'd3;
    c_beyond = c_size_value > {26'd0, after_first};
    c_target = first + 6'd1 + c_size_value[5:0];

    case (phase)
      `TJW_FR_DISCARD: sync = 1'b0;
      `TJW_FR_METHOD: record = starts[0*W+:W];
      `TJW_FR_URI: record = starts[1*W+:W];
      `TJW_FR_QUERY: record = starts[2*W+:W];
      `TJW_FR_VERSION: record = starts[3*W+:W];
      `TJW_FR_TRAILER: record = partial[`TJW_FR_P_ONLY_CR] ? starts[4*W+:W] : starts[5*W+:W];
      `TJW_FR_CHUNK_END: record = pick(chunk_end, 6'd0);
      `TJW_FR_CHUNK_END_CR: record = starts[6*W+:W];
      `TJW_FR_BODY: begin
        if (lazy) begin
          sync = 1'b0;
          end_remaining = lazy_length - {26'd0, lazy_sub} - {26'd0, count};
          end_lazy = 1'b0;
        end else if (remaining <= {26'd0, count}) begin
          head_end = 1'b1;
          record   = pick(idle, remaining[5:0]);
        end else begin
          sync = 1'b0;
          end_remaining = remaining - {26'd0, count};
        end
      end
      `TJW_FR_DATA: begin
        if (remaining <= {26'd0, count}) begin
          record = pick(chunk_end, remaining[5:0]);
        end else begin
          sync = 1'b0;
          end_remaining = remaining - {26'd0, count};
        end
      end
      `TJW_FR_SIZE: begin
        if (!has_first) begin
          sync = 1'b0;
          end_partial = size_fold;
          end_line = line_more;
        end else if (c_size_bad) begin
          head_end = 1'b1;
          record = {W{1'b0}};
          record[`TJW_FR_R_PHASE] = `TJW_FR_DISCARD;
        end else if (c_size_zero) begin
          record = picks[1*W+:W];
        end else if (data_length <= {26'd0, after_first}) begin
          record = pick(chunk_end, first + 6'd1 + data_length[5:0]);
        end else begin
          sync = 1'b0;
          end_phase = `TJW_FR_DATA;
          end_remaining = data_length - {26'd0, after_first};
          end_lazy = 1'b0;
        end
      end
      `TJW_FR_HEADER: begin
        if (!has_first) begin
          sync = 1'b0;
          end_partial = header_fold;
          end_line = line_more;
        end else if (partial[`TJW_FR_P_ONLY_CR] && first_blank) begin
          decide = 1'b1;
        end else begin
          add_line(c_kind, c_length_good, c_length_value, c_chunked, c_form);
          if (has_blank2 ? x_in_block : has_x) begin
            add_line(x_encoding ? `TJW_FR_KIND_ENCODING : `TJW_FR_KIND_LENGTH, x_good, x_value,
                     x_chunked, 1'b0);
          end
          if (type_in_block) begin
            acc_form = 1'b0;
          end
          if (has_blank2) begin
            decide = 1'b1;
            blank_at = blank2;
            after_blank = count - blank2 - 6'd1;
          end else begin
            sync = 1'b0;
            end_partial = last_header;
            end_line = {8'd0, count - last - 6'd1};
          end
        end

        // Blank line of the header block
        carried_form = acc_form;
        if (decide) begin
          body_length = {3'd0, acc_value[7:4]} * 7'd10 + {3'd0, acc_value[3:0]};
          a_target = blank_at + 6'd1 + body_length[5:0];
          a_beyond = acc_value[39:8] != 32'd0 || body_length > {1'b0, after_blank};
          a_decision = (acc_enc ? !acc_chunked : acc_bad) ? 2'd1 : acc_enc ? 2'd2 :
              acc_seen && acc_value != 40'd0 ? 2'd3 : 2'd0;
          if (acc_enc ? !acc_chunked : acc_bad) begin
            head_end = 1'b1;
            record = {W{1'b0}};
            record[`TJW_FR_R_PHASE] = `TJW_FR_DISCARD;
          end else if (acc_enc) begin
            record = blank_at == first ? picks[0*W+:W] : picks[2*W+:W];
          end else if (acc_seen && acc_value != 40'd0) begin
            end_phase = `TJW_FR_BODY;
            if (acc_value[39:8] != 32'd0) begin
              sync = 1'b0;
              end_lazy = 1'b1;
              end_sub = after_blank;
            end else if (body_length <= {1'b0, after_blank}) begin
              head_end = 1'b1;
              record   = pick(idle, blank_at + 6'd1 + body_length[5:0]);
            end else begin
              sync = 1'b0;
              end_remaining = {25'd0, body_length} - {26'd0, after_blank};
              end_lazy = 1'b0;
            end
          end else begin
            head_end = 1'b1;
            record   = pick(idle, blank_at + 6'd1);
          end
        end
      end
      default: begin
      end
    endcase
  end

  // Host lines. The line carried in is either in a Host value already or
  // becomes a Host line at a colon in this beat. The lines after the first
  // line feed come from the tables and the end record.
  function [`TJW_FR_HOST_W-1:0] host_sum;
    input [`TJW_FR_HOST_W-1:0] left;
    input [`TJW_FR_HOST_W-1:0] right;
    begin
      host_sum = {left[1] || right[1] || (left[0] && right[0]), left[0] || right[0]};
    end
  endfunction

  wire in_header = phase == `TJW_FR_HEADER;
  wire host_value_in = !partial[`TJW_FR_P_IN_NAME] && partial[`TJW_FR_P_HOST_HIT] &&
      partial[`TJW_FR_P_NAME_INDEX] == 5'd4;
  wire host_named = partial[`TJW_FR_P_IN_NAME] && !header_fold[`TJW_FR_P_IN_NAME] &&
      header_fold[`TJW_FR_P_HOST_HIT] && header_fold[`TJW_FR_P_NAME_INDEX] == 5'd4;
  wire first_line_blank = has_first && partial[`TJW_FR_P_ONLY_CR] && first_blank;
  wire [5:0] first_colon = first_tables[`TJW_FR_SCAN_W-2-:6];
  wire [`TJW_FR_HOST_W-1:0] host_head = in_header && !first_line_blank ? host_sum(
      {1'b0, host_named}, host_block
  ) : 2'd0;

  // Walk start
  wire [5:0] cut_left = MAX_LINE[5:0] - line[5:0];

  assign walk_head = {
    a_decision,
    a_beyond,
    a_target,
    c_decision,
    c_beyond,
    c_target,
    cut,
    cut_left,
    in_header && host_value_in,
    in_header && host_named,
    first_colon
  };
  assign expire_mark = expire_cut;

  always @* begin
    case (phase)
      `TJW_FR_METHOD: walk_start[15:11] = 5'd1;
      `TJW_FR_URI: walk_start[15:11] = 5'd2;
      `TJW_FR_QUERY: walk_start[15:11] = 5'd3;
      `TJW_FR_VERSION: walk_start[15:11] = 5'd4;
      `TJW_FR_HEADER: walk_start[15:11] = partial[`TJW_FR_P_ONLY_CR] ? 5'd9 : 5'd10;
      `TJW_FR_TRAILER: walk_start[15:11] = partial[`TJW_FR_P_ONLY_CR] ? 5'd11 : 5'd12;
      `TJW_FR_BODY: walk_start[15:11] = 5'd17;
      `TJW_FR_DATA: walk_start[15:11] = 5'd18;
      `TJW_FR_SIZE: walk_start[15:11] = 5'd14;
      `TJW_FR_CHUNK_END: walk_start[15:11] = 5'd15;
      `TJW_FR_CHUNK_END_CR: walk_start[15:11] = 5'd16;
      `TJW_FR_DISCARD: walk_start[15:11] = 5'd19;
      default: walk_start[15:11] = 5'd0;
    endcase
    walk_start[17:16] = host_in;
    walk_start[10] = muted || expire_cut;
    walk_start[9:4] = !lazy && remaining <= {26'd0, count} ? remaining[5:0] - 6'd1 : 6'd63;
    walk_start[3] = phase == `TJW_FR_HEADER ? carried_form : form;
    walk_start[2] = image;
    walk_start[1] = no_dict;
    walk_start[0] = 1'b1;
  end

  // Rest of the beat from the end record
  reg [5:0] ends;
  reg       fresh;
  reg       carried_open;
  reg [3:0] next_phase;

  always @* begin
    state_out = state_in;
    ends = {5'd0, head_end} + (sync ? record[`TJW_FR_R_ENDS] : 6'd0);
    fresh = sync && record[`TJW_FR_R_OPEN];
    next_phase = sync ? record[`TJW_FR_R_PHASE] : end_phase;
    carried_open = !fresh && ends == 6'd0 && next_phase != `TJW_FR_IDLE &&
        next_phase != `TJW_FR_DISCARD;

    state_out[`TJW_FR_S_PHASE] = next_phase;
    state_out[`TJW_FR_S_REQNUM] = reqnum + {10'd0, ends};
    state_out[`TJW_FR_S_MUTED] = carried_open && (muted || cut || expire_cut);
    if (fresh) begin
      state_out[`TJW_FR_S_IMAGE]   = active_valid && active_image;
      state_out[`TJW_FR_S_NO_DICT] = !active_valid;
    end

    // Header block, body and chunk bookkeeping
    state_out[`TJW_FR_S_LEN_SEEN] = acc_seen;
    state_out[`TJW_FR_S_LEN_BAD] = acc_bad;
    state_out[`TJW_FR_S_LEN_VALUE] = acc_value;
    state_out[`TJW_FR_S_ENC_SEEN] = acc_enc;
    state_out[`TJW_FR_S_ENC_CHUNKED] = acc_chunked;
    state_out[`TJW_FR_S_FORM] = carried_form;
    state_out[`TJW_FR_S_REMAINING] = end_remaining;
    state_out[`TJW_FR_S_LAZY] = end_lazy;
    state_out[`TJW_FR_S_LAZY_SUB] = end_sub;
    state_out[`TJW_FR_S_HOST] = fresh ? record[`TJW_FR_R_HOST] & {2{vhost_enable}} : host_sum(
        host_in, host_sum(host_head, sync ? record[`TJW_FR_R_HOST] : 2'd0) & {2{vhost_enable}});
    state_out[`TJW_FR_S_LINE] = end_line;
    state_out[`TJW_FR_S_PARTIAL] = end_partial;
    if (sync) begin
      state_out[`TJW_FR_S_LAZY] = 1'b0;
      state_out[`TJW_FR_S_FORM] = carried_open && carried_form && !record[`TJW_FR_R_TYPE];
      if (next_phase == `TJW_FR_METHOD || next_phase == `TJW_FR_URI ||
          next_phase == `TJW_FR_QUERY || next_phase == `TJW_FR_VERSION ||
          next_phase == `TJW_FR_HEADER) begin
        state_out[`TJW_FR_S_LEN_SEEN] = 1'b0;
        state_out[`TJW_FR_S_LEN_BAD] = 1'b0;
        state_out[`TJW_FR_S_LEN_VALUE] = 40'd0;
        state_out[`TJW_FR_S_ENC_SEEN] = 1'b0;
        state_out[`TJW_FR_S_ENC_CHUNKED] = 1'b0;
        if (next_phase == `TJW_FR_HEADER && record[`TJW_FR_R_X]) begin
          if (x_encoding) begin
            state_out[`TJW_FR_S_ENC_SEEN] = 1'b1;
            state_out[`TJW_FR_S_ENC_CHUNKED] = x_chunked;
          end else if (x_good) begin
            state_out[`TJW_FR_S_LEN_SEEN]  = 1'b1;
            state_out[`TJW_FR_S_LEN_VALUE] = x_value;
          end else begin
            state_out[`TJW_FR_S_LEN_BAD] = 1'b1;
          end
        end
      end
      if (next_phase == `TJW_FR_BODY) begin
        state_out[`TJW_FR_S_REMAINING] = x_rem;
      end else if (next_phase == `TJW_FR_DATA) begin
        state_out[`TJW_FR_S_REMAINING] = size_rem[32*record[`TJW_FR_R_REGION]+:32];
      end
      if (next_phase == `TJW_FR_METHOD || next_phase == `TJW_FR_URI ||
          next_phase == `TJW_FR_QUERY || next_phase == `TJW_FR_VERSION) begin
        state_out[`TJW_FR_S_LINE] = fresh ? {8'd0, count - record[`TJW_FR_R_START]} : line_more;
      end else if (next_phase == `TJW_FR_HEADER || next_phase == `TJW_FR_TRAILER ||
                   next_phase == `TJW_FR_SIZE) begin
        state_out[`TJW_FR_S_LINE] = has_last ? {8'd0, count - last - 6'd1} : line_more;
      end
      if (!has_last) begin
        state_out[`TJW_FR_S_PARTIAL] = next_phase == `TJW_FR_SIZE ? size_fold : header_fold;
      end else if (next_phase == `TJW_FR_SIZE) begin
        state_out[`TJW_FR_S_PARTIAL] = last_size;
      end else begin
        state_out[`TJW_FR_S_PARTIAL] = last_header;
      end
    end

    // Trailer lines interpret no names
    if (next_phase == `TJW_FR_TRAILER && (sync ? has_last : 1'b0)) begin
      state_out[`TJW_FR_P_NAME_HIT] = 4'b0000;
      state_out[`TJW_FR_P_KIND] = `TJW_FR_KIND_NONE;
      if (!state_out[`TJW_FR_P_IN_NAME]) begin
        state_out[`TJW_FR_P_NUMBER] = `TJW_FR_NUM_EMPTY;
        state_out[`TJW_FR_P_VALUE] = 40'd0;
        state_out[`TJW_FR_P_DIGITS] = 4'd0;
        state_out[`TJW_FR_P_MATCH] = 6'd0;
        state_out[`TJW_FR_P_MISMATCH] = 1'b0;
        state_out[`TJW_FR_P_PENDING_CR] = 1'b0;
        state_out[`TJW_FR_P_STARTED] = 1'b0;
        state_out[`TJW_FR_P_TYPE_DONE] = 1'b0;
      end
    end

    // Requests started in the beat: those ended in it or left open, less the one carried in
    request_starts = ends + {5'd0, next_phase != `TJW_FR_IDLE && next_phase != `TJW_FR_DISCARD} -
        {5'd0, open_in};

    close_mark = close && next_phase != `TJW_FR_IDLE && next_phase != `TJW_FR_DISCARD &&
        !state_out[`TJW_FR_S_MUTED];
    if (close && next_phase != `TJW_FR_DISCARD) begin
      state_out[`TJW_FR_S_PHASE] = `TJW_FR_IDLE;
      state_out[`TJW_FR_S_MUTED] = 1'b0;
    end
  end

endmodule
