[tasks]
bmc
reach
recovery

[options]
timeout 900
bmc: mode bmc
bmc: depth 36
reach: mode bmc
reach: depth 36
reach: expect fail
recovery: mode bmc
recovery: depth 40
recovery: expect fail

[engines]
bmc: abc bmc3
reach: abc bmc3
recovery: abc bmc3

[script]
read_slang -I rtl --top tlr_fv_pair rtl/tlr_crc32_beat.v rtl/tlr_secded_enc.v rtl/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/ram_pair/fakeram7_256x256.v dv/formal/ram_pair/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_pair.sv
prep -top tlr_fv_pair
flatten
memory_map
opt_clean
setundef -zero -init
opt_dff
opt_clean
opt -fast
bmc: chformal -remove c:w_*
reach: chformal -assert -remove c:* c:w_delivery_both_ways %d
recovery: chformal -assert -remove c:* c:w_delivery_after_retry %d

[files]
rtl/tlr_defs.vh ../../rtl/tlr_defs.vh
rtl/tlr_crc32_masks.vh ../../rtl/tlr_crc32_masks.vh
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
dv/formal/ram_pair/fakeram7_256x256.v ../../dv/formal/ram_pair/fakeram7_256x256.v
dv/formal/ram_pair/fakeram7_256x32.v ../../dv/formal/ram_pair/fakeram7_256x32.v
dv/formal/tlr_fv_channel.sv ../../dv/formal/tlr_fv_channel.sv
dv/formal/tlr_fv_two_end.sv ../../dv/formal/tlr_fv_two_end.sv
dv/formal/tlr_fv_pair.sv ../../dv/formal/tlr_fv_pair.sv
