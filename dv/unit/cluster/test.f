-f rtl/cluster/cluster.f
dv/unit/cluster/tb_cluster.sv
