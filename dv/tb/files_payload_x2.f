+incdir+dv/tb
dv/model/eh_ref.c
dv/model/eh_ref_atomic.c
dv/model/eh_ref_axi.c
dv/tb/eh_tb_sva_watch.c
dv/tb/eh_tb_monitor.sv
dv/tb/eh_tb_link_if.sv
dv/tb/eh_tb_axi_if.sv
dv/tb/eh_tb_ctl_if.sv
dv/tb/eh_tb_pkg.sv
dv/tb/eh_tb_cluster_pkg.sv
dv/tb/eh_tb_axi_pkg.sv
dv/tb/eh_tb_env_pkg.sv
dv/tb/eh_tb_walk_pkg.sv
dv/tb/eh_tb_walk_probe.sv
dv/tb/eh_tb_test_pkg.sv
dv/tb/eh_tb_cover.sv
dv/tb/tb_eh.sv
