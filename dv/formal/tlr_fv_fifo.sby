[tasks]
depth1
depth3
depth4
depth5
reach

[options]
timeout 900
depth1: mode prove
depth1: depth 2
depth3: mode prove
depth3: depth 2
depth4: mode prove
depth4: depth 2
depth5: mode prove
depth5: depth 2
reach: mode bmc
reach: depth 12
reach: expect fail

[engines]
smtbmc yices

[script]
depth1: read_slang -G DEPTH=1 --top tlr_fv_fifo rtl/tlr_fifo.v dv/formal/tlr_fv_fifo.sv
depth3: read_slang -G DEPTH=3 --top tlr_fv_fifo rtl/tlr_fifo.v dv/formal/tlr_fv_fifo.sv
depth4: read_slang -G DEPTH=4 --top tlr_fv_fifo rtl/tlr_fifo.v dv/formal/tlr_fv_fifo.sv
depth5: read_slang -G DEPTH=5 --top tlr_fv_fifo rtl/tlr_fifo.v dv/formal/tlr_fv_fifo.sv
reach: read_slang -G DEPTH=3 --top tlr_fv_fifo rtl/tlr_fifo.v dv/formal/tlr_fv_fifo.sv
prep -top tlr_fv_fifo
# Map the storage to exactly DEPTH words. The solver's array would hold a word
# for every index value and hide a write past the last entry.
memory_map
depth1: chformal -remove c:w_*
depth3: chformal -remove c:w_*
depth4: chformal -remove c:w_*
depth5: chformal -remove c:w_*
reach: chformal -assert -remove c:* c:w_wrapped_order %d

[files]
rtl/tlr_fifo.v ../../rtl/tlr_fifo.v
dv/formal/tlr_fv_fifo.sv tlr_fv_fifo.sv
