+incdir+dv/du_top
dv/top/gtw_tb_pkg.sv
dv/du_top/gtw_du_tb_pkg.sv
dv/du_top/tb_du_top.sv
