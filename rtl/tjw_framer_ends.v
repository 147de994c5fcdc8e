// End records of ranks LAST_RANK down to FIRST_RANK. A record tells where
// the walk ends up at the end of the beat when it is in a given state in
// front of a given rank: the phase, the request ends on the way, the start of
// a request still open, and what the step needs to rebuild the rest. We fill
// them from the end of the beat backwards, one rank per row.

`include "tjw_defs.vh"
`include "tjw_framer.vh"

module tjw_framer_ends #(
    parameter FIRST_RANK = 0,
    parameter LAST_RANK  = 31
) (
    input wire [5:0] count,

    // Ranks
    input wire [ 31:0] lf,
    input wire [ 31:0] cr,
    input wire [ 31:0] space,
    input wire [ 31:0] question,
    input wire [ 31:0] x_line,
    input wire [ 31:0] type_line,
    input wire [ 31:0] host_colon,
    input wire [ 31:0] size_bad,
    input wire [ 31:0] size_zero,
    input wire [ 31:0] size_beyond,
    input wire [191:0] size_target,

    // Blank line after the one Content-Length or Transfer-Encoding line
    input wire [1:0] x_decision,
    input wire       x_beyond,
    input wire [5:0] x_target,

    // Ranks whose chunk-size and trailer records the step needs
    input wire [5:0] first_next,
    input wire [5:0] blank_next,

    // Records behind this row and the ones it fills in
    input  wire [14*`TJW_FR_REC_W-1:0] records_in,
    output reg  [14*`TJW_FR_REC_W-1:0] records_out,
    input  wire [33*`TJW_FR_REC_W-1:0] idle_in,
    output reg  [33*`TJW_FR_REC_W-1:0] idle_out,
    input  wire [33*`TJW_FR_REC_W-1:0] chunk_end_in,
    output reg  [33*`TJW_FR_REC_W-1:0] chunk_end_out,
    input  wire [ 3*`TJW_FR_REC_W-1:0] picks_in,
    output reg  [ 3*`TJW_FR_REC_W-1:0] picks_out
);

  localparam W = `TJW_FR_REC_W;

  // Record types: states in front of a rank
  localparam T_IDLE = 0;
  localparam T_METHOD = 1;
  localparam T_URI = 2;
  localparam T_QUERY = 3;
  localparam T_VERSION = 4;
  localparam T_HEAD_BLANK = 5;
  localparam T_HEAD_TEXT = 6;
  localparam T_X_BLANK = 7;
  localparam T_X_TEXT = 8;
  localparam T_TRAIL_BLANK = 9;
  localparam T_TRAIL_TEXT = 10;
  localparam T_SIZE = 11;
  localparam T_CHUNK_END = 12;
  localparam T_CHUNK_END_CR = 13;

  localparam [1:0] X_END = 2'd0;
  localparam [1:0] X_BAD = 2'd1;
  localparam [1:0] X_CHUNK = 2'd2;

  function [W-1:0] terminal;
    input integer kind;
    begin
      terminal = {W{1'b0}};
      case (kind)
        T_IDLE: terminal[`TJW_FR_R_PHASE] = `TJW_FR_IDLE;
        T_METHOD: terminal[`TJW_FR_R_PHASE] = `TJW_FR_METHOD;
        T_URI: terminal[`TJW_FR_R_PHASE] = `TJW_FR_URI;
        T_QUERY: terminal[`TJW_FR_R_PHASE] = `TJW_FR_QUERY;
        T_VERSION: terminal[`TJW_FR_R_PHASE] = `TJW_FR_VERSION;
        T_HEAD_BLANK, T_HEAD_TEXT: terminal[`TJW_FR_R_PHASE] = `TJW_FR_HEADER;
        T_X_BLANK, T_X_TEXT: begin
          terminal[`TJW_FR_R_PHASE] = `TJW_FR_HEADER;
          terminal[`TJW_FR_R_X] = 1'b1;
        end
        T_TRAIL_BLANK, T_TRAIL_TEXT: terminal[`TJW_FR_R_PHASE] = `TJW_FR_TRAILER;
        T_SIZE: terminal[`TJW_FR_R_PHASE] = `TJW_FR_SIZE;
        T_CHUNK_END: terminal[`TJW_FR_R_PHASE] = `TJW_FR_CHUNK_END;
        default: terminal[`TJW_FR_R_PHASE] = `TJW_FR_CHUNK_END_CR;
      endcase
    end
  endfunction

  function [W-1:0] ended;
    input [W-1:0] record;
    begin
      ended = record;
      ended[`TJW_FR_R_ENDS] = record[`TJW_FR_R_ENDS] + 6'd1;
    end
  endfunction

  function [W-1:0] started;
    input [W-1:0] record;
    input [5:0] rank;
    begin
      started = record;
      if (record[`TJW_FR_R_ENDS] == 6'd0) begin
        started[`TJW_FR_R_OPEN]  = 1'b1;
        started[`TJW_FR_R_START] = rank;
      end
    end
  endfunction

  function [W-1:0] typed;
    input [W-1:0] record;
    input is_type;
    begin
      typed = record;
      if (is_type && record[`TJW_FR_R_ENDS] == 6'd0) begin
        typed[`TJW_FR_R_TYPE] = 1'b1;
      end
    end
  endfunction

  // A Host line of the request still open at the end of the beat
  function [W-1:0] hosted;
    input [W-1:0] record;
    input is_host;
    begin
      hosted = record;
      if (is_host && record[`TJW_FR_R_ENDS] == 6'd0) begin
        hosted[`TJW_FR_R_HOST] = {|record[`TJW_FR_R_HOST], 1'b1};
      end
    end
  endfunction

  reg [W-1:0] next[0:13];
  reg [W-1:0] here[0:13];
  reg [W-1:0] idle[0:32];
  reg [W-1:0] chunk_end[0:32];
  reg [W-1:0] discard;
  reg [W-1:0] body;
  reg [W-1:0] data;
  reg [W-1:0] x_idle;
  reg [W-1:0] x_record;
  reg [5:0] target;
  integer rank, kind;

  always @* begin
    discard = {W{1'b0}};
    discard[`TJW_FR_R_PHASE] = `TJW_FR_DISCARD;
    body = {W{1'b0}};
    body[`TJW_FR_R_PHASE] = `TJW_FR_BODY;
    for (rank = 0; rank <= 32; rank = rank + 1) begin
      idle[rank] = idle_in[W*rank+:W];
      chunk_end[rank] = chunk_end_in[W*rank+:W];
    end
    for (kind = 0; kind < 14; kind = kind + 1) begin
      next[kind] = records_in[W*kind+:W];
      here[kind] = next[kind];
    end
    picks_out = picks_in;

    for (rank = LAST_RANK; rank >= FIRST_RANK; rank = rank - 1) begin
      if (rank >= count) begin
        for (kind = 0; kind < 14; kind = kind + 1) begin
          here[kind] = terminal(kind);
        end
      end else begin
        data = {W{1'b0}};
        data[`TJW_FR_R_PHASE] = `TJW_FR_DATA;
        data[`TJW_FR_R_REGION] = rank[4:0];
        target = size_target[6*rank+:6];
        x_idle = x_target[5] ? idle[32] : idle[{1'b0, x_target[4:0]}];
        case (x_decision)
          X_END:   x_record = ended(next[T_IDLE]);
          X_BAD:   x_record = ended(discard);
          X_CHUNK: x_record = next[T_SIZE];
          default: x_record = x_beyond ? body : ended(x_idle);
        endcase

        here[T_IDLE] = cr[rank] || lf[rank] ? next[T_IDLE] :
            started(space[rank] ? next[T_URI] : next[T_METHOD], rank[5:0]);
        here[T_METHOD] = lf[rank] ? next[T_HEAD_BLANK] : space[rank] ? next[T_URI] : next[T_METHOD];
        here[T_URI] = lf[rank] ? next[T_HEAD_BLANK] : space[rank] ? next[T_VERSION] :
            question[rank] ? next[T_QUERY] : next[T_URI];
        here[T_QUERY] = lf[rank] ? next[T_HEAD_BLANK] :
            space[rank] ? next[T_VERSION] : next[T_QUERY];
        here[T_VERSION] = lf[rank] ? next[T_HEAD_BLANK] : next[T_VERSION];
        here[T_HEAD_BLANK] = lf[rank] ? ended(next[T_IDLE]) :
            cr[rank] ? next[T_HEAD_BLANK] : next[T_HEAD_TEXT];
        here[T_HEAD_TEXT] = lf[rank] ?
            typed(x_line[rank] ? next[T_X_BLANK] : next[T_HEAD_BLANK], type_line[rank]) :
            hosted(next[T_HEAD_TEXT], host_colon[rank]);
        here[T_X_BLANK] = lf[rank] ? x_record : cr[rank] ? next[T_X_BLANK] : next[T_X_TEXT];
        here[T_X_TEXT] = lf[rank] ? typed(next[T_X_BLANK], type_line[rank]) :
            hosted(next[T_X_TEXT], host_colon[rank]);
        here[T_TRAIL_BLANK] = lf[rank] ? ended(next[T_IDLE]) :
            cr[rank] ? next[T_TRAIL_BLANK] : next[T_TRAIL_TEXT];
        here[T_TRAIL_TEXT] = lf[rank] ? next[T_TRAIL_BLANK] : next[T_TRAIL_TEXT];
        here[T_SIZE] = !lf[rank] ? next[T_SIZE] :
            size_bad[rank] ? ended(discard) : size_zero[rank] ? next[T_TRAIL_BLANK] :
            size_beyond[rank] ? data : target[5] ? chunk_end[32] : chunk_end[{1'b0, target[4:0]}];
        here[T_CHUNK_END] = lf[rank] ? next[T_SIZE] :
            cr[rank] ? next[T_CHUNK_END_CR] : ended(discard);
        here[T_CHUNK_END_CR] = lf[rank] ? next[T_SIZE] : ended(discard);
      end

      idle[rank] = here[T_IDLE];
      chunk_end[rank] = here[T_CHUNK_END];
      if ({26'd0, first_next} == rank) begin
        picks_out[0+:W] = here[T_SIZE];
        picks_out[W+:W] = here[T_TRAIL_BLANK];
      end
      if ({26'd0, blank_next} == rank) begin
        picks_out[2*W+:W] = here[T_SIZE];
      end
      for (kind = 0; kind < 14; kind = kind + 1) begin
        next[kind] = here[kind];
      end
    end

    for (kind = 0; kind < 14; kind = kind + 1) begin
      records_out[W*kind+:W] = here[kind];
    end
    for (rank = 0; rank <= 32; rank = rank + 1) begin
      idle_out[W*rank+:W] = idle[rank];
      chunk_end_out[W*rank+:W] = chunk_end[rank];
    end
  end

endmodule
