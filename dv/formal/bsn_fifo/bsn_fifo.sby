# bsn_fifo: occupancy, flags and data order at a non-power-of-two and a power-of-two depth.
[tasks]
d3
d4

[options]
mode prove

[engines]
abc pdr

[script]
d3: read_slang bsn_fifo.sv bsn_fifo_formal.sv --top bsn_fifo_formal -G DEPTH=3
d4: read_slang bsn_fifo.sv bsn_fifo_formal.sv --top bsn_fifo_formal -G DEPTH=4
prep -top bsn_fifo_formal

[files]
../../../rtl/common/bsn_fifo.sv
bsn_fifo_formal.sv
