// Per-flow context store of one stage, in two single-port banks picked by the
// flow ID's low bit. Stores wait in a two-entry write buffer and go to their
// bank in a cycle in which that bank is not read, and a full buffer drops
// lookup_ready so that its oldest entry gets the port. A lookup's result is
// forwarded from the buffer and from stores in the lookup cycle and the cycle
// after, and then held until the next lookup.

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

  localparam BANK_ADDR_WIDTH = FLOW_ID_WIDTH - 1;

  // Write buffer, entry 0 is the oldest
  reg entry0_valid_reg;
  reg [FLOW_ID_WIDTH-1:0] entry0_flow_reg;
  reg [DATA_WIDTH-1:0] entry0_data_reg;
  reg entry1_valid_reg;
  reg [FLOW_ID_WIDTH-1:0] entry1_flow_reg;
  reg [DATA_WIDTH-1:0] entry1_data_reg;

  // Lookup result
  reg fresh_reg;
  reg [FLOW_ID_WIDTH-1:0] result_flow_reg;
  reg forward_hit_reg;
  reg [DATA_WIDTH-1:0] forward_data_reg;
  reg [DATA_WIDTH-1:0] hold_data_reg;

  // Bank copies of the buffer state, so that each port select is one gate
  // from flops and entry1_valid_reg stays off the macro pins
  reg [1:0] full_reg;
  reg [1:0] pending_reg;

  // Each macro gets its own copy of the port logic. The copies reach back
  // to these kept wires and no further, so that the stage's own lookup logic
  // is built once.
  (* keep = "true" *) wire lookup_valid_kept = lookup_valid;
  (* keep = "true" *) wire [FLOW_ID_WIDTH-1:0] lookup_flow_kept = lookup_flow;

  wire buffer_full = entry1_valid_reg;
  wire lookup_fire = lookup_valid && !buffer_full;
  wire lookup_bank = lookup_flow_kept[0];
  wire [1:0] read;
  wire retire = |(pending_reg & ~read);

  // Banks
  wire [DATA_WIDTH-1:0] bank_rdata[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      localparam [0:0] BANK = bank;

      wire [BANK_ADDR_WIDTH-1:0] address;

      assign read[bank] = lookup_valid_kept && lookup_bank == BANK && !full_reg[bank];
      assign address = read[bank] ? lookup_flow_kept[FLOW_ID_WIDTH-1:1] :
          entry0_flow_reg[FLOW_ID_WIDTH-1:1];

      tjw_ram_sp #(
          .ADDR_WIDTH(BANK_ADDR_WIDTH),
          .DATA_WIDTH(DATA_WIDTH),
          .COPY_PINS (1)
      ) u_ram (
          .clk  (clk),
          .en   (read[bank] || pending_reg[bank]),
          .we   (!read[bank]),
          .addr (address),
          .wdata(entry0_data_reg),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // Buffer update
  reg entry0_valid_next;
  reg entry1_valid_next;
  reg [FLOW_ID_WIDTH-1:0] entry0_flow_next;

  always @(*) begin
    entry0_valid_next = entry0_valid_reg;
    entry1_valid_next = entry1_valid_reg;
    entry0_flow_next  = entry0_flow_reg;
    if (retire) begin
      entry0_valid_next = entry1_valid_reg || store_valid;
      entry1_valid_next = entry1_valid_reg && store_valid;
      entry0_flow_next  = entry1_valid_reg ? entry1_flow_reg : store_flow;
    end else if (store_valid) begin
      entry0_valid_next = 1'b1;
      entry1_valid_next = entry0_valid_reg;
      if (!entry0_valid_reg) begin
        entry0_flow_next = store_flow;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry0_valid_reg <= 1'b0;
      entry1_valid_reg <= 1'b0;
      full_reg         <= 2'b00;
      pending_reg      <= 2'b00;
    end else begin
      entry0_valid_reg <= entry0_valid_next;
      entry1_valid_reg <= entry1_valid_next;
      full_reg <= {2{entry1_valid_next}};
      pending_reg <= {
        entry0_valid_next && entry0_flow_next[0], entry0_valid_next && !entry0_flow_next[0]
      };
    end
  end

  always @(posedge clk) begin
    entry0_flow_reg <= entry0_flow_next;
    if (retire) begin
      entry0_data_reg <= entry1_valid_reg ? entry1_data_reg : store_data;
    end else if (store_valid && !entry0_valid_reg) begin
      entry0_data_reg <= store_data;
    end
    if (store_valid && (retire ? entry1_valid_reg : entry0_valid_reg)) begin
      entry1_flow_reg <= store_flow;
      entry1_data_reg <= store_data;
    end
  end

  // Forwarding in the lookup cycle. A lookup is only taken while entry 1 is
  // empty, so entry 0 is the one buffered store to compare.
  wire store_hit = store_valid && store_flow == lookup_flow;
  wire entry0_hit = entry0_valid_reg && entry0_flow_reg == lookup_flow;

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg <= 1'b0;
    end else begin
      fresh_reg <= lookup_fire;
    end
  end

  // These are only read in the cycle after an accepted lookup, so they load
  // every cycle and keep lookup_fire off their enables.
  always @(posedge clk) begin
    result_flow_reg  <= lookup_flow;
    forward_hit_reg  <= store_hit || entry0_hit;
    forward_data_reg <= store_hit ? store_data : entry0_data_reg;
    if (fresh_reg) begin
      hold_data_reg <= ctx_data;
    end
  end

  // Result in the cycle after the lookup, then held
  wire late_store_hit = store_valid && store_flow == result_flow_reg;
  wire [DATA_WIDTH-1:0] fresh_data = late_store_hit ? store_data :
                                     forward_hit_reg ? forward_data_reg :
                                     bank_rdata[result_flow_reg[0]];

  assign ctx_data     = fresh_reg ? fresh_data : hold_data_reg;
  assign lookup_ready = !buffer_full;
  assign wait_event   = lookup_valid && buffer_full;

endmodule
