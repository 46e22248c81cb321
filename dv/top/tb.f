+incdir+dv/top
dv/top/spk_tb_if.sv
dv/top/spk_tb_pkg.sv
dv/top/tb_top.sv
