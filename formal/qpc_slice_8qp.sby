# Forwarded slice pipeline against a serial read-modify-write at 8 QPs in 2 banks, proved
# unbounded by property-directed reachability. Four rows a bank let a buffered row wait while
# another row of its bank is written and let a read meet a full write-back buffer.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang rcz_pkg.sv rcz_ram_sp.sv rcz_qpc_slice.sv rcz_qpc_slice_proof.sv --top rcz_qpc_slice_proof -G NUM_QP=8
prep -top rcz_qpc_slice_proof

[files]
../rtl/rcz_pkg.sv
../rtl/rcz_ram_sp.sv
../rtl/rcz_qpc_slice.sv
rcz_qpc_slice_proof.sv
