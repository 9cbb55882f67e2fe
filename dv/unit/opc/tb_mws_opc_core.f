rtl/core/mws_opc_core.sv
rtl/checkers/mws_opc_checker.sv
dv/unit/opc/tb_mws_opc_core.sv
