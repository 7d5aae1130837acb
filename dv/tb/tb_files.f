+incdir+dv/tb
dv/tb/lme_tb_if.sv
dv/tb/lme_ref_pkg.sv
dv/tb/lme_tb_pkg.sv
dv/tb/lme_replay_pkg.sv
dv/tb/tb_lme_top.sv
