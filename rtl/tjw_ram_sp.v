// Every RAM of the design goes through this wrapper. In simulation it is a
// plain array. With TJW_ASAP7_MACROS defined, synthesis tiles arrays over
// 4,096 bits onto the PDK's fakeram macros, in rows picked by the upper
// address bits, and smaller arrays stay as flops.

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

  localparam DEPTH = 1 << ADDR_WIDTH;

`ifdef TJW_ASAP7_MACROS
  localparam USE_MACROS = DEPTH * DATA_WIDTH > 4096;
`else
  localparam USE_MACROS = 0;
`endif

  // Macro shape
  localparam MACRO_ADDR_WIDTH = (ADDR_WIDTH >= 11) ? 11 :
                                (ADDR_WIDTH >= 8) ? 8 :
                                (ADDR_WIDTH == 7) ? 7 :
                                (ADDR_WIDTH == 6) ? 6 : 5;
  localparam MACRO_WIDTH = (MACRO_ADDR_WIDTH == 11) ? 39 :
                           (MACRO_ADDR_WIDTH == 7) ? 64 :
                           (MACRO_ADDR_WIDTH == 6) ? 256 :
                           (MACRO_ADDR_WIDTH == 5) ? 46 :
                           (DATA_WIDTH <= 32) ? 32 :
                           (DATA_WIDTH <= 34) ? 34 :
                           (DATA_WIDTH <= 64) ? 64 :
                           (DATA_WIDTH <= 128) ? 128 : 256;
  localparam ROW_BITS = (ADDR_WIDTH > MACRO_ADDR_WIDTH) ? ADDR_WIDTH - MACRO_ADDR_WIDTH : 0;
  localparam ROWS = 1 << ROW_BITS;
  localparam COLUMNS = (DATA_WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam LOW_ADDR_WIDTH = (ADDR_WIDTH < MACRO_ADDR_WIDTH) ? ADDR_WIDTH : MACRO_ADDR_WIDTH;

  generate
    if (!USE_MACROS) begin : g_array
      reg [DATA_WIDTH-1:0] mem[0:DEPTH-1];
      reg [DATA_WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macros
      wire [       ROW_WIDTH-1:0] wdata_wide;
      wire [ROWS * ROW_WIDTH-1:0] read_rows;
      wire [MACRO_ADDR_WIDTH-1:0] macro_addr;
      // The padding bits of the last column are never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [       ROW_WIDTH-1:0] read_row;
      /* verilator lint_on UNUSEDSIGNAL */

      // Operands padded to whole macros
      if (ROW_WIDTH > DATA_WIDTH) begin : g_data_pad
        assign wdata_wide = {{(ROW_WIDTH - DATA_WIDTH) {1'b0}}, wdata};
      end else begin : g_data_direct
        assign wdata_wide = wdata;
      end

      if (MACRO_ADDR_WIDTH > LOW_ADDR_WIDTH) begin : g_addr_pad
        assign macro_addr = {
          {(MACRO_ADDR_WIDTH - LOW_ADDR_WIDTH) {1'b0}}, addr[LOW_ADDR_WIDTH-1:0]
        };
      end else begin : g_addr_direct
        assign macro_addr = addr[LOW_ADDR_WIDTH-1:0];
      end

      // Row select of the last read
      if (ROWS > 1) begin : g_rows
        reg [ROW_BITS-1:0] read_row_reg;

        always @(posedge clk) begin
          if (en && !we) begin
            read_row_reg <= addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
          end
        end

        assign read_row = read_rows[read_row_reg*ROW_WIDTH+:ROW_WIDTH];
      end else begin : g_one_row
        assign read_row = read_rows;
      end

      assign rdata = read_row[DATA_WIDTH-1:0];

      // Macro tiles
      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_enable;

        if (ROWS > 1) begin : g_row_decode
          assign row_enable = en && (addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH] == row);
        end else begin : g_row_all
          assign row_enable = en;
        end

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam LSB = column * MACRO_WIDTH;
          localparam OUT_LSB = row * ROW_WIDTH + LSB;
          wire [MACRO_ADDR_WIDTH-1:0] pin_addr;
          wire pin_enable;
          wire pin_we;

          // Each macro gets its own gates ahead of the control pins
          if (COPY_PINS) begin : g_copy
            (* dont_touch = "true" *) wire [MACRO_ADDR_WIDTH-1:0] copy_addr = macro_addr;
            (* dont_touch = "true" *) wire copy_enable = row_enable;
            (* dont_touch = "true" *) wire copy_we = we;

            assign pin_addr   = copy_addr;
            assign pin_enable = copy_enable;
            assign pin_we     = copy_we;
          end else begin : g_share
            assign pin_addr   = macro_addr;
            assign pin_enable = row_enable;
            assign pin_we     = we;
          end

          if (MACRO_ADDR_WIDTH == 11) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (pin_enable),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (wdata_wide[LSB+:MACRO_WIDTH]),
                .rd_out (read_rows[OUT_LSB+:MACRO_WIDTH])
            );
          end else if (MACRO_ADDR_WIDTH == 7) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (pin_enable),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (wdata_wide[LSB+:MACRO_WIDTH]),
                .rd_out (read_rows[OUT_LSB+:MACRO_WIDTH])
            );
          end else if (MACRO_ADDR_WIDTH == 6) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (pin_enable),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (wdata_wide[LSB+:MACRO_WIDTH]),
                .rd_out (read_rows[OUT_LSB+:MACRO_WIDTH])
            );
          end else if (MACRO_ADDR_WIDTH == 5) begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (pin_enable),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (wdata_wide[LSB+:MACRO_WIDTH]),
                .rd_out (read_rows[OUT_LSB+:MACRO_WIDTH])
            );
          end else if (MACRO_WIDTH == 32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (pin_enable),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (wdata_wide[LSB+:MACRO_WIDTH]),
                .rd_out (read_rows[OUT_LSB+:MACRO_WIDTH])
            );
          end else if (MACRO_WIDTH == 34) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (pin_enable),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (wdata_wide[LSB+:MACRO_WIDTH]),
                .rd_out (read_rows[OUT_LSB+:MACRO_WIDTH])
            );
          end else if (MACRO_WIDTH == 64) begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (pin_enable),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (wdata_wide[LSB+:MACRO_WIDTH]),
                .rd_out (read_rows[OUT_LSB+:MACRO_WIDTH])
            );
          end else if (MACRO_WIDTH == 128) begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (pin_enable),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (wdata_wide[LSB+:MACRO_WIDTH]),
                .rd_out (read_rows[OUT_LSB+:MACRO_WIDTH])
            );
          end else begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (pin_enable),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (wdata_wide[LSB+:MACRO_WIDTH]),
                .rd_out (read_rows[OUT_LSB+:MACRO_WIDTH])
            );
          end
        end
      end
    end
  endgenerate

endmodule
