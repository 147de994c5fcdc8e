// Port checker bound to a gate netlist of tjw_waf, which keeps no parameters

`ifndef TJW_NETLIST_FLOW_ID_WIDTH
`define TJW_NETLIST_FLOW_ID_WIDTH 8
`endif
`ifndef TJW_NETLIST_DICT_ID_WIDTH
`define TJW_NETLIST_DICT_ID_WIDTH 4
`endif

bind tjw_waf tjw_waf_checker #(
    .FLOW_ID_WIDTH(`TJW_NETLIST_FLOW_ID_WIDTH),
    .DICT_ID_WIDTH(`TJW_NETLIST_DICT_ID_WIDTH)
) u_tjw_waf_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axis_seg_tready    (s_axis_seg_tready),
    .m_axis_verdict_tvalid(m_axis_verdict_tvalid),
    .m_axis_verdict_tready(m_axis_verdict_tready),
    .m_axis_verdict_tdata (m_axis_verdict_tdata),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (s_axil_wready),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_bresp         (s_axil_bresp),
    .s_axil_arvalid       (s_axil_arvalid),
    .s_axil_arready       (s_axil_arready),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .s_axil_rdata         (s_axil_rdata),
    .s_axil_rresp         (s_axil_rresp),
    .s_axi_dict_awvalid   (s_axi_dict_awvalid),
    .s_axi_dict_awready   (s_axi_dict_awready),
    .s_axi_dict_wvalid    (s_axi_dict_wvalid),
    .s_axi_dict_wready    (s_axi_dict_wready),
    .s_axi_dict_wlast     (s_axi_dict_wlast),
    .s_axi_dict_bvalid    (s_axi_dict_bvalid),
    .s_axi_dict_bready    (s_axi_dict_bready),
    .s_axi_dict_bid       (s_axi_dict_bid),
    .s_axi_dict_bresp     (s_axi_dict_bresp),
    .irq                  (irq)
);
