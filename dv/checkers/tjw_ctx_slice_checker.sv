// Assertions on the context slice's write buffer and lookup results

module tjw_ctx_slice_checker #(
    parameter FLOW_ID_WIDTH = 12,
    parameter DATA_WIDTH    = 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     lookup_valid,
    input logic [FLOW_ID_WIDTH-1:0] lookup_flow,
    input logic                     lookup_ready,
    input logic [   DATA_WIDTH-1:0] ctx_data,
    input logic                     store_valid,
    input logic [FLOW_ID_WIDTH-1:0] store_flow,
    input logic [   DATA_WIDTH-1:0] store_data,
    input logic                     wait_event,
    input logic                     entry0_valid_reg,
    input logic                     entry0_bank,
    input logic                     entry1_valid_reg,
    input logic                     retire,
    input logic [              1:0] full_reg,
    input logic [              1:0] pending_reg
);

  localparam FLOWS = 1 << FLOW_ID_WIDTH;

  wire                   lookup_fire = lookup_valid && lookup_ready;
  wire                   buffer_full = entry1_valid_reg;

  // Newest value stored per flow
  logic [DATA_WIDTH-1:0] shadow                                     [FLOWS];
  logic [     FLOWS-1:0] written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (store_valid) begin
      shadow[store_flow]  <= store_data;
      written[store_flow] <= 1'b1;
    end
  end

  // Expected result, taken in the cycle after the lookup
  logic window_reg;
  logic fresh_reg;
  logic [FLOW_ID_WIDTH-1:0] flow_reg;
  logic expect_known_reg;
  logic [DATA_WIDTH-1:0] expect_data_reg;

  wire late_store = store_valid && store_flow == flow_reg;
  wire expect_known = fresh_reg ? (late_store || written[flow_reg]) : expect_known_reg;
  wire [DATA_WIDTH-1:0] expect_data = !fresh_reg ? expect_data_reg :
                                      late_store ? store_data : shadow[flow_reg];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_reg <= 1'b0;
      fresh_reg  <= 1'b0;
    end else begin
      window_reg <= window_reg || lookup_fire;
      fresh_reg  <= lookup_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_fire) begin
      flow_reg <= lookup_flow;
    end
    expect_known_reg <= expect_known;
    expect_data_reg  <= expect_data;
  end

  // Buffer never overflows
  a_store_full_drains :
  assert property (@(posedge clk) disable iff (!rst_n) store_valid && buffer_full |-> retire)
  else $error("store into a full write buffer that does not drain");

  a_buffer_order :
  assert property (@(posedge clk) disable iff (!rst_n) entry1_valid_reg |-> entry0_valid_reg)
  else $error("write buffer entry 1 valid without entry 0");

  // Port copies of the buffer state
  a_full_copies :
  assert property (@(posedge clk) disable iff (!rst_n) full_reg == {2{entry1_valid_reg}})
  else $error("bank copy of the full flag differs from entry 1");

  a_pending_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_reg == {entry0_valid_reg && entry0_bank, entry0_valid_reg && !entry0_bank})
  else $error("bank copy of the pending write differs from entry 0");

  // Ready and wait
  a_ready_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) !lookup_ready |-> buffer_full)
  else $error("lookup_ready low with room in the write buffer");

  a_ready_low_full :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_full |-> !lookup_ready)
  else $error("lookup_ready high with a full write buffer");

  a_wait_event :
  assert property (@(posedge clk) disable iff (!rst_n) wait_event == (lookup_valid && !lookup_ready))
  else $error("wait_event does not match the stalled lookup");

  // Entries retire
  a_full_retires :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_full |-> retire)
  else $error("full write buffer did not retire its oldest entry");

  a_free_bank_retires :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry0_valid_reg && !(lookup_fire && lookup_flow[0] == entry0_bank) |-> retire)
  else $error("oldest entry held although its bank was free");

  a_retire_valid :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> entry0_valid_reg)
  else $error("retire from an empty write buffer");

  // Lookup result
  a_ctx_known :
  assert property (@(posedge clk) disable iff (!rst_n) window_reg && expect_known |-> !$isunknown(
      ctx_data
  ))
  else $error("ctx_data unknown for a stored flow");

  a_ctx_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_reg && expect_known |-> ctx_data == expect_data)
  else $error("ctx_data differs from the newest stored value of flow %0d", flow_reg);

  c_full_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_valid && buffer_full);

endmodule

bind tjw_ctx_slice tjw_ctx_slice_checker #(
    .FLOW_ID_WIDTH(FLOW_ID_WIDTH),
    .DATA_WIDTH   (DATA_WIDTH)
) u_ctx_slice_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .lookup_valid    (lookup_valid),
    .lookup_flow     (lookup_flow),
    .lookup_ready    (lookup_ready),
    .ctx_data        (ctx_data),
    .store_valid     (store_valid),
    .store_flow      (store_flow),
    .store_data      (store_data),
    .wait_event      (wait_event),
    .entry0_valid_reg(entry0_valid_reg),
    .entry0_bank     (entry0_flow_reg[0]),
    .entry1_valid_reg(entry1_valid_reg),
    .retire          (retire),
    .full_reg        (full_reg),
    .pending_reg     (pending_reg)
);
