# Modular PSN functions of the package at a 5-bit PSN against unwrapped integer counts.
# The harness has no state, so the proof covers every input and is complete at depth 1.

[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -D RCZ_PSN_W=5 rcz_pkg.sv rcz_psn_cmp_proof.sv --top rcz_psn_cmp_proof
prep -top rcz_psn_cmp_proof

[files]
../rtl/rcz_pkg.sv
rcz_psn_cmp_proof.sv
