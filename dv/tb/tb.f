+incdir+dv/tb
dv/tb/grt_tb_pkg.sv
dv/tb/grt_tb.sv
