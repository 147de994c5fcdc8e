-GFLOW_ID_WIDTH=8
-GDICT_ADDR_WIDTH=9
-F tjw_waf.f
