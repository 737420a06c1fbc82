# bsn_async_fifo: pointer protocol, occupancy, gray code, read-side hold rule, integrity and order,
# with both clocks free (full proofs, pdr), at DEPTH 4 and the shipped DEPTH 8. WIDTH 1 (the
# wrapper's default) suffices: the cell never looks at the data, and the tracked word may differ
# from every other word.
# cover_d4 is a reachability check, not a proof: it shows that full and empty can be high together.
[tasks]
d4 proofs
d8 proofs
cover_d4

[options]
proofs: mode prove
cover_d4: mode cover
cover_d4: depth 20
multiclock on

[engines]
proofs: abc pdr
cover_d4: smtbmc yices

[script]
d4: read_slang bsn_sync_2ff.sv bsn_async_fifo.sv bsn_async_fifo_formal.sv -G DEPTH=4
cover_d4: read_slang bsn_sync_2ff.sv bsn_async_fifo.sv bsn_async_fifo_formal.sv -G DEPTH=4
d8: read_slang bsn_sync_2ff.sv bsn_async_fifo.sv bsn_async_fifo_formal.sv -G DEPTH=8
prep -top bsn_async_fifo_formal

[files]
../../../rtl/common/bsn_sync_2ff.sv
../../../rtl/common/bsn_async_fifo.sv
bsn_async_fifo_formal.sv
