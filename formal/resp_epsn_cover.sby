# Reachability of Write and Send commits, of back-to-back commits on one QP and of a QP that
# commits its whole 5-bit PSN space, at 4 QPs in 2 banks, searched to a depth of 12 cycles:
# reset, the 2-cycle sweep, one configuration op and a run of Read commits of up to 8 packets
# each reach the last one in step 9.

[options]
mode cover
depth 12

[engines]
smtbmc bitwuzla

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
