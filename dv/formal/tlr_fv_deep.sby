[tasks]
bmc
early
pdr
wrap
retry
p7
p7_reach
p7_single
p7_burst
p7_answer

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
p7: mode bmc
p7: depth 212
p7: timeout 4200
p7_reach: mode bmc
p7_reach: depth 140
p7_reach: timeout 1800
p7_reach: expect fail
p7_single: mode bmc
p7_single: depth 100
p7_single: timeout 1800
p7_burst: mode bmc
p7_burst: depth 184
p7_burst: timeout 3600
p7_answer: mode bmc
p7_answer: depth 100
p7_answer: timeout 1800

[engines]
bmc: abc scorr; dc2; bmc3 -c
early: abc scorr; dc2; bmc3 -c
pdr: abc scorr; dc2; pdr
wrap: abc scorr; dc2; bmc3 -c
retry: abc scorr; dc2; bmc3 -c
p7: abc scorr; dc2; bmc3 -c
p7_reach: abc scorr; dc2; bmc3 -c
p7_single: abc scorr; dc2; bmc3 -c
p7_burst: abc scorr; dc2; bmc3 -c
p7_answer: abc bmc3 -c

[script]
bmc: read_slang -I rtl --top tlr_fv_deep dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_deep.sv
early: read_slang -G FAULT_CYCLES=24 -I rtl --top tlr_fv_deep dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_deep.sv
pdr: read_slang -G TAGGED=0 -I rtl --top tlr_fv_deep dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_deep.sv
wrap: read_slang -G FAULTS_FROM=255 -I rtl --top tlr_fv_deep dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_deep.sv
retry: read_slang -G FAULTS_FROM=16 -I rtl --top tlr_fv_deep dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_deep.sv
p7: read_slang -G RESPONSE_BOUND=100 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -I rtl --top tlr_fv_deep dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_deep.sv
p7_reach: read_slang -G RESPONSE_BOUND=100 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -G BURST=32 -I rtl --top tlr_fv_deep dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_deep.sv
p7_single: read_slang -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -G SINGLE_FAULT=1 -G TAGGED=0 -I rtl --top tlr_fv_deep dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_deep.sv
p7_burst: read_slang -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -G RESPONSE_BOUND=100 -G BURST=32 -G TAGGED=0 -I rtl --top tlr_fv_deep dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_deep.sv
p7_answer: read_slang -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -G BURST=40 -G TAGGED=0 -I rtl --top tlr_fv_deep dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_deep.sv
prep -top tlr_fv_deep
flatten
memory_map
opt_clean
setundef -zero -init
opt_dff
opt_clean
opt -fast
bmc: chformal -remove c:p7_retrain_held_* c:p7_burst_* c:w_* c:p7_single_*
early: chformal -remove c:p7_retrain_held_* c:p7_burst_* c:w_* c:p7_single_*
pdr: chformal -remove c:p7_retrain_held_* c:p7_burst_* c:w_* c:p1_* c:p7_single_*
wrap: chformal -assert -remove c:* c:w_wrap_delivery %d
retry: chformal -assert -remove c:* c:w_wrap_retry %d
p7: chformal -remove c:p7_burst_* c:w_* c:p7_single_*
p7_reach: chformal -assert -remove c:* c:w_p7_retrain %d
p7_single: chformal -assert -remove c:* c:p7_single_no_retrain c:deep_no_injection %u %d
p7_burst: chformal -assert -remove c:* c:p7_burst_one_retrain c:p7_response_* c:deep_no_injection %u %u %d
p7_answer: chformal -assert -remove c:* c:p7_retrain_held_* %d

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
