[tasks]
prove

[options]
timeout 900
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl --top tlr_fv_rbuf rtl/tlr_secded_enc.v rtl/tlr_secded_dec.v rtl/tlr_sram_sp.v rtl/tlr_fifo.v rtl/tlr_rbuf.v dv/formal/ram_open/fakeram7_256x256.v dv/formal/ram_open/fakeram7_256x32.v dv/formal/tlr_fv_rbuf.sv
prep -top tlr_fv_rbuf

[files]
rtl/tlr_defs.vh ../../rtl/tlr_defs.vh
rtl/tlr_secded_enc.v ../../rtl/tlr_secded_enc.v
rtl/tlr_secded_dec.v ../../rtl/tlr_secded_dec.v
rtl/tlr_sram_sp.v ../../rtl/tlr_sram_sp.v
rtl/tlr_fifo.v ../../rtl/tlr_fifo.v
rtl/tlr_rbuf.v ../../rtl/tlr_rbuf.v
dv/formal/ram_open/fakeram7_256x256.v ../../dv/formal/ram_open/fakeram7_256x256.v
dv/formal/ram_open/fakeram7_256x32.v ../../dv/formal/ram_open/fakeram7_256x32.v
dv/formal/tlr_fv_rbuf.sv ../../dv/formal/tlr_fv_rbuf.sv
