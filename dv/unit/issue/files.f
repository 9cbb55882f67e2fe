rtl/pkg/mws_pkg.sv
rtl/if/mws_head_if.sv
rtl/if/mws_sb_if.sv
rtl/if/mws_pred_if.sv
rtl/if/mws_warp_if.sv
rtl/if/mws_pool_if.sv
rtl/if/mws_coll_if.sv
rtl/if/mws_ldtag_if.sv
rtl/if/mws_issue_if.sv
rtl/core/mws_issue_sched.sv
rtl/core/mws_issue.sv
rtl/checkers/mws_issue_checker.sv
dv/unit/issue/tb_mws_issue.sv
