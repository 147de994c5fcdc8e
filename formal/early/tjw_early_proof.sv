// Early verdict proof harness: scoring and decision units at four flows, two lanes and a
// four-record FIFO

`include "tjw_defs.vh"

module tjw_early_proof (
    input wire clk,
    input wire rst_n,

    input wire                        group_valid,
    input wire [                 1:0] lane_valid,
    input wire [    2*`TJW_HIT_W-1:0] lane,
    input wire [                 1:0] mark_valid,
    input wire [ `TJW_LANE_POS_W-1:0] mark_pos0,
    input wire [ `TJW_LANE_POS_W-1:0] mark_pos1,
    input wire [                 1:0] mark_after,
    input wire [                 1:0] mark_check,
    input wire [                 1:0] mark_image,
    input wire [2*`TJW_MK_FLAG_W-1:0] mark_flags,
    input wire                        start,
    input wire [                 1:0] flow,
    input wire                        init,
    input wire                        switch,
    input wire [ `TJW_LANE_POS_W-1:0] switch_pos,
    input wire [                 1:0] switch_flow,
    input wire                        switch_init,

    input wire                 cb_wr_valid,
    input wire                 cb_wr_image,
    input wire [          3:0] cb_wr_vector,
    input wire [`TJW_CB_W-1:0] cb_wr_data,

    input wire [`TJW_SCORES_W-1:0] thresh,
    input wire [ `TJW_EARLY_W-1:0] early,
    input wire                     tready,

    input wire [1:0] watch,
    input wire       pick,
    input wire       pick_slot
);

  localparam FLOW_ID_WIDTH = 2;
  localparam FLOWS = 1 << FLOW_ID_WIDTH;
  localparam LANES = 2;
  localparam DEPTH = 4;
  localparam SR_W = `TJW_SR_W(FLOW_ID_WIDTH);
  localparam MK_W = `TJW_MK_W;
  localparam POS_W = `TJW_LANE_POS_W;

  // Records leave the scoring unit this many cycles after their group, and
  // a group's segment starts reach the accumulate one cycle earlier
  localparam DELAY = 4;
  localparam ACCUMULATE = 3;

  // Reset in the first cycle
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Lane scheduler state: the open segment, its flow and whether it has had
  // its check, the flows whose open request has had a check, the segment
  // start spacing, credits
  reg segment_open_reg;
  reg [1:0] segment_flow_reg;
  reg segment_checked_reg;
  reg [FLOWS-1:0] check_open_reg;
  reg [FLOWS-1:0] flow_known_reg;
  reg start_recent_reg;
  reg [1:0] start_history_reg;
  reg [1:0] backlog_reg;
  reg left_known_reg;
  reg [1:0] left_flow_reg;
  reg [2:0] credits_reg;
  wire [1:0] credit_return;

  // The picked request of the watched flow. Its markers carry bit 0 of the
  // request number set, and every other marker has it clear. As the flow and
  // the pick are free, what we prove of it holds for every request.
  localparam WAITING = 2'd0;
  localparam OPEN = 2'd1;
  localparam ENDED = 2'd2;

  reg [1:0] watch_reg;
  reg [1:0] picked_reg;

  // Markers in order. The segment of marker 1 is the segment of marker 0
  // unless it alone lies behind the switch.
  wire [1:0] valid = mark_valid & {2{group_valid}};
  wire [1:0] first_flow = start ? flow : segment_flow_reg;
  wire first_checked = !start && segment_checked_reg;
  wire [1:0] marker_flow0 = mark_after[0] ? switch_flow : first_flow;
  wire [1:0] marker_flow1 = mark_after[1] ? switch_flow : first_flow;
  wire same_segment = mark_after[0] == mark_after[1];

  wire checked0 = !mark_after[0] && first_checked;
  wire checked1 = same_segment ? (checked0 || valid[0] && mark_check[0]) :
      (!mark_after[1] && first_checked);

  wire first_marker0 = !check_open_reg[marker_flow0];
  wire [FLOWS-1:0] check_open0 = valid[0] ?
      (check_open_reg & ~(1 << marker_flow0)) | ({FLOWS{mark_check[0]}} & (1 << marker_flow0)) :
      check_open_reg;
  wire first_marker1 = !check_open0[marker_flow1];
  wire [FLOWS-1:0] check_open1 = valid[1] ?
      (check_open0 & ~(1 << marker_flow1)) | ({FLOWS{mark_check[1]}} & (1 << marker_flow1)) :
      check_open0;

  wire pick0 = pick && !pick_slot && picked_reg == WAITING && valid[0] &&
      marker_flow0 == watch_reg && first_marker0;
  wire mine0 = pick0 || valid[0] && picked_reg == OPEN && marker_flow0 == watch_reg;
  wire [1:0] picked0 = mine0 ? (mark_check[0] ? OPEN : ENDED) : picked_reg;
  wire pick1 = pick && pick_slot && picked0 == WAITING && valid[1] &&
      marker_flow1 == watch_reg && first_marker1;
  wire mine1 = pick1 || valid[1] && picked0 == OPEN && marker_flow1 == watch_reg;
  wire [1:0] picked1 = mine1 ? (mark_check[1] ? OPEN : ENDED) : picked0;

  // Open requests of the flows before the switch, for a switch with init
  wire [FLOWS-1:0] check_open_before_switch = valid[1] && !mark_after[1] ? check_open1 :
      (valid[0] && !mark_after[0] ? check_open0 : check_open_reg);

  function [MK_W-1:0] marker;
    input [POS_W-1:0] position;
    input after;
    input check;
    input image;
    input [`TJW_MK_FLAG_W-1:0] flags;
    input mine;
    reg [MK_W-1:0] word;
    begin
      word = {MK_W{1'b0}};
      word[POS_W-1:0] = position;
      word[`TJW_MK_AFTER_SWITCH] = after;
      word[`TJW_MK_REQNUM] = {15'd0, mine};
      word[`TJW_MK_IMAGE] = image;
      word[`TJW_MK_FLAGS] = flags;
      word[`TJW_MK_CHECK] = check;
      marker = word;
    end
  endfunction

  wire [2*MK_W-1:0] mark = {
    marker(
        mark_pos1,
        mark_after[1],
        mark_check[1],
        mark_image[1],
        mark_flags[`TJW_MK_FLAG_W+:`TJW_MK_FLAG_W],
        mine1
    ),
    marker(
        mark_pos0, mark_after[0], mark_check[0], mark_image[0], mark_flags[0+:`TJW_MK_FLAG_W], mine0
    )
  };

  wire segment_start = group_valid && (start || switch);
  wire [1:0] entered_flow = start ? flow : switch_flow;
  wire [1:0] marker_count = {1'b0, valid[0]} + {1'b0, valid[1]};

  // Lane group rules
  always @(*) begin
    if (started) begin
      if (!rst_n) begin
        assume (!group_valid);
      end
      if (group_valid) begin
        assume (segment_open_reg || start);
        assume (start || flow == segment_flow_reg);
        assume (!(start && switch));
        assume (lane_valid != 2'b10);
        assume (mark_valid != 2'b10);
        assume (switch_pos <= LANES);
        assume ({1'b0, marker_count} <= credits_reg);

        // Markers sorted, inside their segments
        if (mark_valid[0]) begin
          assume (mark_pos0 <= LANES);
          assume (!mark_after[0] || switch && mark_pos0 >= switch_pos);
          assume (mark_after[0] || !switch || mark_pos0 <= switch_pos);
        end
        if (mark_valid[1]) begin
          assume (mark_pos1 <= LANES);
          assume (mark_pos0 <= mark_pos1 && mark_after[0] <= mark_after[1]);
          assume (!mark_after[1] || switch && mark_pos1 >= switch_pos);
          assume (mark_after[1] || !switch || mark_pos1 <= switch_pos);
        end

        // A check is the last marker of its segment
        assume (!(valid[0] && checked0));
        assume (!(valid[1] && checked1));

        // A flow's first segment after reset opens it, so the slice is never
        // read before it was written. An open starts no request over one
        // that has had a check.
        assume (!(start && !flow_known_reg[flow] && !init));
        assume (!(switch && !flow_known_reg[switch_flow] && !switch_init));
        assume (!(start && init && check_open_reg[flow]));
        assume (!(switch && switch_init && check_open_before_switch[switch_flow]));
      end
      // Segment start spacing: no start to the flow that a start in the
      // cycle before left, and none while the store count is at two
      if (segment_start) begin
        assume (!(start_recent_reg && left_known_reg && entered_flow == left_flow_reg));
        assume (backlog_reg <= 2'd1);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      segment_open_reg    <= 1'b0;
      segment_flow_reg    <= 2'd0;
      segment_checked_reg <= 1'b0;
      check_open_reg      <= {FLOWS{1'b0}};
      flow_known_reg      <= {FLOWS{1'b0}};
      start_recent_reg    <= 1'b0;
      start_history_reg   <= 2'b00;
      backlog_reg         <= 2'd0;
      left_known_reg      <= 1'b0;
      credits_reg         <= DEPTH;
      watch_reg           <= watch;
      picked_reg          <= WAITING;
    end else begin
      start_recent_reg <= segment_start;
      start_history_reg <= {start_history_reg[0], start_recent_reg};
      backlog_reg <= backlog_reg + {1'b0, start_history_reg[1]} -
          {1'b0, backlog_reg != 2'd0 && !segment_start};
      if (segment_start) begin
        left_known_reg <= segment_open_reg;
        left_flow_reg  <= segment_flow_reg;
      end
      credits_reg <= credits_reg - {1'b0, marker_count} + {1'b0, credit_return};
      if (group_valid) begin
        segment_open_reg <= 1'b1;
        segment_flow_reg <= switch ? switch_flow : first_flow;
        segment_checked_reg <= valid[1] ? checked1 || mark_check[1] && (!switch || mark_after[1]) :
            valid[0] ? checked0 || mark_check[0] && (!switch || mark_after[0]) :
            !switch && first_checked;
        check_open_reg <= check_open1;
        flow_known_reg <= flow_known_reg | (start ? 1 << flow : 0) | (switch ? 1 << switch_flow : 0);
        picked_reg <= picked1;
      end
    end
  end

  // Units under proof
  wire [1:0] sr_valid;
  wire [SR_W-1:0] sr0;
  wire [SR_W-1:0] sr1;
  wire tvalid;
  wire [`TJW_VERDICT_W-1:0] tdata;

  tjw_score #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .LANES        (LANES)
  ) u_score (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_hit_valid      (group_valid),
      .s_hit_lane_valid (lane_valid),
      .s_hit_lane       (lane),
      .s_hit_mark_valid (mark_valid),
      .s_hit_mark       (mark),
      .s_hit_start      (start),
      .s_hit_flow       (flow),
      .s_hit_ctx        ({1'b0, flow}),
      .s_hit_init       (init),
      .s_hit_conn       (init),
      .s_hit_switch     (switch),
      .s_hit_switch_pos (switch_pos),
      .s_hit_switch_flow(switch_flow),
      .s_hit_switch_ctx ({1'b0, switch_flow}),
      .s_hit_switch_init(switch_init),
      .s_hit_switch_conn(switch_init),
      .cb_wr_valid      (cb_wr_valid),
      .cb_wr_image      (cb_wr_image),
      .cb_wr_vector     (cb_wr_vector),
      .cb_wr_data       (cb_wr_data),
      .cfg_thresh       (thresh),
      .cfg_early        (early),
      .m_sr_valid       (sr_valid),
      .m_sr0            (sr0),
      .m_sr1            (sr1)
  );

  tjw_decision #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .FIFO_DEPTH   (DEPTH)
  ) u_decision (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_sr_valid           (sr_valid),
      .s_sr0                (sr0),
      .s_sr1                (sr1),
      .m_axis_verdict_tvalid(tvalid),
      .m_axis_verdict_tready(tready),
      .m_axis_verdict_tdata (tdata),
      .credit_return        (credit_return),
      .img_release          (),
      .img_release_image    (),
      .ev_verdict           (),
      .ev_verdict_class     (),
      .ev_verdict_attack    (),
      .ev_verdict_flags     (),
      .ev_early_ended       ()
  );

  // The harness runs every flow on its own context
  wire [FLOW_ID_WIDTH-1:0] store_flow = u_score.store_ctx_reg[FLOW_ID_WIDTH-1:0];
  wire [FLOW_ID_WIDTH-1:0] work_flow = u_score.work_ctx_reg[FLOW_ID_WIDTH-1:0];

  // Score record fields
  wire [1:0] record_flow  [0:1];
  wire [1:0] record_mine;
  wire [1:0] record_skip;
  wire [1:0] record_end;
  wire [1:0] record_early;

  assign record_flow[0] = sr0[`TJW_SR_FLOW(FLOW_ID_WIDTH)];
  assign record_flow[1] = sr1[`TJW_SR_FLOW(FLOW_ID_WIDTH)];
  assign record_mine = {sr1[FLOW_ID_WIDTH], sr0[FLOW_ID_WIDTH]};
  assign record_skip = {sr1[`TJW_SR_SKIP(FLOW_ID_WIDTH)], sr0[`TJW_SR_SKIP(FLOW_ID_WIDTH)]};
  assign record_end = {sr1[`TJW_SR_END(FLOW_ID_WIDTH)], sr0[`TJW_SR_END(FLOW_ID_WIDTH)]};
  wire [`TJW_FLAG_W-1:0] record_flags0 = sr0[`TJW_SR_FLAGS(FLOW_ID_WIDTH)];
  wire [`TJW_FLAG_W-1:0] record_flags1 = sr1[`TJW_SR_FLAGS(FLOW_ID_WIDTH)];

  assign record_early = {record_flags1[`TJW_FLAG_EARLY], record_flags0[`TJW_FLAG_EARLY]};

  // Groups as they reach the accumulate and the records
  reg [1:0] mark_valid_delay[0:DELAY-1];
  reg [1:0] mark_check_delay[0:DELAY-1];
  reg [1:0] mine_delay[0:DELAY-1];
  reg [1:0] after_delay[0:DELAY-1];
  reg [DELAY-1:0] open_switch_delay;
  reg [1:0] open_flow_delay[0:DELAY-1];
  reg [ACCUMULATE-1:0] start_delay;
  reg [ACCUMULATE-1:0] switch_delay;
  reg [ACCUMULATE-1:0] init_delay;
  reg [ACCUMULATE-1:0] switch_init_delay;
  reg [1:0] flow_delay[0:ACCUMULATE-1];
  reg [1:0] switch_flow_delay[0:ACCUMULATE-1];

  wire merge = switch && !switch_init && !start && switch_flow == flow;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < DELAY; stage++) begin
        mark_valid_delay[stage] <= 2'b00;
      end
      start_delay <= {ACCUMULATE{1'b0}};
      switch_delay <= {ACCUMULATE{1'b0}};
      open_switch_delay <= {DELAY{1'b0}};
    end else begin
      mark_valid_delay[0] <= valid;
      for (int stage = 1; stage < DELAY; stage++) begin
        mark_valid_delay[stage] <= mark_valid_delay[stage-1];
      end
      open_switch_delay <= {open_switch_delay[DELAY-2:0], group_valid && switch && switch_init};
      start_delay <= {start_delay[ACCUMULATE-2:0], group_valid && start};
      switch_delay <= {switch_delay[ACCUMULATE-2:0], group_valid && switch && !merge};
    end
    mark_check_delay[0] <= mark_check;
    mine_delay[0] <= {mine1, mine0};
    after_delay[0] <= mark_after;
    open_flow_delay[0] <= switch_flow;
    for (int stage = 1; stage < DELAY; stage++) begin
      mark_check_delay[stage] <= mark_check_delay[stage-1];
      mine_delay[stage] <= mine_delay[stage-1];
      after_delay[stage] <= after_delay[stage-1];
      open_flow_delay[stage] <= open_flow_delay[stage-1];
    end
    init_delay <= {init_delay[ACCUMULATE-2:0], init};
    switch_init_delay <= {switch_init_delay[ACCUMULATE-2:0], switch_init};
    flow_delay[0] <= flow;
    switch_flow_delay[0] <= switch_flow;
    for (int stage = 1; stage < ACCUMULATE; stage++) begin
      flow_delay[stage] <= flow_delay[stage-1];
      switch_flow_delay[stage] <= switch_flow_delay[stage-1];
    end
  end

  // Reference EARLY_SENT per flow, from the records: set by an early
  // verdict, cleared by a request end and by an open. A start with init opens
  // its flow ahead of all the group's records, and a switch with init ahead of
  // the first record behind it.
  reg [FLOWS-1:0] sent_reg;
  reg [FLOWS-1:0] sent_before[0:1];
  reg [FLOWS-1:0] sent_now;
  reg [FLOWS-1:0] sent_next;

  wire open_switch = open_switch_delay[DELAY-1];
  wire [1:0] open_flow = open_flow_delay[DELAY-1];
  wire [1:0] open_before = {
    open_switch && after_delay[DELAY-1][1] && !(sr_valid[0] && after_delay[DELAY-1][0]),
    open_switch && after_delay[DELAY-1][0]
  };
  wire open_after = open_switch && !(sr_valid[0] && after_delay[DELAY-1][0]) &&
      !(sr_valid[1] && after_delay[DELAY-1][1]);

  always @(*) begin
    sent_now = sent_reg;
    for (int slot = 0; slot < 2; slot++) begin
      if (sr_valid[slot] && open_before[slot]) begin
        sent_now[open_flow] = 1'b0;
      end
      sent_before[slot] = sent_now;
      if (sr_valid[slot]) begin
        if (record_end[slot]) begin
          sent_now[record_flow[slot]] = 1'b0;
        end else if (!record_skip[slot]) begin
          sent_now[record_flow[slot]] = 1'b1;
        end
      end
    end
    if (open_after) begin
      sent_now[open_flow] = 1'b0;
    end
    sent_next = sent_now;
    if (start_delay[ACCUMULATE-1] && init_delay[ACCUMULATE-1]) begin
      sent_next[flow_delay[ACCUMULATE-1]] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_reg <= {FLOWS{1'b0}};
    end else begin
      sent_reg <= sent_next;
    end
  end

  // The picked request's records: one that sends a verdict, one end
  reg seen_reg;
  reg verdict_in_reg;
  reg verdict_early_reg;
  reg end_in_reg;
  reg verdict_in;
  reg verdict_early;
  reg end_in;
  reg [1:0] verdict_slot;

  always @(*) begin
    verdict_in = verdict_in_reg;
    verdict_early = verdict_early_reg;
    end_in = end_in_reg;
    verdict_slot = 2'd2;
    for (int slot = 0; slot < 2; slot++) begin
      if (sr_valid[slot] && record_mine[slot]) begin
        if (!record_skip[slot]) begin
          verdict_in = 1'b1;
          verdict_early = !record_end[slot];
          verdict_slot = slot;
        end
        if (record_end[slot]) begin
          end_in = 1'b1;
        end
      end
    end
  end

  // Verdicts held in the decision unit, and those ahead of the picked
  // request's verdict. Verdicts leave in the order their records came, so
  // those of one flow leave in request order.
  wire fire = tvalid && tready;
  wire [1:0] verdict_flow = tdata[1:0];
  wire verdict_mine = tdata[16];
  wire verdict_flag_early = tdata[64+`TJW_FLAG_EARLY];
  wire verdict_in0 = sr_valid[0] && !record_skip[0];
  wire verdict_in1 = sr_valid[1] && !record_skip[1];

  reg [3:0] held_reg;
  reg [3:0] ahead_reg;
  reg verdict_out_reg;
  wire [3:0] ahead_at_entry = held_reg - {3'd0, fire} + {3'd0, verdict_slot == 2'd1 && verdict_in0};

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg          <= 1'b0;
      verdict_in_reg    <= 1'b0;
      verdict_early_reg <= 1'b0;
      end_in_reg        <= 1'b0;
      verdict_out_reg   <= 1'b0;
      held_reg          <= 4'd0;
      ahead_reg         <= 4'd0;
    end else begin
      seen_reg <= seen_reg || |(sr_valid & record_mine);
      verdict_in_reg <= verdict_in;
      verdict_early_reg <= verdict_early;
      end_in_reg <= end_in;
      held_reg <= held_reg + {3'd0, verdict_in0} + {3'd0, verdict_in1} - {3'd0, fire};
      if (verdict_slot != 2'd2) begin
        ahead_reg <= ahead_at_entry;
      end else if (fire && verdict_in_reg && !verdict_out_reg && ahead_reg != 4'd0) begin
        ahead_reg <= ahead_reg - 4'd1;
      end
      if (fire && verdict_mine) begin
        verdict_out_reg <= 1'b1;
      end
    end
  end

  // Flows whose state has gone into the slice
  localparam SLICE_W = `TJW_SCORES_W + `TJW_TOKEN_COUNT_W + 3;

  reg [FLOWS-1:0] stored_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stored_reg <= {FLOWS{1'b0}};
    end else if (u_score.store_valid_reg) begin
      stored_reg <= stored_reg | (1 << store_flow);
    end
  end

  // Each flow's last stored EARLY_SENT, and for the lookup whose result
  // stage 3 takes in this cycle, whether its flow's newest state had left the
  // working registers and the last stored bit, with a store of that cycle
  reg [FLOWS-1:0] stored_early_reg;
  reg read_stored_reg;
  reg read_newest_reg;
  reg read_early_reg;

  wire [1:0] read_flow = start_delay[ACCUMULATE-2] ? flow_delay[ACCUMULATE-2] :
      switch_flow_delay[ACCUMULATE-2];
  wire read_store = u_score.store_valid_reg && store_flow == read_flow;
  wire slice_read = start_delay[ACCUMULATE-1] && !init_delay[ACCUMULATE-1] &&
      u_score.first_ctx3_reg || switch_delay[ACCUMULATE-1] && !switch_init_delay[ACCUMULATE-1];

  always @(posedge clk) begin
    if (u_score.store_valid_reg) begin
      stored_early_reg[store_flow] <= u_score.store_early;
    end
    read_stored_reg <= stored_reg[read_flow] || read_store;
    read_newest_reg <= !(u_score.active_reg && work_flow == read_flow);
    read_early_reg  <= read_store ? u_score.store_early : stored_early_reg[read_flow];
  end

  // Stores waiting in each slice's write buffer as if both banks were one:
  // a store comes in, and one leaves in a cycle without a lookup
  reg [1:0] slice_waiting_reg;
  reg [1:0] number_waiting_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slice_waiting_reg  <= 2'd0;
      number_waiting_reg <= 2'd0;
    end else begin
      slice_waiting_reg <= slice_waiting_reg + {1'b0, u_score.store_valid_reg} -
          {1'b0, slice_waiting_reg != 2'd0 && !u_score.lookup1_reg};
      number_waiting_reg <= number_waiting_reg + {1'b0, u_score.store_valid_reg} -
          {1'b0, number_waiting_reg != 2'd0 && !u_score.number_lookup1_reg};
    end
  end

  // Invariants that make the unbounded proof inductive. The scoring unit's
  // stages hold the markers of the delay lines, the decision unit holds the
  // verdicts that the records sent, oldest first in its output register, its
  // skid register and its FIFO from the read pointer, and every credit is
  // with the scheduler, a marker on its way, a FIFO entry or the return.
  localparam TAG_W = MK_W - 6;
  localparam TAG_CHECK = `TJW_MK_CHECK - 6;
  localparam QUEUE = DEPTH + 2;

  wire [1:0] stage_valid[0:2];
  wire [2*TAG_W-1:0] stage_mark[0:2];

  assign stage_valid[0] = u_score.mark_valid1_reg;
  assign stage_valid[1] = u_score.mark_valid2_reg;
  assign stage_valid[2] = u_score.mark_valid3_reg;
  assign stage_mark[0]  = u_score.mark1_reg;
  assign stage_mark[1]  = u_score.mark2_reg;
  assign stage_mark[2]  = u_score.mark3_reg;

  wire [2:0] fifo_count = u_decision.write_ptr_reg - u_decision.read_ptr_reg;
  wire out_valid = u_decision.u_output.out_valid_reg;
  wire skid_valid = u_decision.u_output.skid_valid_reg;
  wire [1:0] buffered = {1'b0, out_valid} + {1'b0, skid_valid};

  reg [3:0] in_flight;
  reg [3:0] mine_count;
  reg [3:0] mine_position;
  reg mine_entry_ok;
  reg [1:0] queue_flow;
  reg queue_mine;
  reg queue_early;
  reg [SR_W-1:0] queue_record;
  reg [`TJW_VERDICT_W-1:0] queue_verdict;
  reg [1:0] queue_index;
  reg [2:0] mine_ends;
  reg mine_after_end;
  reg mine_on_way;

  always @(*) begin
    in_flight = 4'd0;
    for (int stage = 0; stage < DELAY; stage++) begin
      in_flight = in_flight + {3'd0, mark_valid_delay[stage][0]} + {3'd0, mark_valid_delay[stage][1]};
    end

    mine_count = 4'd0;
    mine_position = 4'd0;
    mine_entry_ok = 1'b1;
    for (int position = 0; position < QUEUE; position++) begin
      queue_verdict = position == 0 ? u_decision.u_output.out_data_reg :
          u_decision.u_output.skid_data_reg;
      queue_index = u_decision.read_ptr_reg[1:0] + 2'(position) - buffered;
      queue_record = u_decision.fifo_reg[0+:SR_W];
      for (int entry = 1; entry < DEPTH; entry++) begin
        if (queue_index == 2'(entry)) begin
          queue_record = u_decision.fifo_reg[entry*SR_W+:SR_W];
        end
      end
      if (position < buffered) begin
        queue_flow  = queue_verdict[1:0];
        queue_mine  = queue_verdict[16];
        queue_early = queue_verdict[64+`TJW_FLAG_EARLY];
      end else begin
        queue_flow  = queue_record[1:0];
        queue_mine  = queue_record[FLOW_ID_WIDTH];
        queue_early = queue_record[`TJW_SR_FLAGS(FLOW_ID_WIDTH)] >> `TJW_FLAG_EARLY;
      end
      if (position < held_reg && queue_mine) begin
        mine_count = mine_count + 4'd1;
        mine_position = 4'(position);
        mine_entry_ok = mine_entry_ok && queue_flow == watch_reg && queue_early == verdict_early_reg;
      end
    end

    // The picked request's ends on their way, and any of its markers behind one
    mine_ends = 3'd0;
    mine_after_end = 1'b0;
    mine_on_way = 1'b0;
    for (int stage = DELAY - 1; stage >= 0; stage--) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (mark_valid_delay[stage][slot] && mine_delay[stage][slot]) begin
          mine_after_end = mine_after_end || mine_ends != 3'd0 || end_in_reg;
          mine_on_way = 1'b1;
          if (!mark_check_delay[stage][slot]) begin
            mine_ends = mine_ends + 3'd1;
          end
        end
      end
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      for (int stage = 0; stage < ACCUMULATE; stage++) begin
        assert (stage_valid[stage] == mark_valid_delay[stage]);
        for (int slot = 0; slot < 2; slot++) begin
          if (mark_valid_delay[stage][slot]) begin
            assert (stage_mark[stage][slot*TAG_W] == mine_delay[stage][slot]);
            assert (stage_mark[stage][slot*TAG_W+TAG_CHECK] == mark_check_delay[stage][slot]);
          end
        end
      end

      assert (!skid_valid || out_valid);
      assert (fifo_count <= DEPTH);
      assert (held_reg == {1'b0, fifo_count} + {2'd0, buffered});
      assert ({1'b0, credits_reg} + {2'd0, u_decision.credit_reg} + in_flight + {1'b0, fifo_count} == DEPTH);

      if (verdict_in_reg && !verdict_out_reg) begin
        assert (mine_count == 4'd1 && mine_position == ahead_reg && mine_entry_ok);
      end else begin
        assert (mine_count == 4'd0);
      end

      assert ((picked_reg == ENDED) == (end_in_reg || mine_ends != 3'd0));
      assert (mine_ends <= 3'd1 && !mine_after_end);
      if (picked_reg == WAITING) begin
        assert (!seen_reg && !verdict_in_reg && !mine_on_way);
      end
      if (!seen_reg) begin
        assert (!verdict_in_reg && !end_in_reg && !verdict_out_reg);
      end
      if (verdict_out_reg) begin
        assert (verdict_in_reg);
      end
    end
  end

  // Properties
  always @(*) begin
    if (started && rst_n) begin
      // One record per marker, in its slot, after the fixed delay
      assert (sr_valid == mark_valid_delay[DELAY-1]);
      for (int slot = 0; slot < 2; slot++) begin
        if (sr_valid[slot]) begin
          assert (record_mine[slot] == mine_delay[DELAY-1][slot]);
          assert (record_end[slot] == !mark_check_delay[DELAY-1][slot]);
          if (record_early[slot]) begin
            assert (!record_end[slot] && !record_skip[slot]);
          end
          if (!record_end[slot]) begin
            assert (record_skip[slot] == !record_early[slot]);
          end
        end
      end

      // Every flow: a record sends a verdict only while its request has had
      // none, and an end is skipped only after an early verdict
      for (int slot = 0; slot < 2; slot++) begin
        if (sr_valid[slot] && !record_skip[slot]) begin
          assert (!sent_before[slot][record_flow[slot]]);
        end
        if (sr_valid[slot] && record_skip[slot] && record_end[slot]) begin
          assert (sent_before[slot][record_flow[slot]]);
        end
      end

      // The picked request: at most one record sends a verdict, its end
      // comes once and last, and a skipped end follows an early verdict
      if (sr_valid[0] && record_mine[0]) begin
        assert (!end_in_reg);
        if (!record_skip[0]) begin
          assert (!verdict_in_reg);
        end
        if (record_end[0] && record_skip[0]) begin
          assert (verdict_in_reg && verdict_early_reg);
        end
      end
      if (sr_valid[1] && record_mine[1]) begin
        assert (!end_in_reg && !(sr_valid[0] && record_mine[0] && record_end[0]));
        if (!record_skip[1]) begin
          assert (!verdict_in_reg && !(sr_valid[0] && record_mine[0] && !record_skip[0]));
        end
        if (record_end[1] && record_skip[1]) begin
          assert (verdict_in_reg && verdict_early_reg ||
                  sr_valid[0] && record_mine[0] && !record_skip[0] && !record_end[0]);
        end
      end
      if (end_in_reg) begin
        assert (verdict_in_reg);
      end

      // Verdicts leave in the order their records came, and the picked
      // request's exactly once
      if (fire) begin
        assert (held_reg != 4'd0);
      end
      assert (held_reg <= DEPTH + 2);
      if (fire && verdict_mine) begin
        assert (verdict_flow == watch_reg);
        assert (verdict_in_reg && !verdict_out_reg && ahead_reg == 4'd0);
        assert (verdict_flag_early == verdict_early_reg);
      end
      if (fire && !verdict_mine && verdict_in_reg && !verdict_out_reg) begin
        assert (ahead_reg != 4'd0);
      end

      // EARLY_SENT at a segment start is what the flow's last segment left,
      // with the records judged in this cycle
      if (start_delay[ACCUMULATE-1] && !init_delay[ACCUMULATE-1]) begin
        assert (u_score.first_early == sent_now[flow_delay[ACCUMULATE-1]]);
      end
      if (switch_delay[ACCUMULATE-1] && !switch_init_delay[ACCUMULATE-1]) begin
        assert (u_score.second_early == sent_now[switch_flow_delay[ACCUMULATE-1]]);
      end
      assert (credits_reg <= DEPTH);

      // EARLY_SENT of every flow matches the records at all times: in the
      // working registers, in a store on its way and, with the slice stand-in,
      // in the slice
      if (u_score.active_reg) begin
        assert (u_score.work_early == sent_now[work_flow]);
      end
      // A store behind a segment of the same flow leaves stale state, which
      // the store at that segment's end overwrites before any lookup
      if (u_score.store_valid_reg &&
          !(u_score.active_reg && work_flow == store_flow)) begin
        assert (u_score.store_early == sent_now[store_flow]);
      end
      // and in the judge stage, where record 1 also sees a fire of record 0
      if (sr_valid[0]) begin
        assert (u_score.early_reg[0] == sent_before[0][record_flow[0]]);
      end
      if (sr_valid[1]) begin
        assert (u_score.sent1 == sent_before[1][record_flow[1]]);
      end

      // A segment start that reads the slice finds its flow's newest
      // EARLY_SENT there, never the older store of a back-to-back segment
      if (slice_read) begin
        assert (read_newest_reg);
        if (read_stored_reg) begin
          assert (u_score.ctx_early == read_early_reg);
        end
      end

      // The picked request has had its early verdict exactly when its flow
      // has, from its first record to its end
      if (seen_reg && !end_in_reg) begin
        assert (sent_reg[watch_reg] == verdict_in_reg);
      end
`ifdef IDEAL_SLICE
      for (int index = 0; index < FLOWS; index++) begin
        if (stored_reg[index] && !(u_score.active_reg && work_flow == index) &&
            !(u_score.store_valid_reg && store_flow == index)) begin
          assert (u_score.u_slice.stored_reg[index][SLICE_W-1] == sent_now[index]);
        end
      end
`endif

      // Slice traffic for which the slice never holds a lookup up, so that
      // the stand-in holds: at most one store waiting at a lookup. Only the
      // real slices of the bounded run can drop their ready.
      if (u_score.lookup1_reg) begin
        assert (slice_waiting_reg <= 2'd1);
        assert (u_score.lookup_ready);
      end
      if (u_score.number_lookup1_reg) begin
        assert (number_waiting_reg <= 2'd1);
        assert (u_score.number_lookup_ready);
      end
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (started && rst_n) begin
      // The picked request's early verdict leaves and its end is skipped
      cover (verdict_out_reg && end_in_reg && verdict_early_reg);

      // A check fires in the cycle its segment's state goes into the slice
      cover (u_score.store_valid_reg && |(u_score.store_pending_reg & u_score.fire));

      // A segment starts from the slice with EARLY_SENT set, at a start and
      // behind a switch
      cover (start_delay[ACCUMULATE-1] && u_score.first_ctx3_reg && u_score.ctx_early);
      cover (switch_delay[ACCUMULATE-1] && !switch_init_delay[ACCUMULATE-1] &&
             u_score.second_early);

      // Segment starts back to back, a start behind two others with one store
      // counted, and lookups that find a store waiting in a real slice
      cover (segment_start && start_recent_reg);
      cover (segment_start && backlog_reg == 2'd1 && start_recent_reg && start_history_reg[0]);
`ifndef IDEAL_SLICE
      cover (u_score.lookup1_reg && u_score.u_slice.entry0_valid_reg);
      cover (u_score.number_lookup1_reg && u_score.u_number_slice.entry0_valid_reg);
`endif

      // A check and its request's end in one group, the end behind a switch
      cover (sr_valid == 2'b11 && record_mine == 2'b11 && record_skip == 2'b11 &&
             record_end == 2'b10 && verdict_early_reg);
    end
  end

endmodule
