[tasks]
bmc
cover

[options]
timeout 900
bmc: mode bmc
bmc: depth 32
cover: mode cover
cover: depth 32

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I rtl -I dv/formal --top tlr_fv_rx rtl/tlr_crc32_beat.v rtl/tlr_rx.v dv/formal/tlr_fv_rx.sv
prep -top tlr_fv_rx
flatten
memory_map
opt_clean
setundef -zero -init w:u_rx.in_data_reg w:u_rx.out_data_reg w:$memory\u_rx.hold_reg*
opt_dff
opt_clean

[files]
rtl/tlr_defs.vh ../../rtl/tlr_defs.vh
rtl/tlr_crc32_masks.vh ../../rtl/tlr_crc32_masks.vh
rtl/tlr_crc32_beat.v ../../rtl/tlr_crc32_beat.v
rtl/tlr_rx.v ../../rtl/tlr_rx.v
dv/formal/tlr_fv_crc32.vh ../../dv/formal/tlr_fv_crc32.vh
dv/formal/tlr_fv_rx.sv ../../dv/formal/tlr_fv_rx.sv
