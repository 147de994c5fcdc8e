// Cover points on the context slices of every stage

module tjw_ctx_slice_cover #(
    parameter FLOW_ID_WIDTH = 12
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     lookup_valid,
    input logic [FLOW_ID_WIDTH-1:0] lookup_flow,
    input logic                     lookup_ready,
    input logic                     store_valid,
    input logic [FLOW_ID_WIDTH-1:0] store_flow
);

  wire lookup_fire = lookup_valid && lookup_ready;

  c_write_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_valid && !lookup_ready);

  c_store_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_fire ##1 store_valid && store_flow == $past(
      lookup_flow
  ));

  c_same_bank_reads :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_fire ##1 lookup_fire && lookup_flow[0] == $past(
      lookup_flow[0]
  ) && store_valid);

endmodule

bind tjw_ctx_slice tjw_ctx_slice_cover #(
    .FLOW_ID_WIDTH(FLOW_ID_WIDTH)
) u_ctx_slice_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .lookup_valid(lookup_valid),
    .lookup_flow (lookup_flow),
    .lookup_ready(lookup_ready),
    .store_valid (store_valid),
    .store_flow  (store_flow)
);
