[tasks]
prove
prove_ba
control
reach

[options]
# The reach task finds its witness at step 124 in about 470 s, so it gets the
# usual limit to stay clear of a loaded machine.
prove: timeout 600
prove_ba: timeout 600
control: timeout 600
reach: timeout 900
prove: mode prove
prove: depth 4
prove_ba: mode prove
prove_ba: depth 4
control: mode prove
control: depth 4
reach: mode bmc
reach: depth 128
reach: expect fail

[engines]
prove: smtbmc bitwuzla
prove_ba: smtbmc bitwuzla
control: smtbmc bitwuzla
reach: abc scorr; dc2; bmc3 -c

[script]
prove: read_slang -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
prove_ba: read_slang -G MARK_AB=0 -G MARK_BA=1 -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
control: read_slang -G MARK_BA=1 -G CONTROL=1 -G RETRY_TIMEOUT=8 -G INIT_TIMEOUT=28 -G HOLDOFF_RESET=16 -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_control.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
reach: read_slang -D MARK_GUIDE -I rtl --top tlr_fv_mark dv/formal/quiet/tlr_crc32_beat.v dv/formal/quiet/tlr_secded_enc.v dv/formal/quiet/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_tx.v rtl/tlr_rbuf.v rtl/tlr_rx.v rtl/tlr_lrsm.v rtl/tlr_rrsm.v rtl/tlr_init.v rtl/tlr_csr.v rtl/tlr_top.v dv/formal/quiet/fakeram7_256x256.v dv/formal/quiet/fakeram7_256x32.v dv/formal/tlr_fv_channel.sv dv/formal/tlr_fv_two_end.sv dv/formal/tlr_fv_mark_end.sv dv/formal/tlr_fv_mark_flow.sv dv/formal/tlr_fv_mark.sv
prep -top tlr_fv_mark
flatten
memory_map
opt_clean
setundef -zero -init
opt_dff
opt_clean
opt -fast
prove: chformal -remove c:w_* c:*.w_*
prove_ba: chformal -remove c:w_* c:*.w_*
control: chformal -remove c:w_* c:*.w_*
reach: chformal -assert -remove c:* c:*w_mark_after_wrap %d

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
dv/formal/tlr_fv_mark_end.sv tlr_fv_mark_end.sv
dv/formal/tlr_fv_mark_flow.sv tlr_fv_mark_flow.sv
dv/formal/tlr_fv_control.sv tlr_fv_control.sv
dv/formal/tlr_fv_mark.sv tlr_fv_mark.sv
