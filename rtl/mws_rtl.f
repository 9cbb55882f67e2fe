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
rtl/core/mws_decode.sv
rtl/core/mws_fetch.sv
rtl/core/mws_ibuffer.sv
rtl/core/mws_predicate.sv
rtl/core/mws_scoreboard.sv
rtl/core/mws_pool_sched.sv
rtl/core/mws_pool.sv
rtl/core/mws_issue_sched.sv
rtl/core/mws_issue.sv
rtl/core/mws_opc_core.sv
rtl/core/mws_opc.sv
rtl/core/mws_load_tags.sv
rtl/core/mws_dispatch.sv
rtl/core/mws_write_arbiter.sv
rtl/core/mws_writeback.sv
rtl/core/mws_lifecycle.sv
rtl/core/mws_fault_queue.sv
rtl/core/mws_csr.sv
rtl/ram/mws_rf_bank.sv
rtl/ram/mws_rf.sv
rtl/core/mws_core.sv
