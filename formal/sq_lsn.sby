# No new Send past the LSN, bookkeeping: every row the modify stage hands the segmenter holds
# the QP's current generation, an SSN and start count that every WQE start since the row
# reset has stepped (none lost, none counted twice), and the LSN and oldest incomplete WQE of
# the QP's last current-generation progress. With sq_lsn_gate.sby this gives that a Send
# starts only within the LSN the QP had when its visit read the row, or as the credit probe.
# The modify stage runs at 4 QPs under the scheduler's admission rules for commands, loads and
# write-backs (restated in the harness), with a segmenter model that sq_lsn_gate.sby proves
# the segmenter follows and any other op with any payload. The forwarded slice is replaced by
# the serial read-modify-write that qpc_slice.sby proves it equal to, because the solvers did
# not finish with the 24-bit SSN and LSN fields through its forwarding paths. Left out: an LSN
# that moves on while a visit runs, which only widens the limit because the tracker never
# moves it back; the simulation checker compares starts with the newest LSN. Proved unbounded
# by k-induction of depth 6 (depth 3 is enough).

[options]
mode prove
depth 6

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
