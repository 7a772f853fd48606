[tasks]
bmc
merged
pdr
reach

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

[engines]
bmc: abc bmc3 -c
merged: abc scorr; dc2; bmc3 -c
pdr: abc pdr
reach: abc bmc3 -c

[script]
read_slang -G MARK_BA=1 -G CONTROL=1 -G RESPONSE=1 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_control.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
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
reach: chformal -remove c:*p7_response_*
reach: chformal -assert2assume c:* c:*w_retrain_start %d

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
