[tasks]
bmc
early
pdr
wrap
retry

[options]
bmc: mode bmc
bmc: depth 60
bmc: timeout 3600
early: mode bmc
early: depth 104
early: timeout 3600
# No task set runs early or pdr, because neither has finished in a run
pdr: mode prove
pdr: timeout 3600
wrap: mode bmc
wrap: depth 116
wrap: timeout 1800
wrap: expect fail
retry: mode bmc
retry: depth 134
retry: timeout 1800
retry: expect fail

[engines]
bmc: abc scorr; dc2; bmc3 -c
early: abc scorr; dc2; bmc3 -c
pdr: abc scorr; dc2; pdr
wrap: abc scorr; dc2; bmc3 -c
retry: abc scorr; dc2; bmc3 -c

[script]
bmc: read_slang -I rtl --top tlr_fv_deep dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_deep.sv
early: read_slang -G FAULT_CYCLES=24 -I rtl --top tlr_fv_deep dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_deep.sv
pdr: read_slang -G TAGGED=0 -I rtl --top tlr_fv_deep dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_deep.sv
wrap: read_slang -G FAULTS_FROM=255 -I rtl --top tlr_fv_deep dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_deep.sv
retry: read_slang -G FAULTS_FROM=16 -I rtl --top tlr_fv_deep dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_deep.sv
prep -top tlr_fv_deep
flatten
memory_map
opt_clean
setundef -zero -init
opt_dff
opt_clean
opt -fast
bmc: chformal -remove c:w_*
early: chformal -remove c:w_*
pdr: chformal -remove c:w_* c:p1_*
wrap: chformal -assert -remove c:* c:w_wrap_delivery %d
retry: chformal -assert -remove c:* c:w_wrap_retry %d

[files]
rtl/tlr_defs.vh ../../rtl/tlr_defs.vh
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
dv/formal/quiet/tlr_crc32_beat.v quiet/tlr_crc32_beat.v
dv/formal/quiet/tlr_secded_enc.v quiet/tlr_secded_enc.v
dv/formal/quiet/tlr_secded_dec.v quiet/tlr_secded_dec.v
dv/formal/quiet/fakeram7_256x256.v quiet/fakeram7_256x256.v
dv/formal/quiet/fakeram7_256x32.v quiet/fakeram7_256x32.v
dv/formal/tlr_fv_channel.sv tlr_fv_channel.sv
dv/formal/tlr_fv_two_end.sv tlr_fv_two_end.sv
dv/formal/tlr_fv_deep.sv tlr_fv_deep.sv
