rtl/lsu/checkers/mws_lsu_checker_pkg.sv
rtl/lsu/checkers/mws_lsu_request_checker.sv
rtl/lsu/checkers/mws_lsu_bank_sched_checker.sv
rtl/lsu/checkers/mws_lsu_smem_checker.sv
rtl/lsu/checkers/mws_lsu_coalescer_checker.sv
rtl/lsu/checkers/mws_lsu_tracker_checker.sv
rtl/lsu/checkers/mws_lsu_axi_checker.sv
rtl/lsu/checkers/mws_lsu_assembly_checker.sv
rtl/lsu/checkers/mws_lsu_csr_checker.sv
