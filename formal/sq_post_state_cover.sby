# Reachability of doorbell refusals in RST, INIT and RTR, of a second post in SQD and of a
# refusal in ERR right behind the state change that took the QP there from RTS after a post,
# at 4 QPs in 2 banks, searched to a depth of 12 cycles: reset and the 2-cycle sweep take the
# first 3, an op reaches the modify stage 2 cycles after issue, and the last cover is reached
# in step 8.

[options]
mode cover
depth 12

[engines]
smtbmc bitwuzla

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
