[tasks]
window
retry
reach

[options]
timeout 900
window: mode prove
retry: mode bmc
retry: depth 40
reach: mode bmc
reach: depth 40
reach: expect fail

[engines]
window: abc pdr
retry: abc bmc3
reach: abc bmc3

[script]
read_slang -I rtl -I dv/formal --top tlr_fv_end rtl/tlr_crc32_beat.v rtl/tlr_secded_enc.v rtl/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/ram_open/fakeram7_256x256.v dv/formal/ram_open/fakeram7_256x32.v dv/formal/tlr_fv_end.sv
prep -top tlr_fv_end
flatten
memory_map
opt_clean
setundef -zero -init w:u_top.u_rx.in_data_reg w:u_top.u_rx.out_data_reg w:$memory\u_top.u_rx.hold_reg*
opt_dff
opt_clean
window: chformal -remove c:p5_* c:w_*
retry: chformal -remove c:p4_* c:w_*
reach: chformal -assert -remove c:* c:w_* %d

[files]
rtl/tlr_defs.vh ../../rtl/tlr_defs.vh
rtl/tlr_crc32_masks.vh ../../rtl/tlr_crc32_masks.vh
dv/formal/tlr_fv_crc32.vh ../../dv/formal/tlr_fv_crc32.vh
rtl/tlr_crc32_beat.v ../../rtl/tlr_crc32_beat.v
rtl/tlr_secded_enc.v ../../rtl/tlr_secded_enc.v
rtl/tlr_secded_dec.v ../../rtl/tlr_secded_dec.v
rtl/tlr_sram_sp.v ../../rtl/tlr_sram_sp.v
rtl/tlr_fifo.v ../../rtl/tlr_fifo.v
rtl/tlr_tx.v ../../rtl/tlr_tx.v
rtl/tlr_rbuf.v ../../rtl/tlr_rbuf.v
rtl/tlr_rx.v ../../rtl/tlr_rx.v
rtl/tlr_lrsm.v ../../rtl/tlr_lrsm.v
rtl/tlr_rrsm.v ../../rtl/tlr_rrsm.v
rtl/tlr_init.v ../../rtl/tlr_init.v
rtl/tlr_csr.v ../../rtl/tlr_csr.v
rtl/tlr_top.v ../../rtl/tlr_top.v
dv/formal/ram_open/fakeram7_256x256.v ../../dv/formal/ram_open/fakeram7_256x256.v
dv/formal/ram_open/fakeram7_256x32.v ../../dv/formal/ram_open/fakeram7_256x32.v
dv/formal/tlr_fv_end.sv ../../dv/formal/tlr_fv_end.sv
