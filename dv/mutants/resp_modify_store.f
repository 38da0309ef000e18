../../rtl/rcz_pkg.sv
../../rtl/rcz_resp_pkg.sv
../../rtl/rcz_resp_modify.sv
rcz_resp_modify_store.sv
