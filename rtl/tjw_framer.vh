// Framer state layout and table widths
`ifndef TJW_FRAMER_VH
`define TJW_FRAMER_VH

// Phases of the state step
`define TJW_FR_IDLE 4'd0
`define TJW_FR_METHOD 4'd1
`define TJW_FR_URI 4'd2
`define TJW_FR_QUERY 4'd3
`define TJW_FR_VERSION 4'd4
`define TJW_FR_HEADER 4'd5
`define TJW_FR_TRAILER 4'd6
`define TJW_FR_BODY 4'd7
`define TJW_FR_SIZE 4'd8
`define TJW_FR_DATA 4'd9
`define TJW_FR_CHUNK_END 4'd10
`define TJW_FR_CHUNK_END_CR 4'd11
`define TJW_FR_DISCARD 4'd12

// Interpreted header kinds and number states, as in the walk
`define TJW_FR_KIND_NONE 2'd0
`define TJW_FR_KIND_LENGTH 2'd1
`define TJW_FR_KIND_ENCODING 2'd2
`define TJW_FR_KIND_TYPE 2'd3
`define TJW_FR_NUM_EMPTY 2'd0
`define TJW_FR_NUM_DIGITS 2'd1
`define TJW_FR_NUM_AFTER 2'd2
`define TJW_FR_NUM_BAD 2'd3

// Flow state of the step. Decimal values are held as ten BCD digits. The
// Host field lines of the open request are counted to two, as a seen bit and
// a duplicate bit.
`define TJW_FR_STATE_W 192
`define TJW_FR_S_PHASE 191:188
`define TJW_FR_S_MUTED 187
`define TJW_FR_S_IMAGE 186
`define TJW_FR_S_NO_DICT 185
`define TJW_FR_S_REQNUM 184:169
`define TJW_FR_S_LINE 168:155
`define TJW_FR_S_LEN_SEEN 154
`define TJW_FR_S_LEN_BAD 153
`define TJW_FR_S_LEN_VALUE 152:113
`define TJW_FR_S_ENC_SEEN 112
`define TJW_FR_S_ENC_CHUNKED 111
`define TJW_FR_S_FORM 110
`define TJW_FR_S_REMAINING 109:78
`define TJW_FR_S_LAZY 77
`define TJW_FR_S_LAZY_SUB 76:71
`define TJW_FR_S_HOST 70:69
`define TJW_FR_S_HOST_DUPLICATE 70
`define TJW_FR_S_PARTIAL 68:0

// Partial line, a header line or a chunk-size line. Name hit bits are
// Content-Length, Transfer-Encoding, Content-Type and Host.
`define TJW_FR_PARTIAL_W 69
`define TJW_FR_P_ONLY_CR 68
`define TJW_FR_P_IN_NAME 67
`define TJW_FR_P_NAME_INDEX 66:62
`define TJW_FR_P_NAME_HIT 61:58
`define TJW_FR_P_HOST_HIT 61
`define TJW_FR_P_KIND 57:56
`define TJW_FR_P_NUMBER 55:54
`define TJW_FR_P_VALUE 53:14
`define TJW_FR_P_DIGITS 13:10
`define TJW_FR_P_MATCH 9:4
`define TJW_FR_P_MISMATCH 3
`define TJW_FR_P_PENDING_CR 2
`define TJW_FR_P_STARTED 1
`define TJW_FR_P_TYPE_DONE 0

// Host lines of the open request, bit 0 for one and bit 1 for two or more
`define TJW_FR_HOST_W 2

// End record: where the walk from some place in the beat ends up
`define TJW_FR_REC_W 26
`define TJW_FR_R_HOST 25:24
`define TJW_FR_R_PHASE 23:20
`define TJW_FR_R_ENDS 19:14
`define TJW_FR_R_OPEN 13
`define TJW_FR_R_START 12:7
`define TJW_FR_R_X 6
`define TJW_FR_R_TYPE 5
`define TJW_FR_R_REGION 4:0

// Tables of tjw_framer_scan, in packed order
`define TJW_FR_SCAN_W 283
`define TJW_FR_SCAN_FIELDS has_colon, colon, name_empty, name_cr, name_count, name_length, \
    name_encoding, name_type, name_host, all_cr, any_cr, lead_all, lead_rest_blank, lead_count, lead_bcd, \
    lead_digits, all_blank, first_digit, first_all, first_rest_blank, first_bcd, first_digits, \
    has_comma, comma_match, comma_mismatch, comma_pending, te_letters, te_cr_before, te_cr_after, \
    te_cr_between, te_match, has_semi, ct_letters, ct_cr_before, ct_cr_after, ct_cr_between, \
    ct_cr_past_semi, ct_match, hex_all, hex_term, hex_count, hex_value, hex_digits

// Value states after a colon: Content-Length, Transfer-Encoding, Content-Type
`define TJW_FR_VALUES_W 65

// Tables handed to the step with each beat
`define TJW_FR_TAB_W 3594
`define TJW_FR_WORK_FIELDS count, has_first, first, first_blank, has_last, last, first_tables, \
    first_fresh, last_header, last_size, has_x, x_encoding, x_good, x_value, x_chunked, \
    has_blank2, blank2, x_in_block, type_in_block, host_block, x_rem, size_rem, idle, chunk_end, starts, picks

// Walk state: host count, kind, muted, last body rank, form, image, no_dict,
// first line
`define TJW_FR_WALK_W 18

// Rank tables handed to the walk
`define TJW_FR_RANKS_W 527
`define TJW_FR_RANKS_FIELDS count, lf, cr, space, question, x_line, host_value, host_colon, \
    size_bad, size_zero, size_beyond, size_target, x_decision, x_beyond, x_target

// Decisions of the step for the head of the beat
`define TJW_FR_HEAD_W 33
`define TJW_FR_HEAD_FIELDS a_decision, a_beyond, a_target, c_decision, c_beyond, c_target, \
    cut_valid, cut_rank, host_all, host_colon_valid, host_colon_at

`endif
