-F models.f
rcz_tb_spec_pkg.sv
rcz_tb_ref.sv
rcz_tb_sw.sv
rcz_tb_env.sv
tests/rcz_tb_test_pkg.sv
tests/rcz_tb_tests_traffic_pkg.sv
tests/rcz_tb_tests_reset_pkg.sv
tests/rcz_tb_tests_faults_pkg.sv
tests/rcz_tb_tests_perf_pkg.sv
tests/rcz_tb_tests_errors_pkg.sv
tests/rcz_tb_tests_modes_pkg.sv
tests/rcz_tb_tests_recovery_pkg.sv
tests/rcz_tb_tests_fix_pkg.sv
tests/rcz_tb_tests_cover_pkg.sv
tests/rcz_tb_tests_review_pkg.sv
tests/rcz_tb_tests_flush_pkg.sv
tests/rcz_tb_tests_sched_pkg.sv
tests/rcz_tb_tests_checks_pkg.sv
tests/rcz_tb_tests_hold_pkg.sv
tests/rcz_tb_tests_wrap_pkg.sv
tests/rcz_tb_tests_rev_errq_pkg.sv
tests/rcz_tb_tests_rev_abort_pkg.sv
tests/rcz_tb_tests_rev_pool_pkg.sv
tests/rcz_tb_tests_rev_pool2_pkg.sv
tests/rcz_tb_tests_rev_tagage_pkg.sv
tests/rcz_tb_tests_rev_txhold_pkg.sv
tests/rcz_tb_tests_rresp_wait_pkg.sv
tests/rcz_tb_tests_probe2_pkg.sv
tests/rcz_tb_tests_rev_small_pkg.sv
tests/rcz_tb_tests_rev_hold_pkg.sv
tests/rcz_tb_tests_rev_reset_pkg.sv
tests/rcz_tb_tests_probe1_pkg.sv
tests/rcz_tb_tests_rev_late_pkg.sv
tests/rcz_tb_tests_rev_three_pkg.sv
tests/rcz_tb_tests_probe3_pkg.sv
tests/rcz_tb_tests_fetcherr_pkg.sv
tests/rcz_tb_tests_readpool_pkg.sv
tests/rcz_tb_tests_bcast_pkg.sv
tests/rcz_tb_tests_rev_four_pkg.sv
tests/rcz_tb_tests_pkg.sv
rcz_tb_frame_monitor.sv
rcz_tb_rx_mux.sv
tb_top.sv
