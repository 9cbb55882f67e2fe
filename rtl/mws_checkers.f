rtl/checkers/mws_fetch_checker.sv
rtl/checkers/mws_ibuffer_checker.sv
rtl/checkers/mws_predicate_checker.sv
rtl/checkers/mws_dispatch_checker.sv
rtl/checkers/mws_load_tags_checker.sv
rtl/checkers/mws_writeback_checker.sv
rtl/checkers/mws_lifecycle_checker.sv
rtl/checkers/mws_csr_checker.sv
rtl/checkers/mws_fault_queue_checker.sv
rtl/checkers/mws_opc_checker.sv
rtl/checkers/mws_rf_checker.sv
rtl/checkers/mws_scoreboard_checker.sv
rtl/checkers/mws_pool_checker.sv
rtl/checkers/mws_issue_checker.sv
rtl/checkers/mws_binds.sv
