// Port checker bound to a gate netlist of tjw_waf, which keeps no parameters

`ifndef TJW_NETLIST_FLOW_ID_WIDTH
`define TJW_NETLIST_FLOW_ID_WIDTH 8
`endif
`ifndef TJW_NETLIST_DICT_ID_WIDTH
`define TJW_NETLIST_DICT_ID_WIDTH 4
`endif

// Every port of the checker is a port of tjw_waf by the same name
bind tjw_waf tjw_waf_checker #(
    .FLOW_ID_WIDTH(`TJW_NETLIST_FLOW_ID_WIDTH),
    .DICT_ID_WIDTH(`TJW_NETLIST_DICT_ID_WIDTH)
) u_tjw_waf_checker (
    .*
);
