dv/tb/mws_tb_lsu_joint_axi.sv
dv/tb/mws_tb_lsu_joint.sv
