rtl/pkg/mws_pkg.sv
rtl/if/mws_launch_if.sv
rtl/if/mws_head_if.sv
rtl/if/mws_issue_if.sv
rtl/if/mws_wb_if.sv
rtl/if/mws_sb_if.sv
rtl/core/mws_scoreboard.sv
rtl/checkers/mws_scoreboard_checker.sv
dv/unit/scoreboard/tb_mws_scoreboard.sv
