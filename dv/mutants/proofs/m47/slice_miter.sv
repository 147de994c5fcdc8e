// Two context slices from reset, one of them taking a store of any flow and data in every
// reset cycle and in the first cycle after reset, as the faulty scoring unit gives it
module slice_miter #(
    parameter FLOW_ID_WIDTH = 2,
    parameter DATA_WIDTH    = 4
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     lookup_valid,
    input wire [FLOW_ID_WIDTH-1:0] lookup_flow,
    input wire                     store_valid,
    input wire [FLOW_ID_WIDTH-1:0] store_flow,
    input wire [   DATA_WIDTH-1:0] store_data,
    input wire [FLOW_ID_WIDTH-1:0] extra_flow,
    input wire [   DATA_WIDTH-1:0] extra_data
);

  localparam FLOWS = 1 << FLOW_ID_WIDTH;

  // Reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  reg reset_before;
  always @(posedge clk) reset_before <= !rst_n;
  wire extra = rst_n && reset_before;

  wire [1:0] lookup_ready;
  wire [1:0] wait_event;
  wire [DATA_WIDTH-1:0] ctx_data[0:1];

  tjw_ctx_slice #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .DATA_WIDTH   (DATA_WIDTH)
  ) u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(lookup_valid),
      .lookup_flow (lookup_flow),
      .lookup_ready(lookup_ready[0]),
      .ctx_data    (ctx_data[0]),
      .store_valid (store_valid),
      .store_flow  (store_flow),
      .store_data  (store_data),
      .wait_event  (wait_event[0])
  );

  tjw_ctx_slice #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .DATA_WIDTH   (DATA_WIDTH)
  ) u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(lookup_valid),
      .lookup_flow (lookup_flow),
      .lookup_ready(lookup_ready[1]),
      .ctx_data    (ctx_data[1]),
      .store_valid (store_valid || extra || !rst_n),
      .store_flow  (rst_n && !extra ? store_flow : extra_flow),
      .store_data  (rst_n && !extra ? store_data : extra_data),
      .wait_event  (wait_event[1])
  );

  // The scoring unit's own rules, proved in context_reads.sby. A count of the stores the write
  // buffer may hold, the extra store included, takes every store and loses one in each cycle
  // without a lookup, and a lookup only comes while it is one or less. There is no lookup in
  // the first cycle after reset.
  wire store = rst_n && (store_valid || extra);
  reg [2:0] held;
  reg lookup_before;
  reg [FLOW_ID_WIDTH-1:0] lookup_flow_before;
  always @(posedge clk) begin
    if (!rst_n) begin
      held <= 3'd0;
    end else begin
      held <= held + {2'd0, store} - {2'd0, held != 3'd0 && !lookup_valid};
    end
    lookup_before      <= rst_n && lookup_valid;
    lookup_flow_before <= lookup_flow;
  end
  always @(*) begin
    if (!rst_n || extra) assume (!store_valid);
    if (extra) assume (!lookup_valid);
    if (rst_n) assume (held <= 3'd2);
    if (rst_n && lookup_valid) assume (held <= 3'd1);
  end

  // Flows stored since reset, not counting the extra store
  reg [FLOWS-1:0] stored;
  always @(posedge clk) begin
    if (!rst_n) begin
      stored <= 0;
    end else if (store_valid) begin
      stored[store_flow] <= 1'b1;
    end
  end
  wire known = stored[lookup_flow_before] || store_valid && store_flow == lookup_flow_before;

  always @(*) begin
    if (started && rst_n) begin
      if (lookup_valid) assert (lookup_ready == 2'b11);
      if (lookup_before && known) assert (ctx_data[0] == ctx_data[1]);
    end
  end

endmodule
