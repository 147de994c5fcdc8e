// Two-entry skid buffer. Its input ready comes from a register, so no
// ready path crosses it, and it moves one item per cycle.

module tjw_skid #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    output wire             s_ready_ungated,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg              out_valid_reg;
  reg  [WIDTH-1:0] out_data_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;
  reg              ready_reg;

  wire             s_fire = s_valid && s_ready;

  // Control
  wire             skid_next = (out_valid_reg && !m_ready) && (skid_valid_reg || s_fire);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
      ready_reg      <= 1'b1;
    end else begin
      if (!out_valid_reg || m_ready) begin
        out_valid_reg <= skid_valid_reg || s_fire;
      end
      skid_valid_reg <= skid_next;
      ready_reg      <= !skid_next;
    end
  end

  // Data
  always @(posedge clk) begin
    if (!out_valid_reg || m_ready) begin
      out_data_reg <= skid_valid_reg ? skid_data_reg : s_data;
    end
    if (s_fire && out_valid_reg && !m_ready) begin
      skid_data_reg <= s_data;
    end
  end

  // Both sides are quiet from the first cycle of reset, before its first clock
  // edge, and ready leaves reset high so that a beat is taken in the first
  // cycle after it
  assign s_ready = rst_n && ready_reg;
  assign m_valid = rst_n && out_valid_reg;
  assign m_data = out_data_reg;

  // The registered ready without the reset gate, for the enables of the
  // stages that feed us. It leaves rst_n's late arrival off those paths and
  // equals s_ready outside reset. It is not low in reset, so it never drives
  // a port.
  assign s_ready_ungated = ready_reg;

endmodule
