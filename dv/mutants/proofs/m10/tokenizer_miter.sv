// The tokenizer with the fault against the original on the same inputs

`include "tjw_defs.vh"

module tokenizer_miter #(
    parameter FLOW_ID_WIDTH = 2
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire                                  s_norm_valid,
    input wire [               `TJW_DATA_W-1:0] s_norm_data,
    input wire [           `TJW_BEAT_BYTES-1:0] s_norm_keep,
    input wire [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] s_norm_section,
    input wire [           `TJW_BEAT_BYTES-1:0] s_norm_image,
    input wire [           `TJW_BEAT_BYTES-1:0] s_norm_no_dict,
    input wire [              `TJW_MARKERS-1:0] s_norm_mark_valid,
    input wire [    `TJW_MARKERS*`TJW_MK_W-1:0] s_norm_mark,
    input wire [             FLOW_ID_WIDTH-1:0] s_norm_flow,
    input wire                                  s_norm_first,
    input wire                                  s_norm_last,
    input wire                                  s_norm_init,
    input wire                                  s_norm_close,
    input wire [              `TJW_VHOST_W-1:0] s_norm_vhost,
    input wire                                  s_norm_bound,
    input wire [        `TJW_DELIM_TABLE_W-1:0] cfg_delim,
    input wire [               `TJW_MASK_W-1:0] cfg_section_mask,
    input wire [          `TJW_TOKEN_LEN_W-1:0] cfg_min_len,
    input wire [       2*`TJW_BIGRAM_OPT_W-1:0] cfg_bigram,
    input wire                                  m_tok_ready
);

  // Markers with one payload bit
  localparam MK_W = `TJW_MK_W;
  localparam [MK_W-1:0] KEPT = {
    {(MK_W - `TJW_MK_CHECK - 1) {1'b0}},
    1'b1,
    {(`TJW_MK_CHECK - `TJW_POS_W - 1) {1'b0}},
    1'b1,
    {`TJW_POS_W{1'b1}}
  };

  wire [`TJW_MARKERS*MK_W-1:0] mark_in;

  assign mark_in = s_norm_mark & {`TJW_MARKERS{KEPT}};

  wire [                          1:0] ready;
  wire [                          1:0] valid;
  wire [                          1:0] slow;
  wire [                          1:0] slice_wait;
  wire [              `TJW_DATA_W-1:0] data       [0:1];
  wire [          `TJW_BEAT_BYTES-1:0] keep       [0:1];
  wire [          `TJW_BEAT_BYTES-1:0] member     [0:1];
  wire [          `TJW_BEAT_BYTES-1:0] start      [0:1];
  wire [          `TJW_TOKEN_ENDS-1:0] end_valid  [0:1];
  wire [`TJW_TOKEN_ENDS*`TJW_TE_W-1:0] token_end  [0:1];
  wire [             `TJW_MARKERS-1:0] mark_valid [0:1];
  wire [   `TJW_MARKERS*`TJW_MK_W-1:0] mark       [0:1];
  wire [            FLOW_ID_WIDTH-1:0] flow       [0:1];
  wire [                          3:0] flags      [0:1];
  wire [             `TJW_VHOST_W-1:0] vhost      [0:1];
  wire [                          1:0] bound;

  gold_tokenizer #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH)
  ) u_gold (
      .*,
      .s_norm_mark     (mark_in),
      .s_norm_ready    (ready[0]),
      .m_tok_valid     (valid[0]),
      .m_tok_data      (data[0]),
      .m_tok_keep      (keep[0]),
      .m_tok_member    (member[0]),
      .m_tok_start     (start[0]),
      .m_tok_end_valid (end_valid[0]),
      .m_tok_end       (token_end[0]),
      .m_tok_mark_valid(mark_valid[0]),
      .m_tok_mark      (mark[0]),
      .m_tok_flow      (flow[0]),
      .m_tok_first     (flags[0][3]),
      .m_tok_last      (flags[0][2]),
      .m_tok_init      (flags[0][1]),
      .m_tok_close     (flags[0][0]),
      .m_tok_vhost     (vhost[0]),
      .m_tok_bound     (bound[0]),
      .ev_slow         (slow[0]),
      .ev_slice_wait   (slice_wait[0])
  );

  gate_tokenizer #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH)
  ) u_gate (
      .*,
      .s_norm_mark     (mark_in),
      .s_norm_ready    (ready[1]),
      .m_tok_valid     (valid[1]),
      .m_tok_data      (data[1]),
      .m_tok_keep      (keep[1]),
      .m_tok_member    (member[1]),
      .m_tok_start     (start[1]),
      .m_tok_end_valid (end_valid[1]),
      .m_tok_end       (token_end[1]),
      .m_tok_mark_valid(mark_valid[1]),
      .m_tok_mark      (mark[1]),
      .m_tok_flow      (flow[1]),
      .m_tok_first     (flags[1][3]),
      .m_tok_last      (flags[1][2]),
      .m_tok_init      (flags[1][1]),
      .m_tok_close     (flags[1][0]),
      .m_tok_vhost     (vhost[1]),
      .m_tok_bound     (bound[1]),
      .ev_slow         (slow[1]),
      .ev_slice_wait   (slice_wait[1])
  );

  // Reset in the first cycle, then anything
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  always @(*) begin
    if (started) begin
      assert (ready[0] == ready[1]);
      assert (valid[0] == valid[1]);
      assert (slow[0] == slow[1]);
      assert (slice_wait[0] == slice_wait[1]);
      if (valid[0]) begin
        assert (data[0] == data[1]);
        assert (keep[0] == keep[1]);
        assert (member[0] == member[1]);
        assert (start[0] == start[1]);
        assert (end_valid[0] == end_valid[1]);
        assert (token_end[0] == token_end[1]);
        assert (mark_valid[0] == mark_valid[1]);
        assert (mark[0] == mark[1]);
        assert (flow[0] == flow[1]);
        assert (flags[0] == flags[1]);
        assert (vhost[0] == vhost[1]);
        assert (bound[0] == bound[1]);
      end
    end
  end

endmodule
