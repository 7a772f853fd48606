[tasks]
bmc
merged
pdr
reach
stage1
stage2
stage1_reach
stage2_reach
open
open_active
open_active32
open_active56

[options]
bmc: mode bmc
bmc: depth 110
bmc: timeout 3600
merged: mode bmc
merged: depth 110
merged: timeout 3600
pdr: mode prove
pdr: timeout 3600
reach: mode bmc
reach: depth 80
reach: timeout 900
reach: expect fail
# The stages take 4 to 5 minutes alone, but CI runs them beside the tests
# and the mutants, so they get twice the usual limit.
stage1: mode bmc
stage1: depth 50
stage1: timeout 1800
stage2: mode bmc
stage2: depth 50
stage2: timeout 1800
stage1_reach: mode bmc
stage1_reach: depth 40
stage1_reach: timeout 900
stage1_reach: expect fail
stage2_reach: mode bmc
stage2_reach: depth 40
stage2_reach: timeout 900
stage2_reach: expect fail
# The quiet-age tasks run by hand only, because each fails or ends
# undecided on this state.
open: mode bmc
open: depth 34
open: timeout 1800
open_active: mode bmc
open_active: depth 26
open_active: timeout 1800
open_active32: mode bmc
open_active32: depth 34
open_active32: timeout 1800
open_active56: mode bmc
open_active56: depth 58
open_active56: timeout 5400

[engines]
bmc: abc bmc3 -c
merged: abc scorr; dc2; bmc3 -c
pdr: abc pdr
reach: abc bmc3 -c
stage1: abc bmc3 -c
stage2: abc bmc3 -c
stage1_reach: abc bmc3 -c
stage2_reach: abc bmc3 -c
open: abc bmc3 -c
open_active: abc bmc3 -c
open_active32: abc bmc3 -c
open_active56: abc bmc3 -c

[script]
bmc: read_slang -G MARK_BA=1 -G CONTROL=1 -G RESPONSE=1 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_control.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
merged: read_slang -G MARK_BA=1 -G CONTROL=1 -G RESPONSE=1 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_control.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
pdr: read_slang -G MARK_BA=1 -G CONTROL=1 -G RESPONSE=1 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_control.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
reach: read_slang -G MARK_BA=1 -G CONTROL=1 -G RESPONSE=1 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_control.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
stage1: read_slang -G MARK_BA=1 -G CONTROL=1 -G RESPONSE=1 -G STAGE=1 -G STAGE_BOUND=48 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_control.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
open: read_slang -G MARK_BA=1 -G CONTROL=1 -G RESPONSE=1 -G QUIET_AGE=32 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_control.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
open_active: read_slang -G MARK_BA=1 -G CONTROL=1 -G RESPONSE=1 -G QUIET_AGE=24 -G AGE_ACTIVE=1 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_control.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
open_active32: read_slang -G MARK_BA=1 -G CONTROL=1 -G RESPONSE=1 -G QUIET_AGE=32 -G AGE_ACTIVE=1 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_control.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
open_active56: read_slang -G MARK_BA=1 -G CONTROL=1 -G RESPONSE=1 -G QUIET_AGE=56 -G AGE_ACTIVE=1 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_control.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
stage2: read_slang -G MARK_BA=1 -G CONTROL=1 -G RESPONSE=1 -G STAGE=2 -G STAGE_BOUND=48 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_control.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
stage1_reach: read_slang -G MARK_BA=1 -G CONTROL=1 -G RESPONSE=1 -G STAGE=1 -G STAGE_BOUND=48 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_control.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
stage2_reach: read_slang -G MARK_BA=1 -G CONTROL=1 -G RESPONSE=1 -G STAGE=2 -G STAGE_BOUND=48 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_control.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
prep -top tlr_fv_mark
flatten
memory_map
# Give every register without an initial value a free one before any
# optimisation, so that no don't-care rule picks a start value
formalff -clk2ff -ff2anyinit
opt_clean
opt -fast -keepdc
# Assume what the control task proves, in every cycle
bmc: chformal -remove c:w_* c:*.w_*
bmc: chformal -assert2assume c:* c:*p7_response_* %d
merged: chformal -remove c:w_* c:*.w_*
merged: chformal -assert2assume c:* c:*p7_response_* %d
pdr: chformal -remove c:w_* c:*.w_*
pdr: chformal -assert2assume c:* c:*p7_response_* %d
reach: chformal -remove c:*p7_response_* c:*w_stage_*
stage1: chformal -remove c:w_* c:*.w_* c:*p7_response_*
stage1: chformal -assert2assume c:* c:*s_stage %d
stage2: chformal -remove c:w_* c:*.w_* c:*p7_response_*
stage2: chformal -assert2assume c:* c:*s_stage %d
stage1_reach: chformal -remove c:*p7_response_* c:*s_stage c:*w_retrain_start c:*w_stage_delivered
stage1_reach: chformal -assert2assume c:* c:*w_stage_active %d
stage2_reach: chformal -remove c:*p7_response_* c:*s_stage c:*w_retrain_start c:*w_stage_active
stage2_reach: chformal -assert2assume c:* c:*w_stage_delivered %d
reach: chformal -assert2assume c:* c:*w_retrain_start %d
open: chformal -remove c:w_* c:*.w_* c:*p7_response_* c:*s_stage
open: chformal -assert2assume c:* c:*q_open_* %d
open_active: chformal -remove c:w_* c:*.w_* c:*p7_response_* c:*s_stage
open_active: chformal -assert2assume c:* c:*q_open_* %d
open_active32: chformal -remove c:w_* c:*.w_* c:*p7_response_* c:*s_stage
open_active32: chformal -assert2assume c:* c:*q_open_* %d
open_active56: chformal -remove c:w_* c:*.w_* c:*p7_response_* c:*s_stage
open_active56: chformal -assert2assume c:* c:*q_open_* %d

[files]
rtl/tlr_defs.vh ../../rtl/tlr_defs.vh
dv/formal/quiet/tlr_crc32_beat.v quiet/tlr_crc32_beat.v
dv/formal/quiet/tlr_secded_enc.v quiet/tlr_secded_enc.v
dv/formal/quiet/tlr_secded_dec.v quiet/tlr_secded_dec.v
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
dv/formal/quiet/fakeram7_256x256.v quiet/fakeram7_256x256.v
dv/formal/quiet/fakeram7_256x32.v quiet/fakeram7_256x32.v
dv/formal/tlr_fv_channel.sv tlr_fv_channel.sv
dv/formal/tlr_fv_two_end.sv tlr_fv_two_end.sv
dv/formal/tlr_fv_mark_end.sv tlr_fv_mark_end.sv
dv/formal/tlr_fv_control.sv tlr_fv_control.sv
dv/formal/tlr_fv_mark_flow.sv tlr_fv_mark_flow.sv
dv/formal/tlr_fv_mark.sv tlr_fv_mark.sv
