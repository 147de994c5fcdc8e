// Byte-level framing of one beat. The flow state is walked through every
// kept byte in order, giving each byte its section and collecting request
// ends as markers. A beat that would need a fifth marker stops before the
// byte that makes it, and the caller finishes the beat from resume_pos.

`include "tjw_defs.vh"

module tjw_framer_parse #(
    parameter CTX_W = 165
) (
    input  wire [                     CTX_W-1:0] state_in,
    input  wire [               `TJW_DATA_W-1:0] data,
    input  wire [           `TJW_BEAT_BYTES-1:0] keep,
    input  wire [                `TJW_POS_W-1:0] start_pos,
    input  wire                                  close,
    input  wire                                  abort,
    input  wire                                  expire,
    input  wire                                  active_valid,
    input  wire                                  active_image,
    output reg  [                     CTX_W-1:0] state_out,
    output reg  [           `TJW_BEAT_BYTES-1:0] out_keep,
    output reg  [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] out_section,
    output reg  [           `TJW_BEAT_BYTES-1:0] out_plus,
    output reg  [           `TJW_BEAT_BYTES-1:0] out_image,
    output reg  [           `TJW_BEAT_BYTES-1:0] out_no_dict,
    output reg  [              `TJW_MARKERS-1:0] mark_valid,
    output reg  [    `TJW_MARKERS*`TJW_MK_W-1:0] mark,
    output reg                                   stop,
    output reg  [                `TJW_POS_W-1:0] resume_pos,
    output reg  [         `TJW_BYTE_COUNT_W-1:0] discard_count,
    output reg  [                           2:0] acquire_count
);

  // Phases
  localparam [3:0] PH_IDLE = 4'd0;
  localparam [3:0] PH_METHOD = 4'd1;
  localparam [3:0] PH_URI = 4'd2;
  localparam [3:0] PH_QUERY = 4'd3;
  localparam [3:0] PH_VERSION = 4'd4;
  localparam [3:0] PH_HEADER = 4'd5;
  localparam [3:0] PH_BODY = 4'd6;
  localparam [3:0] PH_CHUNK_SIZE = 4'd7;
  localparam [3:0] PH_CHUNK_DATA = 4'd8;
  localparam [3:0] PH_CHUNK_END = 4'd9;
  localparam [3:0] PH_CHUNK_END_CR = 4'd10;

  // Interpreted header of the current line
  localparam [1:0] KIND_NONE = 2'd0;
  localparam [1:0] KIND_LENGTH = 2'd1;
  localparam [1:0] KIND_ENCODING = 2'd2;
  localparam [1:0] KIND_TYPE = 2'd3;

  // Number parse states, shared by Content-Length values and chunk sizes
  localparam [1:0] NUM_EMPTY = 2'd0;
  localparam [1:0] NUM_DIGITS = 2'd1;
  localparam [1:0] NUM_AFTER = 2'd2;
  localparam [1:0] NUM_BAD = 2'd3;

  localparam [7:0] CHAR_LF = 8'h0a;
  localparam [7:0] CHAR_CR = 8'h0d;
  localparam [7:0] CHAR_SP = 8'h20;
  localparam [7:0] CHAR_HTAB = 8'h09;

  // Names and values padded to a power of two, first character on top
  localparam [8*32-1:0] NAME_LENGTH = {"content-length", {18{8'h00}}};
  localparam [8*32-1:0] NAME_ENCODING = {"transfer-encoding", {15{8'h00}}};
  localparam [8*32-1:0] NAME_TYPE = {"content-type", {20{8'h00}}};
  localparam [8*64-1:0] VALUE_CHUNKED = {"chunked", {57{8'h00}}};
  localparam [8*64-1:0] VALUE_FORM = {"application/x-www-form-urlencoded", {31{8'h00}}};

  localparam [13:0] MAX_LINE = `TJW_MAX_LINE;

  // Flow state, in the packed order of state_in
  reg        discard;
  reg        in_request;
  reg        muted;
  reg [ 3:0] phase;
  reg        trailer;
  reg [13:0] line_length;
  reg [15:0] reqnum;
  reg        image;
  reg        no_dict;
  reg        only_cr;
  reg        in_name;
  reg [ 4:0] name_index;
  reg [ 2:0] name_hit;
  reg [ 1:0] kind;
  reg [ 1:0] number_state;
  reg [31:0] value;
  reg [ 5:0] match_index;
  reg        mismatch;
  reg        pending_cr;
  reg        value_started;
  reg        type_done;
  reg        length_seen;
  reg        length_bad;
  reg [31:0] length_value;
  reg        encoding_seen;
  reg        encoding_chunked;
  reg        form;
  reg [31:0] remaining;

  `define TJW_FR_STATE discard, in_request, muted, phase, trailer, line_length, reqnum, image, \
    no_dict, only_cr, in_name, name_index, name_hit, kind, number_state, value, match_index, \
    mismatch, pending_cr, value_started, type_done, length_seen, length_bad, length_value, \
    encoding_seen, encoding_chunked, form, remaining

  // Per-byte work
  reg     [             CTX_W-1:0] snapshot;
  reg     [                   7:0] byte_value;
  reg     [                   7:0] lower;
  reg     [                   3:0] digit;
  reg                              is_lf;
  reg                              is_cr;
  reg                              is_blank;
  reg                              is_decimal;
  reg                              is_hex;
  reg                              line_phase;
  reg                              byte_kept;
  reg                              byte_discarded;
  reg                              byte_started;
  reg     [                   2:0] section;
  reg                              plus;
  reg                              ends;
  reg                              end_before;
  reg     [       `TJW_FLAG_W-1:0] end_flags;
  reg     [`TJW_MK_W-1:`TJW_POS_W] end_word;
  reg     [                   2:0] mark_count;
  reg     [                  35:0] decimal_next;
  reg     [                   7:0] expected;
  integer                          i;

  always @* begin
    {`TJW_FR_STATE} = state_in;
    out_keep = {`TJW_BEAT_BYTES{1'b0}};
    out_section = {`TJW_BEAT_BYTES * `TJW_SEC_W{1'b0}};
    out_plus = {`TJW_BEAT_BYTES{1'b0}};
    out_image = {`TJW_BEAT_BYTES{1'b0}};
    out_no_dict = {`TJW_BEAT_BYTES{1'b0}};
    mark_valid = {`TJW_MARKERS{1'b0}};
    mark = {`TJW_MARKERS * `TJW_MK_W{1'b0}};
    mark_count = 3'd0;
    stop = 1'b0;
    resume_pos = 6'd32;
    discard_count = 6'd0;
    acquire_count = 3'd0;
    snapshot = state_in;
    byte_value = 8'd0;
    lower = 8'd0;
    digit = 4'd0;
    is_lf = 1'b0;
    is_cr = 1'b0;
    is_blank = 1'b0;
    is_decimal = 1'b0;
    is_hex = 1'b0;
    line_phase = 1'b0;
    byte_kept = 1'b0;
    byte_discarded = 1'b0;
    byte_started = 1'b0;
    section = `TJW_SEC_SEP;
    plus = 1'b0;
    ends = 1'b0;
    end_before = 1'b0;
    end_flags = {`TJW_FLAG_W{1'b0}};
    end_word = {`TJW_MK_W - `TJW_POS_W{1'b0}};
    decimal_next = 36'd0;
    expected = 8'd0;

    // Release sweep, only on the empty expire beat
    if (expire && start_pos == 6'd0 && in_request && !muted && !no_dict &&
        !(active_valid && image == active_image)) begin
      mark_valid[0] = 1'b1;
      mark[`TJW_MK_W-1:0] = {
        9'd0 | (9'd1 << `TJW_FLAG_TRUNCATED) | (9'd1 << `TJW_FLAG_EXPIRED), image, reqnum, 6'd0
      };
      mark_count = 3'd1;
      muted = 1'b1;
    end

    for (i = 0; i < `TJW_BEAT_BYTES; i = i + 1) begin
      if (!stop && i >= start_pos && keep[i]) begin
        snapshot = {`TJW_FR_STATE};
        byte_value = data[8*i+:8];
        lower = (byte_value >= 8'h41 && byte_value <= 8'h5a) ? (byte_value | 8'h20) : byte_value;
        is_lf = byte_value == CHAR_LF;
        is_cr = byte_value == CHAR_CR;
        is_blank = byte_value == CHAR_SP || byte_value == CHAR_HTAB;
        is_decimal = byte_value >= 8'h30 && byte_value <= 8'h39;
        is_hex = is_decimal || (lower >= 8'h61 && lower <= 8'h66);
        digit = is_decimal ? byte_value[3:0] : lower[3:0] + 4'd9;
        byte_kept = 1'b0;
        byte_discarded = 1'b0;
        byte_started = 1'b0;
        section = `TJW_SEC_SEP;
        plus = 1'b0;
        ends = 1'b0;
        end_before = 1'b0;
        end_flags = {`TJW_FLAG_W{1'b0}};
        end_word = {`TJW_MK_W - `TJW_POS_W{1'b0}};

        if (discard) begin
          byte_discarded = 1'b1;
        end else begin
          // Request start
          if (phase == PH_IDLE && !is_cr && !is_lf) begin
            in_request = 1'b1;
            muted = 1'b0;
            image = active_valid && active_image;
            no_dict = !active_valid;
            byte_started = active_valid;
            trailer = 1'b0;
            line_length = 14'd0;
            length_seen = 1'b0;
            length_bad = 1'b0;
            length_value = 32'd0;
            encoding_seen = 1'b0;
            encoding_chunked = 1'b0;
            form = 1'b0;
            phase = PH_METHOD;
          end

          // Line limit
          line_phase = phase == PH_METHOD || phase == PH_URI || phase == PH_QUERY ||
                       phase == PH_VERSION || phase == PH_HEADER || phase == PH_CHUNK_SIZE;
          if (line_phase && !is_lf) begin
            if (line_length == MAX_LINE) begin
              if (!muted) begin
                ends = 1'b1;
                end_before = 1'b1;
                end_flags[`TJW_FLAG_MALFORMED_LINE] = 1'b1;
                end_word = {end_flags | {no_dict, 8'd0}, image, reqnum};
              end
              muted = 1'b1;
            end else begin
              line_length = line_length + 14'd1;
            end
          end

          if (in_request) begin
            byte_kept = !muted;
            byte_discarded = muted;
          end

          case (phase)
            PH_METHOD, PH_URI, PH_QUERY, PH_VERSION: begin
              if (is_lf) begin
                phase = PH_HEADER;
                line_length = 14'd0;
                only_cr = 1'b1;
                in_name = 1'b1;
                name_index = 5'd0;
                name_hit = 3'b111;
                kind = KIND_NONE;
              end else if (is_cr) begin
                section = `TJW_SEC_SEP;
              end else if (byte_value == CHAR_SP) begin
                if (phase == PH_METHOD) begin
                  phase = PH_URI;
                end else begin
                  phase = PH_VERSION;
                end
              end else if (phase == PH_URI) begin
                if (byte_value == 8'h3f) begin
                  phase = PH_QUERY;
                end else begin
                  section = `TJW_SEC_URI;
                end
              end else if (phase == PH_QUERY) begin
                section = `TJW_SEC_QUERY;
                plus = 1'b1;
              end else begin
                section = `TJW_SEC_LINE;
              end
            end

            PH_HEADER: begin
              if (is_lf && only_cr) begin
                // Blank line
                if (trailer) begin
                  ends = 1'b1;
                end else if (encoding_seen) begin
                  if (encoding_chunked) begin
                    phase = PH_CHUNK_SIZE;
                    line_length = 14'd0;
                    number_state = NUM_EMPTY;
                    remaining = 32'd0;
                  end else begin
                    ends = 1'b1;
                    end_flags[`TJW_FLAG_MALFORMED_LENGTH] = 1'b1;
                  end
                end else if (length_bad) begin
                  ends = 1'b1;
                  end_flags[`TJW_FLAG_MALFORMED_LENGTH] = 1'b1;
                end else if (length_seen && length_value != 32'd0) begin
                  phase = PH_BODY;
                  remaining = length_value;
                end else begin
                  ends = 1'b1;
                end
              end else if (is_lf) begin
                // Header line done
                if (kind == KIND_LENGTH) begin
                  if (number_state == NUM_DIGITS || number_state == NUM_AFTER) begin
                    if (length_seen && length_value != value) begin
                      length_bad = 1'b1;
                    end
                    length_seen  = 1'b1;
                    length_value = value;
                  end else begin
                    length_bad = 1'b1;
                  end
                end else if (kind == KIND_ENCODING) begin
                  encoding_seen = 1'b1;
                  encoding_chunked = match_index == 6'd7 && !mismatch;
                end else if (kind == KIND_TYPE) begin
                  form = match_index == 6'd33 && !mismatch;
                end
                line_length = 14'd0;
                only_cr = 1'b1;
                in_name = 1'b1;
                name_index = 5'd0;
                name_hit = trailer ? 3'b000 : 3'b111;
                kind = KIND_NONE;
              end else if (is_cr) begin
                if (in_name) begin
                  name_hit = 3'b000;
                end else if (value_started) begin
                  pending_cr = 1'b1;
                end
                if (!in_name && kind == KIND_LENGTH && number_state == NUM_DIGITS) begin
                  number_state = NUM_AFTER;
                end
              end else begin
                section = `TJW_SEC_HDR;
                only_cr = 1'b0;
                if (in_name) begin
                  if (byte_value == 8'h3a) begin
                    in_name = 1'b0;
                    if (name_hit[0] && name_index == 5'd14) begin
                      kind = KIND_LENGTH;
                    end else if (name_hit[1] && name_index == 5'd17) begin
                      kind = KIND_ENCODING;
                    end else if (name_hit[2] && name_index == 5'd12) begin
                      kind = KIND_TYPE;
                    end
                    number_state = NUM_EMPTY;
                    value = 32'd0;
                    match_index = 6'd0;
                    mismatch = 1'b0;
                    pending_cr = 1'b0;
                    value_started = 1'b0;
                    type_done = 1'b0;
                  end else begin
                    expected = NAME_LENGTH[8*(31-name_index)+:8];
                    if (name_index >= 5'd14 || lower != expected) begin
                      name_hit[0] = 1'b0;
                    end
                    expected = NAME_ENCODING[8*(31-name_index)+:8];
                    if (name_index >= 5'd17 || lower != expected) begin
                      name_hit[1] = 1'b0;
                    end
                    expected = NAME_TYPE[8*(31-name_index)+:8];
                    if (name_index >= 5'd12 || lower != expected) begin
                      name_hit[2] = 1'b0;
                    end
                    if (name_index != 5'd31) begin
                      name_index = name_index + 5'd1;
                    end
                  end
                end else if (kind == KIND_LENGTH) begin
                  decimal_next = {value, 3'd0} + {3'd0, value, 1'b0} + {32'd0, byte_value[3:0]};
                  if (is_blank) begin
                    if (number_state == NUM_DIGITS) begin
                      number_state = NUM_AFTER;
                    end
                  end else if (is_decimal && number_state == NUM_EMPTY) begin
                    number_state = NUM_DIGITS;
                    value = {28'd0, byte_value[3:0]};
                  end else if (is_decimal && number_state == NUM_DIGITS) begin
                    if (decimal_next[35:32] != 4'd0) begin
                      number_state = NUM_BAD;
                    end else begin
                      value = decimal_next[31:0];
                    end
                  end else begin
                    number_state = NUM_BAD;
                  end
                end else if (kind == KIND_ENCODING || (kind == KIND_TYPE && !type_done)) begin
                  if (!is_blank) begin
                    value_started = 1'b1;
                    if (kind == KIND_ENCODING && byte_value == 8'h2c) begin
                      match_index = 6'd0;
                      mismatch = 1'b0;
                      pending_cr = 1'b0;
                    end else if (kind == KIND_TYPE && byte_value == 8'h3b) begin
                      type_done = 1'b1;
                      if (pending_cr) begin
                        mismatch = 1'b1;
                      end
                    end else begin
                      if (kind == KIND_ENCODING) begin
                        expected = VALUE_CHUNKED[8*(63-match_index)+:8];
                        if (match_index >= 6'd7 || lower != expected || pending_cr) begin
                          mismatch = 1'b1;
                        end
                      end else begin
                        expected = VALUE_FORM[8*(63-match_index)+:8];
                        if (match_index >= 6'd33 || lower != expected || pending_cr) begin
                          mismatch = 1'b1;
                        end
                      end
                      if (match_index != 6'd63) begin
                        match_index = match_index + 6'd1;
                      end
                    end
                  end
                end
              end
            end

            PH_BODY: begin
              section = `TJW_SEC_BODY;
              plus = form;
              remaining = remaining - 32'd1;
              if (remaining == 32'd0) begin
                ends = 1'b1;
              end
            end

            PH_CHUNK_SIZE: begin
              section = `TJW_SEC_DROP;
              if (is_lf) begin
                if (number_state == NUM_EMPTY || number_state == NUM_BAD) begin
                  ends = 1'b1;
                  end_flags[`TJW_FLAG_MALFORMED_CHUNK] = 1'b1;
                end else if (remaining == 32'd0) begin
                  phase = PH_HEADER;
                  trailer = 1'b1;
                  line_length = 14'd0;
                  only_cr = 1'b1;
                  in_name = 1'b1;
                  name_index = 5'd0;
                  name_hit = 3'b000;
                  kind = KIND_NONE;
                end else begin
                  phase = PH_CHUNK_DATA;
                end
              end else if (number_state == NUM_EMPTY) begin
                if (is_hex) begin
                  number_state = NUM_DIGITS;
                  remaining = {28'd0, digit};
                end else begin
                  number_state = NUM_BAD;
                end
              end else if (number_state == NUM_DIGITS) begin
                if (is_hex) begin
                  if (remaining[31:28] != 4'd0) begin
                    number_state = NUM_BAD;
                  end else begin
                    remaining = {remaining[27:0], digit};
                  end
                end else if (is_blank || is_cr || byte_value == 8'h3b) begin
                  number_state = NUM_AFTER;
                end else begin
                  number_state = NUM_BAD;
                end
              end
            end

            PH_CHUNK_DATA: begin
              section = `TJW_SEC_BODY;
              plus = form;
              remaining = remaining - 32'd1;
              if (remaining == 32'd0) begin
                phase = PH_CHUNK_END;
              end
            end

            PH_CHUNK_END, PH_CHUNK_END_CR: begin
              section = `TJW_SEC_DROP;
              if (is_lf) begin
                phase = PH_CHUNK_SIZE;
                line_length = 14'd0;
                number_state = NUM_EMPTY;
                remaining = 32'd0;
              end else if (is_cr && phase == PH_CHUNK_END) begin
                phase = PH_CHUNK_END_CR;
              end else begin
                ends = 1'b1;
                end_before = 1'b1;
                end_flags[`TJW_FLAG_MALFORMED_CHUNK] = 1'b1;
                byte_kept = 1'b0;
                byte_discarded = 1'b1;
              end
            end

            default: begin
            end
          endcase

          // Request end, except the cut of a long line
          if (ends && (!end_before || end_flags[`TJW_FLAG_MALFORMED_CHUNK])) begin
            end_word = {end_flags | {no_dict, 8'd0}, image, reqnum};
            if (muted) begin
              ends = 1'b0;
            end
            in_request = 1'b0;
            muted = 1'b0;
            phase = PH_IDLE;
            reqnum = reqnum + 16'd1;
            discard = end_flags[`TJW_FLAG_MALFORMED_CHUNK] || end_flags[`TJW_FLAG_MALFORMED_LENGTH];
          end
        end

        // A fifth marker waits for the next cycle
        if (ends && mark_count == 3'd4) begin
          {`TJW_FR_STATE} = snapshot;
          stop = 1'b1;
          resume_pos = i[5:0];
        end else begin
          out_keep[i] = byte_kept;
          out_section[3*i+:3] = section;
          out_plus[i] = plus;
          out_image[i] = image;
          out_no_dict[i] = no_dict;
          if (ends) begin
            mark_valid[mark_count[1:0]] = 1'b1;
            mark[32*mark_count[1:0]+:32] = {end_word, end_before ? i[5:0] : i[5:0] + 6'd1};
            mark_count = mark_count + 3'd1;
          end
          discard_count = discard_count + {5'd0, byte_discarded};
          acquire_count = acquire_count + {2'd0, byte_started};
        end
      end
    end

    // Close or abort after the last byte
    if (!stop && (close || abort) && in_request && !muted) begin
      if (mark_count == 3'd4) begin
        stop = 1'b1;
        resume_pos = 6'd32;
      end else begin
        mark_valid[mark_count[1:0]] = 1'b1;
        mark[32*mark_count[1:0]+:32] = {
          9'd0 | (9'd1 << `TJW_FLAG_TRUNCATED) | ({8'd0, abort} << `TJW_FLAG_ABORTED) |
              {no_dict, 8'd0},
          image,
          reqnum,
          6'd32
        };
      end
    end
    if (!stop && (close || abort)) begin
      in_request = 1'b0;
      muted = 1'b0;
      phase = PH_IDLE;
    end

    state_out = {`TJW_FR_STATE};
  end

  `undef TJW_FR_STATE

endmodule
