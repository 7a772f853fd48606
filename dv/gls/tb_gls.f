+incdir+dv/tb
+incdir+dv/tests
dv/models/fakeram7_256x256.v
dv/models/fakeram7_256x32.v
dv/tb/tlr_tb_apb.sv
dv/tb/tlr_tb_channel.sv
dv/tb/tlr_tb_phy.sv
dv/tb/tlr_tb_agent.sv
dv/tb/tlr_tb_crc.sv
dv/tb/tlr_ref_end.sv
dv/tb/tlr_tb_scoreboard.sv
dv/tb/tlr_crc_dpi.c
