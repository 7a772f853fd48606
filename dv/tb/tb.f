-f rtl/tlr.f
dv/models/fakeram7_256x256.v
dv/models/fakeram7_256x32.v
dv/checkers/tlr_fifo_sva.sv
dv/checkers/tlr_rbuf_sva.sv
dv/checkers/tlr_tx_sva.sv
dv/checkers/tlr_rx_sva.sv
dv/checkers/tlr_init_sva.sv
dv/checkers/tlr_lrsm_sva.sv
dv/checkers/tlr_rrsm_sva.sv
dv/checkers/tlr_csr_sva.sv
dv/checkers/tlr_top_sva.sv
dv/checkers/tlr_pair_cover.sv
dv/checkers/tlr_props_sva.sv
dv/checkers/tlr_pair_props_sva.sv
+incdir+dv/formal
+incdir+dv/tb
+incdir+dv/tests
dv/tb/tlr_tb_apb.sv
dv/tb/tlr_tb_channel.sv
dv/tb/tlr_tb_phy.sv
dv/tb/tlr_tb_agent.sv
dv/tb/tlr_tb_crc.sv
dv/tb/tlr_ref_end.sv
dv/tb/tlr_tb_scoreboard.sv
dv/tb/tlr_tb.sv
dv/tb/tlr_crc_dpi.c
