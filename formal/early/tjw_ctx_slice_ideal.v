// Context slice stand-in for the early verdict proof: the result that the slice bypass proof
// establishes for every lookup taken, for traffic that never finds the write buffer full, with
// no write buffer behind it

module tjw_ctx_slice #(
    parameter FLOW_ID_WIDTH = 12,
    parameter DATA_WIDTH    = 32
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     lookup_valid,
    input  wire [FLOW_ID_WIDTH-1:0] lookup_flow,
    output wire                     lookup_ready,
    output wire [   DATA_WIDTH-1:0] ctx_data,
    input  wire                     store_valid,
    input  wire [FLOW_ID_WIDTH-1:0] store_flow,
    input  wire [   DATA_WIDTH-1:0] store_data,
    output wire                     wait_event
);

  localparam FLOWS = 1 << FLOW_ID_WIDTH;

  reg  [   DATA_WIDTH-1:0] stored_reg                                         [0:FLOWS-1];
  reg  [FLOW_ID_WIDTH-1:0] flow_reg;
  reg                      fresh_reg;
  reg  [   DATA_WIDTH-1:0] held_reg;

  // The last value stored for the flow, up to and including the cycle after
  // the lookup, then held until the next lookup
  wire                     late_store = store_valid && store_flow == flow_reg;

  assign ctx_data = !fresh_reg ? held_reg : (late_store ? store_data : stored_reg[flow_reg]);
  assign lookup_ready = 1'b1;
  assign wait_event = 1'b0;

  always @(posedge clk) begin
    if (store_valid) begin
      stored_reg[store_flow] <= store_data;
    end
    if (lookup_valid) begin
      flow_reg <= lookup_flow;
    end
    held_reg <= ctx_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg <= 1'b0;
    end else begin
      fresh_reg <= lookup_valid;
    end
  end

endmodule
