+incdir+rtl
rtl/tlr_crc32_beat.v
rtl/tlr_secded_enc.v
rtl/tlr_secded_dec.v
rtl/tlr_sram_sp.v
rtl/tlr_fifo.v
rtl/tlr_tx.v
rtl/tlr_rbuf.v
rtl/tlr_rx.v
rtl/tlr_lrsm.v
rtl/tlr_rrsm.v
rtl/tlr_init.v
rtl/tlr_csr.v
rtl/tlr_top.v
