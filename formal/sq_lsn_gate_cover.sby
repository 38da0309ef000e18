# Reachability of a Send within the LSN, of a credit probe past it, of a visit that stops at
# the LSN and of a Send after another WQE of the same visit, searched to a depth of 10 cycles:
# a load, the take and one wait for the slot read come before the first start, which is
# reached in step 3, and the last cover in step 4.

[options]
mode cover
depth 10

[engines]
smtbmc bitwuzla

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
