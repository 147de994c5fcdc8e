// Tail bound, byte conservation and repacker stall checks on the normalizer's back half

`include "tjw_defs.vh"

module tjw_normalizer_back_checker #(
    parameter IN_LANES = 40
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       k_load,
    input logic [   `TJW_MARKERS-1:0] chunk_mark_valid,
    input logic [   `TJW_MARKERS-1:0] chunk_mark_end,
    input logic                       chunk_end_marked,
    input logic                       chunk_mark_zero,
    input logic                       k_move,
    input logic                       k_valid,
    input logic                       k_last,
    input logic [     `TJW_POS_W-1:0] k_count,
    input logic [                3:0] tail_length,
    input logic [                3:0] next_length,
    input logic [                3:0] state_length,
    input logic [     `TJW_POS_W-1:0] join_count,
    input logic [       IN_LANES-1:0] chunk_decode,
    input logic [     IN_LANES*4-1:0] chunk_length,
    input logic [                8:0] tail_decode,
    input logic [               35:0] tail_sequence_length,
    input logic                       repack_valid,
    input logic                       repack_take,
    input logic                       repack_room,
    input logic [     `TJW_POS_W-1:0] res_count,
    input logic                       res_ended,
    input logic                       overflow,
    input logic [                2:0] surplus,
    input logic                       ev_norm_stall,
    input logic                       m_norm_valid,
    input logic                       m_norm_ready,
    input logic [`TJW_BEAT_BYTES-1:0] m_norm_keep,
    input logic                       m_norm_last
);

  localparam TAIL = 9;
  localparam SEGMENTS = 16;

  // Bytes each decoded sequence removes: all but its first
  function automatic int removed(input logic [IN_LANES-1:0] decode,
                                 input logic [IN_LANES*4-1:0] length);
    removed = 0;
    for (int l = 0; l < IN_LANES; l++) begin
      if (decode[l]) removed += int'(length[l*4+:4]) - 1;
    end
  endfunction

  int chunk_removed_reg;

  always_ff @(posedge clk) begin
    if (k_load) chunk_removed_reg <= removed(chunk_decode, chunk_length);
  end

  int tail_removed;

  always_comb begin
    tail_removed = 0;
    for (int l = 0; l < TAIL; l++) begin
      if (tail_decode[l]) tail_removed += int'(tail_sequence_length[l*4+:4]) - 1;
    end
  end

  // Held tail
  a_tail_bound :
  assert property (@(posedge clk) disable iff (!rst_n) state_length <= TAIL);

  a_joined_tail_bound :
  assert property (@(posedge clk) disable iff (!rst_n) k_valid |-> tail_length <= TAIL);

  a_next_tail_bound :
  assert property (@(posedge clk) disable iff (!rst_n) k_move |-> next_length <= TAIL);

  // A held tail is one unfinished sequence, so only its first byte can start one
  a_one_tail_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) k_move |-> $onehot0(tail_decode));

  // A chunk whose markers are all checks ends no run: its end stays open and
  // its first lane still joins the held tail
  a_check_never_flushes :
  assert property (@(posedge clk) disable iff (!rst_n)
    k_load && chunk_mark_valid != '0 && chunk_mark_end == '0 |->
      !chunk_end_marked && !chunk_mark_zero);

  // Every joined byte leaves, stays held or is removed by a sequence
  int chunk_balance;

  always_comb begin
    chunk_balance = int'(k_count) + int'(tail_length) - int'(next_length) - chunk_removed_reg -
        tail_removed;
  end

  a_chunk_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      k_move |-> int'(join_count) == chunk_balance);

  // Per segment: what the match stage promises against what the repacker sends
  int promised_reg;
  int sent_reg;
  int queue_mem[SEGMENTS];
  int queue_head_reg;
  int queue_tail_reg;
  wire out_fire = m_norm_valid && m_norm_ready;
  int beat_bytes;

  always_comb beat_bytes = $countones(m_norm_keep);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      promised_reg   <= 0;
      sent_reg       <= 0;
      queue_head_reg <= 0;
      queue_tail_reg <= 0;
    end else begin
      if (k_move) begin
        if (k_last) begin
          queue_mem[queue_tail_reg%SEGMENTS] <= promised_reg + chunk_balance;
          queue_tail_reg <= queue_tail_reg + 1;
          promised_reg <= 0;
        end else begin
          promised_reg <= promised_reg + chunk_balance;
        end
      end
      if (out_fire) begin
        if (m_norm_last) begin
          queue_head_reg <= queue_head_reg + 1;
          sent_reg <= 0;
        end else begin
          sent_reg <= sent_reg + beat_bytes;
        end
      end
    end
  end

  a_segment_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && m_norm_last |->
      queue_head_reg != queue_tail_reg &&
      sent_reg + beat_bytes == queue_mem[queue_head_reg%SEGMENTS]);

  a_segments_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) queue_tail_reg - queue_head_reg < SEGMENTS);

  // Repacker
  a_residual_under_beat :
  assert property (@(posedge clk) disable iff (!rst_n) res_count < `TJW_BEAT_BYTES);

  // An ended residual waits only for its third beat or for room in the FIFO
  a_ended_residual_cause :
  assert property (@(posedge clk) disable iff (!rst_n) res_ended |-> overflow || $past(
      !repack_room
  ));

  // A stall is the third beat of an ended pool, or a full FIFO that still
  // holds beats made beyond their chunks
  a_stall_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_norm_stall |-> repack_valid && !repack_take &&
      ((overflow && res_ended && res_count != 0) || (!repack_room && surplus != 0)));

  a_third_beat_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) overflow && repack_room |=> !overflow);

endmodule

bind tjw_normalizer_back tjw_normalizer_back_checker #(
    .IN_LANES(IN_LANES)
) u_back_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .k_load              (k_load),
    .chunk_mark_valid    (s_chunk_mark_valid),
    .chunk_mark_end      (in_mark_end),
    .chunk_end_marked    (in_end_marked),
    .chunk_mark_zero     (in_mark_zero),
    .k_move              (k_move),
    .k_valid             (k_valid_reg),
    .k_last              (k_last_reg),
    .k_count             (k_count_reg),
    .tail_length         (tail_length),
    .next_length         (state_next[75:72]),
    .state_length        (state_reg[75:72]),
    .join_count          (join_count),
    .chunk_decode        (in_decode),
    .chunk_length        (in_length),
    .tail_decode         (tail_decode),
    .tail_sequence_length(tail_length_out),
    .repack_valid        (u_repack.s_valid),
    .repack_take         (u_repack.s_ready),
    .repack_room         (u_repack.room),
    .res_count           (u_repack.res_count_reg),
    .res_ended           (u_repack.res_ended_reg),
    .overflow            (u_repack.overflow_reg),
    .surplus             (u_repack.surplus_reg),
    .ev_norm_stall       (ev_norm_stall),
    .m_norm_valid        (m_norm_valid),
    .m_norm_ready        (m_norm_ready),
    .m_norm_keep         (m_norm_keep),
    .m_norm_last         (m_norm_last)
);
