// Memory stand-in for the scrubber proof: the read data is left undriven and
// the script turns it into a free value every cycle, so the proof holds for
// any contents and any error pattern.

module tjw_ram_sp #(
    parameter ADDR_WIDTH = 11,
    parameter DATA_WIDTH = 32,
    parameter COPY_PINS  = 0
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [DATA_WIDTH-1:0] wdata,
    output wire [DATA_WIDTH-1:0] rdata
);

  wire [DATA_WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule
