+incdir+dv/top
dv/top/gtw_tb_pkg.sv
dv/top/tb_top.sv
