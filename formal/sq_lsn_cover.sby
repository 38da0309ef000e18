# Reachability of a second visit of a QP after WQE starts, and of one after progress that
# followed them, searched to a depth of 16 cycles: each visit needs a load op, the take, a
# start, the end and the write-back through the modify stage, and both are reached in step
# 10.

[options]
mode cover
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D RCZ_PSN_W=5 rcz_pkg.sv rcz_sq_pkg.sv rcz_sq_plan.sv rcz_sq_modify.sv rcz_sq_lsn_proof.sv --top rcz_sq_lsn_proof -G NUM_QP=4
prep -top rcz_sq_lsn_proof

[files]
../rtl/rcz_pkg.sv
../rtl/rcz_sq_pkg.sv
../rtl/rcz_sq_plan.sv
../rtl/rcz_sq_modify.sv
rcz_sq_lsn_proof.sv
