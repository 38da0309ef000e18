# Post Send outside RTS and SQD: a doorbell whose QP is in neither state leaves the producer
# index and is reported refused (the modify stage's event push and the lists' refused strobe),
# and a doorbell in RTS or SQD takes its index. The real forwarded slice, the modify stage and
# the lists run at 4 QPs in 2 banks against a per-QP reference of state and producer index
# that only broadcasts and posted doorbells change, and every op kind with any payload and
# every segmenter, pool and fetch input is free. Left out: the scheduler's own admission,
# which refuses QP 0, QP 1 and QPNs past the table without a slice op, and the event FIFO
# behind the push; the simulation checker covers both. Proved unbounded by property-directed
# reachability with abstraction.

[options]
mode prove

[engines]
abc pdr -t

[script]
read_slang -D RCZ_PSN_W=5 rcz_pkg.sv rcz_sq_pkg.sv rcz_ram_sp.sv rcz_fifo.sv rcz_qpc_slice.sv rcz_sq_plan.sv rcz_sq_modify.sv rcz_sq_lists.sv rcz_sq_post_proof.sv --top rcz_sq_post_proof -G NUM_QP=4
prep -top rcz_sq_post_proof

[files]
../rtl/rcz_pkg.sv
../rtl/rcz_sq_pkg.sv
../rtl/rcz_ram_sp.sv
../rtl/rcz_fifo.sv
../rtl/rcz_qpc_slice.sv
../rtl/rcz_sq_plan.sv
../rtl/rcz_sq_modify.sv
../rtl/rcz_sq_lists.sv
rcz_sq_post_proof.sv
