# Forwarded slice pipeline against a serial read-modify-write at 4 QPs in 2 banks, proved
# unbounded by property-directed reachability. With two rows a bank no read can meet a full
# write-back buffer, so qpc_slice_8qp.sby repeats the proof with 4 rows a bank.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang rcz_pkg.sv rcz_ram_sp.sv rcz_qpc_slice.sv rcz_qpc_slice_proof.sv --top rcz_qpc_slice_proof -G NUM_QP=4
prep -top rcz_qpc_slice_proof

[files]
../rtl/rcz_pkg.sv
../rtl/rcz_ram_sp.sv
../rtl/rcz_qpc_slice.sv
rcz_qpc_slice_proof.sv
