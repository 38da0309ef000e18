# Responder commits: the expected PSN of every QP, carried through the forwarded slice and
# the modify stage, against a reference that only configuration and commits change, at a
# 5-bit PSN and 4 QPs in 2 banks, proved unbounded by property-directed reachability.
# Abstraction (-t) leaves out the row fields that cannot reach the properties, refining as
# needed, which keeps the run to about two minutes.

[options]
mode prove

[engines]
abc pdr -t

[script]
read_slang -D RCZ_PSN_W=5 rcz_pkg.sv rcz_resp_pkg.sv rcz_ram_sp.sv rcz_qpc_slice.sv rcz_resp_modify.sv rcz_resp_proof.sv --top rcz_resp_proof -G NUM_QP=4
prep -top rcz_resp_proof

[files]
../rtl/rcz_pkg.sv
../rtl/rcz_resp_pkg.sv
../rtl/rcz_ram_sp.sv
../rtl/rcz_qpc_slice.sv
../rtl/rcz_resp_modify.sv
rcz_resp_proof.sv
