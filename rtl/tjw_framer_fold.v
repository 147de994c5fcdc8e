// Fold of a partial line over a stretch of bytes without a line feed, from
// the tables of tjw_framer_scan. The state is read both as a header line and
// as a chunk-size line; the caller keeps the one its phase needs. Values
// after a colon inside the stretch come from fresh_values, the folds of a
// second table over the bytes behind that colon.

`include "tjw_defs.vh"
`include "tjw_framer.vh"

module tjw_framer_fold (
    input  wire [   `TJW_FR_SCAN_W-1:0] tables,
    input  wire [`TJW_FR_PARTIAL_W-1:0] partial_in,
    input  wire [ `TJW_FR_VALUES_W-1:0] fresh_values,
    output reg  [`TJW_FR_PARTIAL_W-1:0] header_out,
    output reg  [`TJW_FR_PARTIAL_W-1:0] size_out,
    output wire [ `TJW_FR_VALUES_W-1:0] values_out,

    // As if a line feed followed
    output reg [ 1:0] kind,
    output reg        length_good,
    output reg [39:0] length_value,
    output reg        chunked,
    output reg        form,
    output reg        size_bad,
    output reg        size_zero,
    output reg [31:0] size_value
);

  localparam [1:0] KIND_NONE = `TJW_FR_KIND_NONE;
  localparam [1:0] KIND_LENGTH = `TJW_FR_KIND_LENGTH;
  localparam [1:0] KIND_ENCODING = `TJW_FR_KIND_ENCODING;
  localparam [1:0] KIND_TYPE = `TJW_FR_KIND_TYPE;
  localparam [1:0] NUM_EMPTY = `TJW_FR_NUM_EMPTY;
  localparam [1:0] NUM_DIGITS = `TJW_FR_NUM_DIGITS;
  localparam [1:0] NUM_AFTER = `TJW_FR_NUM_AFTER;
  localparam [1:0] NUM_BAD = `TJW_FR_NUM_BAD;
  localparam [39:0] LENGTH_MAX = 40'h4294967295;

  // The colon position is for the callers that shift past it
  /* verilator lint_off UNUSEDSIGNAL */
  wire        has_colon;
  wire [ 5:0] colon;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        name_empty;
  wire        name_cr;
  wire [ 5:0] name_count;
  wire [14:0] name_length;
  wire [17:0] name_encoding;
  wire [12:0] name_type;
  wire [ 4:0] name_host;
  wire        all_cr;
  wire        any_cr;
  wire        lead_all;
  wire        lead_rest_blank;
  wire [ 5:0] lead_count;
  wire [39:0] lead_bcd;
  wire [ 3:0] lead_digits;
  wire        all_blank;
  wire        first_digit;
  wire        first_all;
  wire        first_rest_blank;
  wire [39:0] first_bcd;
  wire [ 3:0] first_digits;
  wire        has_comma;
  wire [ 5:0] comma_match;
  wire        comma_mismatch;
  wire        comma_pending;
  wire [ 5:0] te_letters;
  wire        te_cr_before;
  wire        te_cr_after;
  wire        te_cr_between;
  wire [ 7:0] te_match;
  wire        has_semi;
  wire [ 5:0] ct_letters;
  wire        ct_cr_before;
  wire        ct_cr_after;
  wire        ct_cr_between;
  wire        ct_cr_past_semi;
  wire [33:0] ct_match;
  wire        hex_all;
  wire        hex_term;
  wire [ 5:0] hex_count;
  wire [31:0] hex_value;
  wire [ 3:0] hex_digits;

  assign {`TJW_FR_SCAN_FIELDS} = tables;

  wire        only_cr = partial_in[`TJW_FR_P_ONLY_CR];
  wire        in_name = partial_in[`TJW_FR_P_IN_NAME];
  wire [ 4:0] name_index = partial_in[`TJW_FR_P_NAME_INDEX];
  wire [ 3:0] name_hit = partial_in[`TJW_FR_P_NAME_HIT];
  wire [ 1:0] kind_in = partial_in[`TJW_FR_P_KIND];
  wire [ 1:0] number = partial_in[`TJW_FR_P_NUMBER];
  wire [39:0] value = partial_in[`TJW_FR_P_VALUE];
  wire [ 3:0] digits = partial_in[`TJW_FR_P_DIGITS];
  wire [ 5:0] match = partial_in[`TJW_FR_P_MATCH];
  wire        mismatch = partial_in[`TJW_FR_P_MISMATCH];
  wire        pending = partial_in[`TJW_FR_P_PENDING_CR];
  wire        started = partial_in[`TJW_FR_P_STARTED];
  wire        type_done = partial_in[`TJW_FR_P_TYPE_DONE];

  // Content-Length
  reg  [ 1:0] cl_number;
  reg  [39:0] cl_value;
  reg  [ 3:0] cl_digits;
  reg  [ 4:0] sum_digits;

  always @* begin
    cl_number  = number;
    cl_value   = value;
    cl_digits  = digits;
    sum_digits = {1'b0, digits} + (lead_count > 6'd15 ? 5'd15 : {1'b0, lead_count[3:0]});
    case (number)
      NUM_EMPTY: begin
        if (!all_blank) begin
          if (first_digit && first_rest_blank) begin
            cl_number = first_all ? NUM_DIGITS : NUM_AFTER;
            cl_value  = first_bcd;
            cl_digits = first_digits;
          end else begin
            cl_number = NUM_BAD;
          end
        end
      end
      NUM_DIGITS: begin
        cl_number = !lead_rest_blank ? NUM_BAD : lead_all ? NUM_DIGITS : NUM_AFTER;
        cl_value  = lead_count >= 6'd10 ? lead_bcd : (value << (4 * lead_count)) | lead_bcd;
        cl_digits = digits == 4'd0 ? lead_digits : sum_digits > 5'd15 ? 4'd15 : sum_digits[3:0];
      end
      NUM_AFTER: begin
        if (!all_blank) begin
          cl_number = NUM_BAD;
        end
      end
      default: begin
      end
    endcase
    if ((cl_number == NUM_DIGITS || cl_number == NUM_AFTER) &&
        (cl_digits > 4'd10 || (cl_digits == 4'd10 && cl_value > LENGTH_MAX))) begin
      cl_number = NUM_BAD;
    end
  end

  // Transfer-Encoding
  reg [5:0] te_match_out;
  reg       te_mismatch;
  reg       te_pending;
  reg       te_started;
  reg [6:0] te_sum;

  always @* begin
    te_sum = {1'b0, match} + {1'b0, te_letters};
    if (has_comma) begin
      te_match_out = comma_match;
      te_mismatch  = comma_mismatch;
      te_pending   = comma_pending;
      te_started   = 1'b1;
    end else begin
      te_pending   = pending || (started && te_cr_before);
      te_match_out = match;
      te_mismatch  = mismatch;
      te_started   = started;
      if (te_letters != 6'd0) begin
        te_mismatch = mismatch || te_pending || te_cr_between ||
            !(match <= 6'd7 && te_match[match[2:0]]);
        te_pending = te_pending || te_cr_after;
        te_started = 1'b1;
        te_match_out = te_sum > 7'd63 ? 6'd63 : te_sum[5:0];
      end
    end
  end

  // Content-Type
  reg [5:0] ct_match_out;
  reg       ct_mismatch;
  reg       ct_pending;
  reg       ct_started;
  reg       ct_done;
  reg [6:0] ct_sum;

  always @* begin
    ct_sum = {1'b0, match} + {1'b0, ct_letters};
    ct_match_out = match;
    ct_mismatch = mismatch;
    ct_started = started;
    ct_done = type_done;
    if (type_done) begin
      ct_pending = pending || (started && any_cr);
    end else begin
      ct_pending = pending || (started && ct_cr_before);
      if (ct_letters != 6'd0) begin
        ct_mismatch = mismatch || ct_pending || ct_cr_between ||
            !(match <= 6'd33 && ct_match[match]);
        ct_pending = ct_pending || ct_cr_after;
        ct_started = 1'b1;
        ct_match_out = ct_sum > 7'd63 ? 6'd63 : ct_sum[5:0];
      end
      if (has_semi) begin
        ct_mismatch = ct_mismatch || ct_pending;
        ct_pending = ct_pending || ct_cr_past_semi;
        ct_started = 1'b1;
        ct_done = 1'b1;
      end
    end
  end

  assign values_out = {
    cl_number,
    cl_value,
    cl_digits,
    te_match_out,
    te_mismatch,
    te_pending,
    te_started,
    ct_match_out,
    ct_mismatch,
    ct_pending,
    ct_started,
    ct_done
  };

  wire [ 1:0] fresh_cl_number;
  wire [39:0] fresh_cl_value;
  wire [ 3:0] fresh_cl_digits;
  wire [ 5:0] fresh_te_match;
  wire        fresh_te_mismatch;
  wire        fresh_te_pending;
  wire        fresh_te_started;
  wire [ 5:0] fresh_ct_match;
  wire        fresh_ct_mismatch;
  wire        fresh_ct_pending;
  wire        fresh_ct_started;
  wire        fresh_ct_done;

  assign {fresh_cl_number, fresh_cl_value, fresh_cl_digits, fresh_te_match, fresh_te_mismatch,
          fresh_te_pending, fresh_te_started, fresh_ct_match, fresh_ct_mismatch, fresh_ct_pending,
          fresh_ct_started, fresh_ct_done} = fresh_values;

  // Header line
  reg [3:0] hit;
  reg [5:0] index_sum;
  reg [4:0] index_out;

  always @* begin
    header_out = partial_in;
    header_out[`TJW_FR_P_ONLY_CR] = only_cr && all_cr;
    hit[0] = name_hit[0] && !name_cr && (name_index <= 5'd14 ? name_length[name_index[3:0]] : name_empty);
    hit[1] = name_hit[1] && !name_cr && (name_index <= 5'd17 ? name_encoding[name_index] : name_empty);
    hit[2] = name_hit[2] && !name_cr && (name_index <= 5'd12 ? name_type[name_index[3:0]] : name_empty);
    hit[3] = name_hit[3] && !name_cr && (name_index <= 5'd4 ? name_host[name_index[2:0]] : name_empty);
    index_sum = {1'b0, name_index} + name_count;
    index_out = index_sum > 6'd31 ? 5'd31 : index_sum[4:0];
    if (in_name) begin
      header_out[`TJW_FR_P_NAME_INDEX] = index_out;
      header_out[`TJW_FR_P_NAME_HIT]   = hit;
      if (has_colon) begin
        header_out[`TJW_FR_P_IN_NAME] = 1'b0;
        header_out[`TJW_FR_P_KIND] = hit[0] && index_out == 5'd14 ? KIND_LENGTH :
            hit[1] && index_out == 5'd17 ? KIND_ENCODING :
            hit[2] && index_out == 5'd12 ? KIND_TYPE : KIND_NONE;
        header_out[`TJW_FR_P_NUMBER] = NUM_EMPTY;
        header_out[`TJW_FR_P_VALUE] = 40'd0;
        header_out[`TJW_FR_P_DIGITS] = 4'd0;
        header_out[`TJW_FR_P_MATCH] = 6'd0;
        header_out[`TJW_FR_P_MISMATCH] = 1'b0;
        header_out[`TJW_FR_P_PENDING_CR] = 1'b0;
        header_out[`TJW_FR_P_STARTED] = 1'b0;
        header_out[`TJW_FR_P_TYPE_DONE] = 1'b0;
        case (header_out[`TJW_FR_P_KIND])
          KIND_LENGTH: begin
            header_out[`TJW_FR_P_NUMBER] = fresh_cl_number;
            header_out[`TJW_FR_P_VALUE]  = fresh_cl_value;
            header_out[`TJW_FR_P_DIGITS] = fresh_cl_digits;
          end
          KIND_ENCODING: begin
            header_out[`TJW_FR_P_MATCH] = fresh_te_match;
            header_out[`TJW_FR_P_MISMATCH] = fresh_te_mismatch;
            header_out[`TJW_FR_P_PENDING_CR] = fresh_te_pending;
            header_out[`TJW_FR_P_STARTED] = fresh_te_started;
          end
          KIND_TYPE: begin
            header_out[`TJW_FR_P_MATCH] = fresh_ct_match;
            header_out[`TJW_FR_P_MISMATCH] = fresh_ct_mismatch;
            header_out[`TJW_FR_P_PENDING_CR] = fresh_ct_pending;
            header_out[`TJW_FR_P_STARTED] = fresh_ct_started;
            header_out[`TJW_FR_P_TYPE_DONE] = fresh_ct_done;
          end
          default: begin
          end
        endcase
      end
    end else begin
      case (kind_in)
        KIND_LENGTH: begin
          header_out[`TJW_FR_P_NUMBER] = cl_number;
          header_out[`TJW_FR_P_VALUE]  = cl_value;
          header_out[`TJW_FR_P_DIGITS] = cl_digits;
        end
        KIND_ENCODING: begin
          header_out[`TJW_FR_P_MATCH] = te_match_out;
          header_out[`TJW_FR_P_MISMATCH] = te_mismatch;
          header_out[`TJW_FR_P_PENDING_CR] = te_pending;
          header_out[`TJW_FR_P_STARTED] = te_started;
        end
        KIND_TYPE: begin
          header_out[`TJW_FR_P_MATCH] = ct_match_out;
          header_out[`TJW_FR_P_MISMATCH] = ct_mismatch;
          header_out[`TJW_FR_P_PENDING_CR] = ct_pending;
          header_out[`TJW_FR_P_STARTED] = ct_started;
          header_out[`TJW_FR_P_TYPE_DONE] = ct_done;
        end
        default: begin
        end
      endcase
    end
    kind = header_out[`TJW_FR_P_KIND];
    length_good = kind == KIND_LENGTH && (header_out[`TJW_FR_P_NUMBER] == NUM_DIGITS ||
        header_out[`TJW_FR_P_NUMBER] == NUM_AFTER);
    length_value = header_out[`TJW_FR_P_VALUE];
    chunked = header_out[`TJW_FR_P_MATCH] == 6'd7 && !header_out[`TJW_FR_P_MISMATCH];
    form = header_out[`TJW_FR_P_MATCH] == 6'd33 && !header_out[`TJW_FR_P_MISMATCH];
  end

  // Chunk-size line
  reg [ 4:0] size_sum;
  reg [ 1:0] size_number;
  reg [31:0] size_out_value;
  reg [ 3:0] size_digits;

  always @* begin
    size_sum = {1'b0, digits} + (hex_count > 6'd15 ? 5'd15 : {1'b0, hex_count[3:0]});
    size_number = number;
    size_out_value = value[31:0];
    size_digits = digits;
    case (number)
      NUM_EMPTY: begin
        if (hex_count == 6'd0) begin
          size_number = hex_all ? NUM_EMPTY : NUM_BAD;
        end else begin
          size_number = hex_all ? NUM_DIGITS : hex_term ? NUM_AFTER : NUM_BAD;
          size_out_value = hex_value;
          size_digits = hex_digits;
        end
      end
      NUM_DIGITS: begin
        size_number = hex_all ? NUM_DIGITS : hex_term ? NUM_AFTER : NUM_BAD;
        size_out_value = hex_count >= 6'd8 ? hex_value : (value[31:0] << (4 * hex_count)) | hex_value;
        size_digits = digits == 4'd0 ? hex_digits : size_sum > 5'd15 ? 4'd15 : size_sum[3:0];
      end
      default: begin
      end
    endcase
    if ((size_number == NUM_DIGITS || size_number == NUM_AFTER) && size_digits > 4'd8) begin
      size_number = NUM_BAD;
    end
    size_out = {`TJW_FR_PARTIAL_W{1'b0}};
    size_out[`TJW_FR_P_NUMBER] = size_number;
    size_out[`TJW_FR_P_VALUE] = {8'd0, size_out_value};
    size_out[`TJW_FR_P_DIGITS] = size_digits;
    size_bad = size_number == NUM_EMPTY || size_number == NUM_BAD;
    size_zero = size_out_value == 32'd0;
    size_value = size_out_value;
  end

endmodule
