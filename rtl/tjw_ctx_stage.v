// Per-flow state of a stage that works on one flow's segments in turn.
// A segment's first beat looks its flow up in the context slice as it enters
// the stage before, and takes the result, a reset state or the stage's own
// working state as it enters this stage. The working state moves on with every
// finished beat and is written back at the segment's last beat.

module tjw_ctx_stage #(
    parameter FLOW_ID_WIDTH = 12,
    parameter DATA_WIDTH    = 32
) (
    input wire clk,
    input wire rst_n,

    input  wire                     lookup_valid,
    input  wire [FLOW_ID_WIDTH-1:0] lookup_flow,
    output wire                     lookup_ready,
    output wire                     wait_event,

    input wire                     load,
    input wire [FLOW_ID_WIDTH-1:0] load_flow,
    input wire                     load_first,
    input wire                     load_init,

    input wire [FLOW_ID_WIDTH-1:0] stage_flow,
    input wire                     advance,
    input wire                     advance_last,
    input wire [   DATA_WIDTH-1:0] state_next,

    output wire [DATA_WIDTH-1:0] state_in
);

  reg                      seen_reg;
  reg  [   DATA_WIDTH-1:0] state_in_reg;
  reg  [   DATA_WIDTH-1:0] state_reg;
  reg                      store_valid_reg;
  reg  [FLOW_ID_WIDTH-1:0] store_flow_reg;

  wire [   DATA_WIDTH-1:0] ctx_data;

  tjw_ctx_slice #(
      .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
      .DATA_WIDTH   (DATA_WIDTH)
  ) u_slice (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(lookup_valid),
      .lookup_flow (lookup_flow),
      .lookup_ready(lookup_ready),
      .ctx_data    (ctx_data),
      .store_valid (store_valid_reg),
      .store_flow  (store_flow_reg),
      .store_data  (state_reg),
      .wait_event  (wait_event)
  );

  // When the segment just before belonged to the same flow, its write-back may
  // not have reached the slice yet, and we take our own working state instead.
  wire own_flow = seen_reg && (stage_flow == load_flow);

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= 1'b0;
    end else if (load) begin
      seen_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      if (load_first && load_init) begin
        state_in_reg <= {DATA_WIDTH{1'b0}};
      end else if (load_first && !own_flow) begin
        state_in_reg <= ctx_data;
      end else if (advance) begin
        state_in_reg <= state_next;
      end else begin
        state_in_reg <= state_reg;
      end
    end
  end

  assign state_in = state_in_reg;

  // Working state and write-back
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= {DATA_WIDTH{1'b0}};
      store_valid_reg <= 1'b0;
      store_flow_reg  <= {FLOW_ID_WIDTH{1'b0}};
    end else begin
      if (advance) begin
        state_reg      <= state_next;
        store_flow_reg <= stage_flow;
      end
      store_valid_reg <= advance && advance_last;
    end
  end

endmodule
