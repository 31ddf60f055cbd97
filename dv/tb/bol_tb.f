+incdir+dv/tb
dv/tb/bol_tb_pkg.sv
dv/tb/bol_tb_sb.sv
dv/checkers/gen_chk.sv
dv/tb/bol_tb.sv
