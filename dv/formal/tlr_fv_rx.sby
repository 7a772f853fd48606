[tasks]
bmc
reach

[options]
timeout 900
mode bmc
bmc: depth 24
reach: depth 24
reach: expect fail

[engines]
abc bmc3

[script]
read_slang -I rtl -I dv/formal --top tlr_fv_rx rtl/tlr_crc32_beat.v rtl/tlr_rx.v dv/formal/tlr_fv_rx.sv
prep -top tlr_fv_rx
flatten
memory_map
opt_clean
setundef -zero -init w:u_rx.in_data_reg w:u_rx.out_data_reg w:$memory\u_rx.hold_reg*
opt_dff
opt_clean
bmc: chformal -remove c:w_*
reach: chformal -assert -remove c:* c:w_* %d

[files]
rtl/tlr_defs.vh ../../rtl/tlr_defs.vh
rtl/tlr_crc32_masks.vh ../../rtl/tlr_crc32_masks.vh
dv/formal/tlr_fv_crc32.vh ../../dv/formal/tlr_fv_crc32.vh
rtl/tlr_crc32_beat.v ../../rtl/tlr_crc32_beat.v
rtl/tlr_rx.v ../../rtl/tlr_rx.v
dv/formal/tlr_fv_rx.sv ../../dv/formal/tlr_fv_rx.sv
