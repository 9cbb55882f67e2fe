rtl/pkg/mws_pkg.sv
rtl/if/mws_launch_if.sv
rtl/if/mws_fetch_if.sv
rtl/if/mws_head_if.sv
rtl/if/mws_issue_if.sv
rtl/if/mws_sb_if.sv
rtl/if/mws_pred_if.sv
rtl/if/mws_warp_if.sv
rtl/if/mws_pool_if.sv
rtl/if/mws_coll_if.sv
rtl/if/mws_disp_if.sv
rtl/if/mws_rf_if.sv
rtl/if/mws_wb_if.sv
rtl/if/mws_credit_if.sv
rtl/if/mws_ldtag_if.sv
rtl/if/mws_fault_if.sv
rtl/if/mws_trace_if.sv
