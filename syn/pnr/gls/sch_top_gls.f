+incdir+dv/tb
dv/tb/sch_tb_regs_pkg.sv
dv/tb/sch_tb_dpi_pkg.sv
dv/tb/sch_tb_port_chk.sv
syn/pnr/gls/sch_sram_gls_chk.sv
syn/pnr/gls/sch_top.sv
dv/tb/tb.sv
dv/tb/sch_tb_axi.cpp
dv/tb/sch_tb_video.cpp
dv/tb/sch_tb_score.cpp
dv/tests/cases/sch_tb_cases.cpp
dv/model/sch_model.cpp
