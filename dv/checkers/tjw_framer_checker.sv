// Assertions on the framer's byte beats

`include "tjw_defs.vh"
`include "tjw_framer.vh"

module tjw_framer_checker #(
    parameter FLOW_ID_WIDTH = 12
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire                                  s_seg_valid,
    input wire                                  s_seg_ready,
    input wire                                  cfg_vhost_enable,
    input wire                                  m_byte_valid,
    input wire                                  m_byte_ready,
    input wire [               `TJW_DATA_W-1:0] m_byte_data,
    input wire [           `TJW_BEAT_BYTES-1:0] m_byte_keep,
    input wire [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] m_byte_section,
    input wire [           `TJW_BEAT_BYTES-1:0] m_byte_plus,
    input wire [           `TJW_BEAT_BYTES-1:0] m_byte_image,
    input wire [           `TJW_BEAT_BYTES-1:0] m_byte_no_dict,
    input wire [              `TJW_MARKERS-1:0] m_byte_mark_valid,
    input wire [    `TJW_MARKERS*`TJW_MK_W-1:0] m_byte_mark,
    input wire [             FLOW_ID_WIDTH-1:0] m_byte_flow,
    input wire                                  m_byte_first,
    input wire                                  m_byte_last,
    input wire                                  m_byte_init,
    input wire                                  m_byte_close,
    input wire [              `TJW_VHOST_W-1:0] m_byte_vhost,
    input wire                                  m_byte_bound,

    // State step against the byte walk
    input wire                       step_done,
    input wire [`TJW_FR_STATE_W-1:0] step_state,
    input wire [                5:0] step_starts,
    input wire                       step_active,
    input wire                       walk_done,
    input wire [ `TJW_FR_WALK_W-1:0] walk_state,
    input wire [`TJW_BEAT_BYTES-1:0] walk_ends,
    input wire [               15:0] walk_reqnum,
    input wire                       walk_close,
    input wire [`TJW_BEAT_BYTES-1:0] walk_starts,

    // Host sections and HOST_DUPLICATE of the walked beat
    input wire [`TJW_BEAT_BYTES*`TJW_SEC_W-1:0] walk_section,
    input wire [            `TJW_BEAT_BYTES+1:0] walk_duplicate
);

  wire out_fire = m_byte_valid && m_byte_ready;

  // Segment tracking on the output
  reg  segment_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      segment_open_reg <= 1'b0;
    end else if (out_fire) begin
      segment_open_reg <= !m_byte_last;
    end
  end

  // Reset and handshake
  property p_ready_low_in_reset;
    @(posedge clk) !rst_n |-> !s_seg_ready;
  endproperty
  a_ready_low_in_reset :
  assert property (p_ready_low_in_reset);

  property p_valid_low_in_reset;
    @(posedge clk) !rst_n |-> !m_byte_valid;
  endproperty
  a_valid_low_in_reset :
  assert property (p_valid_low_in_reset);

  property p_output_held;
    @(posedge clk) disable iff (!rst_n) m_byte_valid && !m_byte_ready |=> m_byte_valid && $stable(
        {
          m_byte_data,
          m_byte_keep,
          m_byte_section,
          m_byte_plus,
          m_byte_image,
          m_byte_no_dict,
          m_byte_mark_valid,
          m_byte_mark,
          m_byte_flow,
          m_byte_first,
          m_byte_last,
          m_byte_init,
          m_byte_close,
          m_byte_vhost,
          m_byte_bound
        }
    );
  endproperty
  a_output_held :
  assert property (p_output_held);

  // One first and one last per segment
  property p_first_opens;
    @(posedge clk) disable iff (!rst_n) m_byte_valid && m_byte_first |-> !segment_open_reg;
  endproperty
  a_first_opens :
  assert property (p_first_opens);

  property p_inside_segment;
    @(posedge clk) disable iff (!rst_n) m_byte_valid && !m_byte_first |-> segment_open_reg;
  endproperty
  a_inside_segment :
  assert property (p_inside_segment);

  property p_init_on_first;
    @(posedge clk) disable iff (!rst_n) m_byte_valid && m_byte_init |-> m_byte_first;
  endproperty
  a_init_on_first :
  assert property (p_init_on_first);

  property p_close_on_last;
    @(posedge clk) disable iff (!rst_n) m_byte_valid && m_byte_close |-> m_byte_last;
  endproperty
  a_close_on_last :
  assert property (p_close_on_last);

  // Markers dense, sorted and within the beat
  genvar slot;
  generate
    for (slot = 0; slot < `TJW_MARKERS; slot = slot + 1) begin : g_mark
      wire [`TJW_POS_W-1:0] position = m_byte_mark[slot*`TJW_MK_W+:`TJW_POS_W];

      property p_within_beat;
        @(posedge clk) disable iff (!rst_n)
        m_byte_valid && m_byte_mark_valid[slot] |-> position <= `TJW_BEAT_BYTES;
      endproperty
      a_within_beat :
      assert property (p_within_beat);

      if (slot > 0) begin : g_order
        wire [`TJW_POS_W-1:0] previous = m_byte_mark[(slot-1)*`TJW_MK_W+:`TJW_POS_W];

        property p_dense;
          @(posedge clk) disable iff (!rst_n)
          m_byte_valid && m_byte_mark_valid[slot] |-> m_byte_mark_valid[slot-1];
        endproperty
        a_dense :
        assert property (p_dense);

        property p_sorted;
          @(posedge clk) disable iff (!rst_n)
          m_byte_valid && m_byte_mark_valid[slot] |-> previous <= position;
        endproperty
        a_sorted :
        assert property (p_sorted);
      end
    end
  endgenerate

  // A check marker sits on a segment's last beat, at the beat's end and
  // behind every request end. It carries the number of the request that the
  // flow's markers leave open, which is one past the flow's last request end,
  // or 0 after an open.
  localparam FLOWS = 1 << FLOW_ID_WIDTH;

  reg number_known_reg[FLOWS];
  reg [`TJW_REQNUM_W-1:0] open_number_reg[FLOWS];
  reg beat_known;
  reg [`TJW_REQNUM_W-1:0] beat_number;
  reg [`TJW_MARKERS-1:0] check_known;
  reg [`TJW_MARKERS*`TJW_REQNUM_W-1:0] check_number;
  integer flow_index;
  integer mark_index;

  always @* begin
    beat_known  = m_byte_first && m_byte_init || number_known_reg[m_byte_flow];
    beat_number = m_byte_first && m_byte_init ? '0 : open_number_reg[m_byte_flow];
    for (mark_index = 0; mark_index < `TJW_MARKERS; mark_index = mark_index + 1) begin
      check_known[mark_index] = beat_known;
      check_number[mark_index*`TJW_REQNUM_W+:`TJW_REQNUM_W] = beat_number;
      if (m_byte_mark_valid[mark_index] && !m_byte_mark[mark_index*`TJW_MK_W+`TJW_MK_CHECK]) begin
        beat_known  = 1'b1;
        beat_number = m_byte_mark[mark_index*`TJW_MK_W+`TJW_POS_W+:`TJW_REQNUM_W] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (flow_index = 0; flow_index < FLOWS; flow_index = flow_index + 1) begin
        number_known_reg[flow_index] <= 1'b0;
      end
    end else if (out_fire) begin
      number_known_reg[m_byte_flow] <= beat_known && !(m_byte_last && m_byte_close);
      open_number_reg[m_byte_flow]  <= beat_number;
    end
  end

  wire [`TJW_MARKERS:0] valid_after = {1'b0, m_byte_mark_valid};

  genvar check_slot;
  generate
    for (check_slot = 0; check_slot < `TJW_MARKERS; check_slot = check_slot + 1) begin : g_check
      wire [`TJW_MK_W-1:0] mark = m_byte_mark[check_slot*`TJW_MK_W+:`TJW_MK_W];
      wire is_check = m_byte_valid && m_byte_mark_valid[check_slot] && mark[`TJW_MK_CHECK];
      wire followed = valid_after[check_slot+1];

      a_check_on_last :
      assert property (@(posedge clk) disable iff (!rst_n) is_check |-> m_byte_last)
      else $error("framer check marker on a beat without last, flow %0h", m_byte_flow);

      a_check_at_end :
      assert property (@(posedge clk) disable iff (!rst_n)
          is_check |-> mark[`TJW_MK_POS] == `TJW_BEAT_BYTES && !followed)
      else $error("framer check marker at %0d is not the last marker of its beat, flow %0h",
                  mark[`TJW_MK_POS], m_byte_flow);

      a_check_request :
      assert property (@(posedge clk) disable iff (!rst_n)
          is_check && check_known[check_slot] |->
          mark[`TJW_MK_REQNUM] == check_number[check_slot*`TJW_REQNUM_W+:`TJW_REQNUM_W])
      else $error("framer check marker for request %0d, flow %0h has request %0d open",
                  mark[`TJW_MK_REQNUM], m_byte_flow,
                  check_number[check_slot*`TJW_REQNUM_W+:`TJW_REQNUM_W]);
    end
  endgenerate

  // A binding leaves only with init, and the vhost fields of a marker are
  // left to the hash engine
  a_binding_on_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_byte_valid && !m_byte_init |-> m_byte_vhost == '0 && !m_byte_bound)
  else $error("framer vhost %0d bound %0d on a beat without init, flow %0h", m_byte_vhost,
              m_byte_bound, m_byte_flow);

  genvar vh_slot;
  generate
    for (vh_slot = 0; vh_slot < `TJW_MARKERS; vh_slot = vh_slot + 1) begin : g_vh
      wire [`TJW_MK_W-1:0] mark = m_byte_mark[vh_slot*`TJW_MK_W+:`TJW_MK_W];

      a_vh_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_byte_valid && m_byte_mark_valid[vh_slot] |->
          mark[`TJW_MK_W-1:`TJW_MK_HOST_DUPLICATE+1] == '0)
      else $error("framer marker %0d sets vhost fields %0h, flow %0h", vh_slot,
                  mark[`TJW_MK_W-1:`TJW_MK_HOST_DUPLICATE+1], m_byte_flow);
    end
  endgenerate

  // No HOST byte from a beat that saw ENABLE clear in every cycle from its
  // acceptance to the end of its walk, and no HOST_DUPLICATE before ENABLE
  // was first seen
  wire in_fire = s_seg_valid && s_seg_ready;
  longint unsigned cycle_reg;
  longint unsigned enable_cycle_reg;
  longint unsigned accept_queue[$];
  longint unsigned accepted;
  reg walk_host;

  always @* begin
    walk_host = 1'b0;
    for (int rank = 0; rank < `TJW_BEAT_BYTES; rank++) begin
      walk_host = walk_host || walk_section[rank*`TJW_SEC_W+:`TJW_SEC_W] == `TJW_SEC_HOST;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_queue.delete();
      cycle_reg <= 1;
      enable_cycle_reg <= 0;
    end else begin
      cycle_reg <= cycle_reg + 1;
      if (cfg_vhost_enable) begin
        enable_cycle_reg <= cycle_reg;
      end
      if (walk_done && accept_queue.size() > 0) begin
        accepted = accept_queue.pop_front();
        if (!cfg_vhost_enable && enable_cycle_reg < accepted && walk_host) begin
          $error("framer beat of cycle %0d gives HOST bytes with ENABLE clear since", accepted);
        end
        if (!cfg_vhost_enable && enable_cycle_reg == 0 && |walk_duplicate) begin
          $error("framer HOST_DUPLICATE %0h before ENABLE was ever set", walk_duplicate);
        end
      end
      if (in_fire) begin
        accept_queue.push_back(cycle_reg);
      end
    end
  end

  // HOST bytes only after the colon of a Host line in a request's header
  // block, and HOST_DUPLICATE only after two such colons. The output bytes of
  // each flow are parsed again: muted and discarded bytes are not kept, and a
  // request-end marker leaves the next kept byte to start a request.
  localparam [1:0] PARSE_IDLE = 2'd0;
  localparam [1:0] PARSE_LINE = 2'd1;
  localparam [1:0] PARSE_HEADER = 2'd2;
  localparam [1:0] PARSE_AFTER = 2'd3;
  localparam [31:0] HOST_NAME = "host";

  reg [1:0] parse_where_reg[FLOWS];
  reg [2:0] parse_name_reg[FLOWS];
  reg parse_colon_reg[FLOWS];
  reg parse_blank_reg[FLOWS];
  reg parse_host_reg[FLOWS];
  reg [1:0] parse_hosts_reg[FLOWS];

  reg [1:0] where;
  reg [2:0] name;
  reg colon;
  reg blank;
  reg host_line;
  reg [1:0] hosts;
  reg [7:0] value;
  reg [7:0] lower;
  reg [`TJW_SEC_W-1:0] section;
  reg [`TJW_MK_W-1:0] parse_mark;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (flow_index = 0; flow_index < FLOWS; flow_index = flow_index + 1) begin
        parse_where_reg[flow_index] <= PARSE_IDLE;
      end
    end else if (out_fire) begin
      where = parse_where_reg[m_byte_flow];
      name = parse_name_reg[m_byte_flow];
      colon = parse_colon_reg[m_byte_flow];
      blank = parse_blank_reg[m_byte_flow];
      host_line = parse_host_reg[m_byte_flow];
      hosts = parse_hosts_reg[m_byte_flow];
      if (m_byte_first && m_byte_init) begin
        where = PARSE_IDLE;
      end
      for (int position = 0; position <= `TJW_BEAT_BYTES; position++) begin
        for (int slot = 0; slot < `TJW_MARKERS; slot++) begin
          parse_mark = m_byte_mark[slot*`TJW_MK_W+:`TJW_MK_W];
          if (m_byte_mark_valid[slot] && parse_mark[`TJW_MK_POS] == position) begin
            if (parse_mark[`TJW_MK_HOST_DUPLICATE] && (where == PARSE_IDLE || hosts < 2)) begin
              $error("framer HOST_DUPLICATE on request %0d of flow %0h after %0d Host lines",
                     parse_mark[`TJW_MK_REQNUM], m_byte_flow, where == PARSE_IDLE ? 0 : hosts);
            end
            if (!parse_mark[`TJW_MK_CHECK]) begin
              where = PARSE_IDLE;
            end
          end
        end
        if (position < `TJW_BEAT_BYTES && m_byte_keep[position]) begin
          value = m_byte_data[8*position+:8];
          lower = value >= "A" && value <= "Z" ? value | 8'h20 : value;
          section = m_byte_section[position*`TJW_SEC_W+:`TJW_SEC_W];
          if (section == `TJW_SEC_HOST && !(where == PARSE_HEADER && colon && host_line &&
                                            value != 8'h0d && value != 8'h0a)) begin
            $error("framer HOST byte %0h outside a Host value, flow %0h lane %0d", value,
                   m_byte_flow, position);
          end
          if (where == PARSE_IDLE) begin
            where = PARSE_LINE;
            hosts = 2'd0;
          end
          if (value == 8'h0a) begin
            if (where == PARSE_LINE || where == PARSE_HEADER && !blank) begin
              where = PARSE_HEADER;
            end else if (where == PARSE_HEADER) begin
              where = PARSE_AFTER;
            end
            name = 3'd0;
            colon = 1'b0;
            blank = 1'b1;
            host_line = 1'b0;
          end else if (where == PARSE_HEADER) begin
            if (value != 8'h0d) begin
              blank = 1'b0;
            end
            if (!colon && value == ":") begin
              colon = 1'b1;
              host_line = name == 3'd4;
              if (host_line && hosts < 2) begin
                hosts = hosts + 2'd1;
              end
            end else if (!colon) begin
              name = name < 3'd4 && lower == HOST_NAME[8*(3-name)+:8] ? name + 3'd1 : 3'd5;
            end
          end
        end
      end
      parse_where_reg[m_byte_flow] <= where;
      parse_name_reg[m_byte_flow] <= name;
      parse_colon_reg[m_byte_flow] <= colon;
      parse_blank_reg[m_byte_flow] <= blank;
      parse_host_reg[m_byte_flow] <= host_line;
      parse_hosts_reg[m_byte_flow] <= hosts;
    end
  end

  // The state step and the byte walk must leave each beat in the same phase,
  // with the same request number, muting and image.
  function automatic [3:0] walk_phase(input [4:0] kind);
    case (kind)
      5'd1, 5'd2, 5'd3, 5'd4: walk_phase = {1'b0, kind[2:0]};
      5'd5, 5'd6, 5'd7, 5'd8, 5'd9, 5'd10: walk_phase = `TJW_FR_HEADER;
      5'd11, 5'd12: walk_phase = `TJW_FR_TRAILER;
      5'd13, 5'd14: walk_phase = `TJW_FR_SIZE;
      5'd15: walk_phase = `TJW_FR_CHUNK_END;
      5'd16: walk_phase = `TJW_FR_CHUNK_END_CR;
      5'd17: walk_phase = `TJW_FR_BODY;
      5'd18: walk_phase = `TJW_FR_DATA;
      5'd19: walk_phase = `TJW_FR_DISCARD;
      default: walk_phase = `TJW_FR_IDLE;
    endcase
  endfunction

  reg [`TJW_FR_STATE_W-1:0] step_queue[$];
  reg [`TJW_FR_STATE_W-1:0] step_next;
  reg [3:0] phase_seen;
  reg [15:0] reqnum_seen;
  reg open_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_queue.delete();
    end else begin
      if (walk_done && step_queue.size() > 0) begin
        step_next = step_queue.pop_front();
        phase_seen = walk_close && walk_phase(walk_state[15:11]) != `TJW_FR_DISCARD ? `TJW_FR_IDLE :
            walk_phase(walk_state[15:11]);
        reqnum_seen = walk_reqnum + $countones(walk_ends);
        open_seen = phase_seen != `TJW_FR_IDLE && phase_seen != `TJW_FR_DISCARD;
        if (step_next[`TJW_FR_S_PHASE] != phase_seen ||
            step_next[`TJW_FR_S_REQNUM] != reqnum_seen ||
            open_seen && (step_next[`TJW_FR_S_MUTED] != walk_state[10] ||
                          step_next[`TJW_FR_S_HOST] != walk_state[17:16] ||
                          step_next[`TJW_FR_S_IMAGE] != walk_state[2] ||
                          step_next[`TJW_FR_S_NO_DICT] != walk_state[1])) begin
          $error(
              "framer step ends in phase %0d request %0d muted %0d, walk in phase %0d request %0d muted %0d",
              step_next[`TJW_FR_S_PHASE], step_next[`TJW_FR_S_REQNUM], step_next[`TJW_FR_S_MUTED],
              phase_seen, reqnum_seen, walk_state[10]);
          if (step_next[`TJW_FR_S_HOST] != walk_state[17:16]) begin
            $error("framer step counts Host lines %0d, walk %0d", step_next[`TJW_FR_S_HOST],
                   walk_state[17:16]);
          end
        end
      end
      if (step_done) begin
        step_queue.push_back(step_state);
      end
    end
  end

  // Image references taken at the step, held until their beat leaves the walk
  localparam ACQUIRE_DEPTH = 8;
  localparam ACQUIRE_PTR_W = $clog2(ACQUIRE_DEPTH);

  reg [5:0] acquired_reg[ACQUIRE_DEPTH];
  reg [ACQUIRE_PTR_W:0] acquired_write_reg;
  reg [ACQUIRE_PTR_W:0] acquired_read_reg;

  wire [ACQUIRE_PTR_W:0] acquired_pending = acquired_write_reg - acquired_read_reg;
  wire [5:0] acquired_head = acquired_reg[acquired_read_reg[ACQUIRE_PTR_W-1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      acquired_write_reg <= '0;
      acquired_read_reg  <= '0;
    end else begin
      if (step_done) begin
        acquired_reg[acquired_write_reg[ACQUIRE_PTR_W-1:0]] <= step_active ? step_starts : 6'd0;
        acquired_write_reg <= acquired_write_reg + 1'b1;
      end
      if (walk_done) begin
        acquired_read_reg <= acquired_read_reg + 1'b1;
      end
    end
  end

  // The walk stages hold at most four beats behind the step
  a_acquire_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) acquired_pending <= 4)
  else $error("%0d beats between the framer step and the end of the walk", acquired_pending);

  a_acquire_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_done |-> acquired_pending != 0 && acquired_head == $countones(walk_starts))
  else
    $error("framer step acquired %0d references, walk started %0d requests", acquired_head,
           $countones(walk_starts));

endmodule

bind tjw_framer tjw_framer_checker #(
    .FLOW_ID_WIDTH(FLOW_ID_WIDTH)
) u_framer_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_seg_valid      (s_seg_valid),
    .s_seg_ready      (s_seg_ready),
    .cfg_vhost_enable (cfg_vhost_enable),
    .m_byte_valid     (m_byte_valid),
    .m_byte_ready     (m_byte_ready),
    .m_byte_data      (m_byte_data),
    .m_byte_keep      (m_byte_keep),
    .m_byte_section   (m_byte_section),
    .m_byte_plus      (m_byte_plus),
    .m_byte_image     (m_byte_image),
    .m_byte_no_dict   (m_byte_no_dict),
    .m_byte_mark_valid(m_byte_mark_valid),
    .m_byte_mark      (m_byte_mark),
    .m_byte_flow      (m_byte_flow),
    .m_byte_first     (m_byte_first),
    .m_byte_last      (m_byte_last),
    .m_byte_init      (m_byte_init),
    .m_byte_close     (m_byte_close),
    .m_byte_vhost     (m_byte_vhost),
    .m_byte_bound     (m_byte_bound),
    .step_done        (work_done),
    .step_state       (state_next),
    .step_starts      (request_starts),
    .step_active      (dict_active_valid),
    .walk_done        (walk_valid[4] && walk_free[4]),
    .walk_state       (walk_state[4]),
    .walk_ends        (rank_end_count),
    .walk_reqnum      (final_side[15:0]),
    .walk_close       (final_close),
    .walk_starts      (rank_start),
    .walk_section     (rank_section),
    .walk_duplicate   ({final_end_duplicate, final_expire_duplicate, final_close_duplicate})
);
