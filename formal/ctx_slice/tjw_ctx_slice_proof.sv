// Proof harness for the context slice bypass at four flows

module tjw_ctx_slice_proof #(
    parameter FLOW_ID_WIDTH = 2,
    parameter DATA_WIDTH    = 3
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     lookup_valid,
    input wire [FLOW_ID_WIDTH-1:0] lookup_flow,
    input wire                     store_valid,
    input wire [FLOW_ID_WIDTH-1:0] store_flow,
    input wire [   DATA_WIDTH-1:0] store_data
);

  localparam FLOWS = 1 << FLOW_ID_WIDTH;

  wire                  lookup_ready;
  wire [DATA_WIDTH-1:0] ctx_data;
  wire                  wait_event;

  tjw_ctx_slice #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .DATA_WIDTH   (DATA_WIDTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(lookup_valid),
      .lookup_flow (lookup_flow),
      .lookup_ready(lookup_ready),
      .ctx_data    (ctx_data),
      .store_valid (store_valid),
      .store_flow  (store_flow),
      .store_data  (store_data),
      .wait_event  (wait_event)
  );

  // Start in reset
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Newest value stored per flow
  reg [DATA_WIDTH-1:0] shadow  [0:FLOWS-1];
  reg [     FLOWS-1:0] written;

  always @(posedge clk) begin
    if (!rst_n) begin
      written <= {FLOWS{1'b0}};
    end else if (store_valid) begin
      shadow[store_flow]  <= store_data;
      written[store_flow] <= 1'b1;
    end
  end

  // Expected result, taken in the cycle after the lookup
  wire lookup_fire = lookup_valid && lookup_ready;
  reg window_reg;
  reg fresh_reg;
  reg [FLOW_ID_WIDTH-1:0] flow_reg;
  reg expect_known_reg;
  reg [DATA_WIDTH-1:0] expect_data_reg;

  wire late_store = store_valid && store_flow == flow_reg;
  wire expect_known = fresh_reg ? (late_store || written[flow_reg]) : expect_known_reg;
  wire [DATA_WIDTH-1:0] expect_data = !fresh_reg ? expect_data_reg :
                                      late_store ? store_data : shadow[flow_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      window_reg <= 1'b0;
      fresh_reg  <= 1'b0;
    end else begin
      window_reg <= window_reg || lookup_fire;
      fresh_reg  <= lookup_fire;
    end
  end

  always @(posedge clk) begin
    if (lookup_fire) begin
      flow_reg <= lookup_flow;
    end
    expect_known_reg <= expect_known;
    expect_data_reg  <= expect_data;
  end

  // Traffic as the lane scheduler paces it for the scoring unit. The count
  // takes every store and loses one in each cycle without a lookup, and a
  // lookup comes only while it is at most one. Such traffic never waits.
`ifdef PACED
  reg [2:0] waiting_reg;
  wire [2:0] waiting_next = waiting_reg + {2'd0, store_valid} -
      {2'd0, waiting_reg != 3'd0 && !lookup_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= 3'd0;
    end else begin
      waiting_reg <= waiting_next;
    end
  end

  always @* begin
    if (started && rst_n) begin
      assume (!(lookup_valid && waiting_reg > 3'd1));
      assume (waiting_next <= 3'd2);
      assert (lookup_ready || !lookup_valid);
      assert ({1'b0, dut.entry0_valid_reg} + {1'b0, dut.entry1_valid_reg} <= waiting_reg);
    end
  end
`endif

  // Properties
  always @* begin
    if (started && rst_n) begin
      if (window_reg && expect_known) begin
        assert (ctx_data == expect_data);
      end
      assert (wait_event == (lookup_valid && !lookup_ready));
      if (store_valid && !lookup_ready) begin
        assert (dut.retire);
      end
      if (dut.entry1_valid_reg) begin
        assert (dut.entry0_valid_reg);
      end
      assert (dut.full_reg == {2{dut.entry1_valid_reg}});
      assert (dut.pending_reg == {
        dut.entry0_valid_reg && dut.entry0_flow_reg[0], dut.entry0_valid_reg && !dut.entry0_flow_reg[0]
      });
      cover (lookup_valid && !lookup_ready && store_valid);
    end
  end

endmodule
