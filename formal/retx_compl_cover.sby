# Reachability of success completions of a Write, a Send and a Read, of a success after two
# earlier completions of the QP, of a flush and of a success for a WQE across the PSN wrap,
# searched to a depth of 12 cycles: reset, the first issue slot and the change to RTS take the
# first 3, and a start, its ACK and the 4 cycles to the completion queue follow. The flush is
# reached in step 7, the three success kinds in step 8 and the last two covers in step 9.

[options]
mode cover
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D RCZ_PSN_W=5 rcz_pkg.sv rcz_retx_pkg.sv rcz_fifo.sv rcz_retx_front.sv rcz_retx_ring.sv rcz_retx_step.sv rcz_retx_track.sv rcz_retx_emit.sv rcz_retx_compl_proof.sv --top rcz_retx_compl_proof
prep -top rcz_retx_compl_proof

[files]
../rtl/rcz_pkg.sv
../rtl/rcz_retx_pkg.sv
../rtl/rcz_fifo.sv
../rtl/rcz_retx_front.sv
../rtl/rcz_retx_ring.sv
../rtl/rcz_retx_step.sv
../rtl/rcz_retx_track.sv
../rtl/rcz_retx_emit.sv
rcz_retx_compl_proof.sv
