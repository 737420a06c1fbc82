# bsn_async_fifo: pointer protocol, occupancy, gray code, read-side hold rule, integrity and order,
# with both clocks free (full proofs, pdr), at DEPTH 4 and the shipped DEPTH 8. WIDTH 1 (the
# wrapper's default) suffices: the cell never looks at the data, and the tracked word may differ
# from every other word.
[tasks]
d4
d8

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
d4: read_slang bsn_sync_2ff.sv bsn_async_fifo.sv bsn_async_fifo_formal.sv -G DEPTH=4
d8: read_slang bsn_sync_2ff.sv bsn_async_fifo.sv bsn_async_fifo_formal.sv -G DEPTH=8
prep -top bsn_async_fifo_formal

[files]
../../../rtl/common/bsn_sync_2ff.sv
../../../rtl/common/bsn_async_fifo.sv
bsn_async_fifo_formal.sv
