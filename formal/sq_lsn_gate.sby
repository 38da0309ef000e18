# No new Send past the LSN, at the segmenter: each Send WQE start is checked against the row
# its visit was loaded with and the tracker progress of the QP since. Its SSN is the loaded SSN
# plus the WQEs the visit started before it. It may start only if that SSN is not past the
# newest LSN, that is (SSN - LSN) mod 2^24 is 0 or at least 2^23, or as the single credit
# probe, when the newest oldest incomplete WQE equals the start count. The proof also shows the handshake that sq_lsn.sby assumes of the
# segmenter: loader, visit and one write-back that carries the visit's generation, SSN and
# start count, with no start once it is offered. Loads (any row, only into a free loader),
# aborts, pool reads and every output queue are free. That the loaded row holds the QP's
# current values is proved by sq_lsn.sby. Proved unbounded by property-directed reachability.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D RCZ_PSN_W=5 rcz_pkg.sv rcz_sq_pkg.sv rcz_ram_1r1w.sv rcz_fifo.sv rcz_tx_mark_fifo.sv rcz_sq_emit.sv rcz_sq_emit_proof.sv --top rcz_sq_emit_proof
prep -top rcz_sq_emit_proof

[files]
../rtl/rcz_pkg.sv
../rtl/rcz_sq_pkg.sv
../rtl/rcz_ram_1r1w.sv
../rtl/rcz_fifo.sv
../rtl/rcz_tx_mark_fifo.sv
../rtl/rcz_sq_emit.sv
rcz_sq_emit_proof.sv
