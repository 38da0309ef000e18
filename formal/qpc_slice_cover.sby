# Reachability of a stalled read at a full write-back buffer and of the longest stall, at
# 8 QPs in 2 banks, searched to a depth of 30 cycles.

[options]
mode cover
depth 30

[engines]
smtbmc yices

[script]
read_slang rcz_pkg.sv rcz_ram_sp.sv rcz_qpc_slice.sv rcz_qpc_slice_proof.sv --top rcz_qpc_slice_proof -G NUM_QP=8
prep -top rcz_qpc_slice_proof

[files]
../rtl/rcz_pkg.sv
../rtl/rcz_ram_sp.sv
../rtl/rcz_qpc_slice.sv
rcz_qpc_slice_proof.sv
