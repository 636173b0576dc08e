+incdir+dv/hh_top
dv/top/gtw_tb_pkg.sv
dv/hh_top/gtw_hh_tb_pkg.sv
dv/hh_top/tb_hh_top.sv
