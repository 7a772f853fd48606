[tasks]
prove
bmc
cover

[options]
timeout 900
prove: mode prove
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I rtl --top tlr_fv_pair rtl/tlr_crc32_beat.v rtl/tlr_secded_enc.v rtl/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/ram_pair/fakeram7_256x256.v dv/formal/ram_pair/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_pair.sv
prep -top tlr_fv_pair
flatten
memory_map
opt_clean
setundef -zero -init
opt_dff
opt_clean
opt -fast
prove: chformal -remove c:p6_*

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
dv/formal/tlr_fv_pair.sv ../../dv/formal/tlr_fv_pair.sv
