// Test list of the two-engine testbench

package rcz_tb_tests_pkg;

  import rcz_tb_test_pkg::*;
  import rcz_tb_tests_traffic_pkg::*;
  import rcz_tb_tests_reset_pkg::*;
  import rcz_tb_tests_faults_pkg::*;
  import rcz_tb_tests_perf_pkg::*;
  import rcz_tb_tests_errors_pkg::*;
  import rcz_tb_tests_modes_pkg::*;
  import rcz_tb_tests_recovery_pkg::*;
  import rcz_tb_tests_fix_pkg::*;
  import rcz_tb_tests_cover_pkg::*;
  import rcz_tb_tests_review_pkg::*;
  import rcz_tb_tests_flush_pkg::*;
  import rcz_tb_tests_sched_pkg::*;
  import rcz_tb_tests_checks_pkg::*;
  import rcz_tb_tests_hold_pkg::*;
  import rcz_tb_tests_wrap_pkg::*;
  import rcz_tb_tests_rev_errq_pkg::*;
  import rcz_tb_tests_rev_abort_pkg::*;
  import rcz_tb_tests_rev_pool_pkg::*;
  import rcz_tb_tests_rev_pool2_pkg::*;
  import rcz_tb_tests_rev_tagage_pkg::*;
  import rcz_tb_tests_rev_txhold_pkg::*;
  import rcz_tb_tests_rresp_wait_pkg::*;
  import rcz_tb_tests_probe2_pkg::*;
  import rcz_tb_tests_rev_small_pkg::*;
  import rcz_tb_tests_rev_hold_pkg::*;
  import rcz_tb_tests_rev_reset_pkg::*;
  import rcz_tb_tests_probe1_pkg::*;
  import rcz_tb_tests_rev_late_pkg::*;
  import rcz_tb_tests_rev_three_pkg::*;
  import rcz_tb_tests_probe3_pkg::*;
  import rcz_tb_tests_fetcherr_pkg::*;
  import rcz_tb_tests_readpool_pkg::*;

  // The test of a name; the verification plan's names are accepted too
  function automatic rcz_tb_test create_test(string name);
    case (name)
      "send_write_read_basic": begin
        test_send_write_read_basic test = new();
        return test;
      end
      "many_qps": begin
        test_many_qps test = new();
        return test;
      end
      "psn_wrap": begin
        test_psn_wrap test = new();
        return test;
      end
      "exception_stream": begin
        test_exception_stream test = new();
        return test;
      end
      "random_traffic": begin
        test_random_traffic test = new();
        return test;
      end
      "mixed_order": begin
        test_mixed_order test = new();
        return test;
      end
      "pool_blocked": begin
        test_pool_blocked test = new();
        return test;
      end
      "lost_final_ack": begin
        test_lost_final_ack test = new();
        return test;
      end
      "reset_mid_traffic": begin
        test_reset_mid_traffic test = new();
        return test;
      end
      "first_cycle_after_reset": begin
        test_first_cycle_after_reset test = new();
        return test;
      end
      "modify_err_16_inflight", "err_flush_16": begin
        test_modify_err_16_inflight test = new();
        return test;
      end
      "nak_third_of_five": begin
        test_nak_third_of_five test = new();
        return test;
      end
      "lost_read_response": begin
        test_lost_read_response test = new();
        return test;
      end
      "lost_final_ack_timeout": begin
        test_lost_final_ack_timeout test = new();
        return test;
      end
      "random_faults": begin
        test_random_faults test = new();
        return test;
      end
      "host_err_discard": begin
        test_host_err_discard test = new();
        return test;
      end
      "modify_err_nak_race": begin
        test_modify_err_nak_race test = new();
        return test;
      end
      "perf_4k_64qp", "perf_write4k_64qp": begin
        test_perf_4k_64qp test = new();
        return test;
      end
      "perf_64b_256qp", "perf_write64_256qp": begin
        test_perf_64b_256qp test = new();
        return test;
      end
      "perf_64b_1qp", "perf_write64_one_qp": begin
        test_perf_64b_1qp test = new();
        return test;
      end
      "perf_nak_retransmit", "perf_nak_latency": begin
        test_perf_nak_retransmit test = new();
        return test;
      end
      "host_err_wqe_fetch": begin
        test_host_err_wqe_fetch test = new();
        return test;
      end
      "host_err_payload": begin
        test_host_err_payload test = new();
        return test;
      end
      "host_err_responder": begin
        test_host_err_responder test = new();
        return test;
      end
      "host_err_write", "host_errors": begin
        test_host_err_write test = new();
        return test;
      end
      "remote_errors": begin
        test_remote_errors test = new();
        return test;
      end
      "retry_exhaustion": begin
        test_retry_exhaustion test = new();
        return test;
      end
      "sqd_drain": begin
        test_sqd_drain test = new();
        return test;
      end
      "rst_write_fence": begin
        test_rst_write_fence test = new();
        return test;
      end
      "modify_mid_frame": begin
        test_modify_mid_frame test = new();
        return test;
      end
      "qp_commands": begin
        test_qp_commands test = new();
        return test;
      end
      "qp_reuse": begin
        test_qp_reuse test = new();
        return test;
      end
      "inflight_fill": begin
        test_inflight_fill test = new();
        return test;
      end
      "retx_rob_full": begin
        test_retx_rob_full test = new();
        return test;
      end
      "slow_host": begin
        test_slow_host test = new();
        return test;
      end
      "read_stall_abort": begin
        test_read_stall_abort test = new();
        return test;
      end
      "retx_follower": begin
        test_retx_follower test = new();
        return test;
      end
      "perf_nak_loaded": begin
        test_perf_nak_loaded test = new();
        return test;
      end
      "late_ack_rewind": begin
        test_late_ack_rewind test = new();
        return test;
      end
      "read_double_timeout": begin
        test_read_double_timeout test = new();
        return test;
      end
      "rnr_pool_hold": begin
        test_rnr_pool_hold test = new();
        return test;
      end
      "reset_during_fetch": begin
        test_reset_during_fetch test = new();
        return test;
      end
      "rnr_multi_packet_send": begin
        test_rnr_multi_packet_send test = new();
        return test;
      end
      "long_visit_doorbell": begin
        test_long_visit_doorbell test = new();
        return test;
      end
      "err_pool_release": begin
        test_err_pool_release test = new();
        return test;
      end
      "review_pool_hold": begin
        test_review_pool_hold test = new();
        return test;
      end
      "review_pool_two_stuck": begin
        test_review_pool_two_stuck test = new();
        return test;
      end
      "review_reread_error": begin
        test_review_reread_error test = new();
        return test;
      end
      "review_two_read_errors": begin
        test_review_two_read_errors test = new();
        return test;
      end
      "rnr_release_walk": begin
        test_rnr_release_walk test = new();
        return test;
      end
      "lsn_release_walk": begin
        test_lsn_release_walk test = new();
        return test;
      end
      "sq_wrap": begin
        test_sq_wrap test = new();
        return test;
      end
      "flush_wait_send": begin
        test_flush_wait_send test = new();
        return test;
      end
      "flush_wait_recv": begin
        test_flush_wait_recv test = new();
        return test;
      end
      "flush_wait_error": begin
        test_flush_wait_error test = new();
        return test;
      end
      "flush_err_to_err": begin
        test_flush_err_to_err test = new();
        return test;
      end
      "flush_read_slot": begin
        test_flush_read_slot test = new();
        return test;
      end
      "flush_timer_expiry": begin
        test_flush_timer_expiry test = new();
        return test;
      end
      "drr_round_fairness": begin
        test_drr_round_fairness test = new();
        return test;
      end
      "drr_rewind_fairness": begin
        test_drr_rewind_fairness test = new();
        return test;
      end
      "read_then_responder_error": begin
        test_read_then_responder_error test = new();
        return test;
      end
      "read_then_access_error": begin
        test_read_then_access_error test = new();
        return test;
      end
      "read_abort_after_error": begin
        test_read_abort_after_error test = new();
        return test;
      end
      "broadcast_read_errors": begin
        test_broadcast_read_errors test = new();
        return test;
      end
      "tag_wrap_cqe_stall": begin
        test_tag_wrap_cqe_stall test = new();
        return test;
      end
      "tag_wrap_recv_cqe": begin
        test_tag_wrap_recv_cqe test = new();
        return test;
      end
      "tag_wrap_read_fence": begin
        test_tag_wrap_read_fence test = new();
        return test;
      end
      "tag_wrap_modify_fence": begin
        test_tag_wrap_modify_fence test = new();
        return test;
      end
      "tag_wrap_ack_hold": begin
        test_tag_wrap_ack_hold test = new();
        return test;
      end
      "tagage_fill_drops": begin
        test_tagage_fill test = new("tagage_fill_drops", 1'b0);
        return test;
      end
      "tagage_fill_exceptions": begin
        test_tagage_fill test = new("tagage_fill_exceptions", 1'b1);
        return test;
      end
      "rresp_mac_hold_command": begin
        test_rresp_mac_hold_command test = new();
        return test;
      end
      "errq_command_tx_hold": begin
        test_errq_command_tx_hold test = new();
        return test;
      end
      "errq_modify_tx_hold": begin
        test_errq_modify_tx_hold test = new();
        return test;
      end
      "errq_drained_error_query": begin
        test_errq_drained_error_query test = new();
        return test;
      end
      "errq_modify_rst_race": begin
        test_errq_modify_rst_race test = new();
        return test;
      end
      "errq_every_qp": begin
        test_errq_every_qp test = new();
        return test;
      end
      "errq_generation_wrap": begin
        test_errq_generation_wrap test = new();
        return test;
      end
      "txhold_modify_response_hold": begin
        test_txhold_modify_response_hold test = new();
        return test;
      end
      "txhold_create_tx_hold": begin
        test_txhold_create_tx_hold test = new();
        return test;
      end
      "review_abort_last_frame": begin
        test_review_abort_last_frame test = new();
        return test;
      end
      "review_abort_psn_wrap": begin
        test_review_abort_psn_wrap test = new();
        return test;
      end
      "review_abort_cut_twice": begin
        test_review_abort_cut_twice test = new();
        return test;
      end
      "review_abort_several_qps": begin
        test_review_abort_several_qps test = new();
        return test;
      end
      "review_abort_modify": begin
        test_review_abort_modify test = new();
        return test;
      end
      "review_abort_stress": begin
        test_review_abort_stress test = new();
        return test;
      end
      "review_abort_read_error": begin
        test_review_abort_read_error test = new();
        return test;
      end
      "review_abort_queue_full": begin
        test_review_abort_queue_full test = new();
        return test;
      end
      "review_abort_slots_full": begin
        test_review_abort_slots_full test = new();
        return test;
      end
      "review_abort_slow_host": begin
        test_review_abort_slow_host test = new();
        return test;
      end
      "review_abort_modify_mid": begin
        test_review_abort_modify_mid test = new();
        return test;
      end
      "review_abort_dup_job": begin
        test_review_abort_dup_job test = new();
        return test;
      end
      "review_abort_error_nak": begin
        test_review_abort_error_nak test = new();
        return test;
      end
      "review_abort_command_wait": begin
        test_review_abort_command_wait test = new();
        return test;
      end
      "give_back_silent_fill": begin
        test_give_back_silent_fill test = new();
        return test;
      end
      "give_back_reread_parked": begin
        test_give_back_reread_parked test = new();
        return test;
      end
      "give_back_reset_list": begin
        test_give_back_reset_list test = new();
        return test;
      end
      "give_back_fetch_error": begin
        test_give_back_fetch_error test = new();
        return test;
      end
      "give_back_stress": begin
        test_give_back_stress test = new();
        return test;
      end
      "give_back_busy_qp": begin
        test_give_back_busy_qp test = new();
        return test;
      end
      "give_back_release_race": begin
        test_give_back_release_race test = new();
        return test;
      end
      "give_back_window_walk": begin
        test_give_back_window_walk test = new();
        return test;
      end
      "send_epoch_wrap": begin
        test_send_epoch_wrap test = new();
        return test;
      end
      "tracker_err_hold_query": begin
        test_tracker_err_hold_query test = new();
        return test;
      end
      "resp_ack_hold_command": begin
        test_resp_ack_hold_command test = new();
        return test;
      end
      "rsmall_stale_error_generation": begin
        test_rsmall_stale_error_generation test = new();
        return test;
      end
      "rsmall_ack_hold_command": begin
        test_rsmall_ack_hold_command test = new();
        return test;
      end
      "rsmall_recv_cqe_hold_command": begin
        test_rsmall_recv_cqe_hold_command test = new();
        return test;
      end
      "rsmall_flush_waiting_starts": begin
        test_rsmall_flush_waiting_starts test = new();
        return test;
      end
      "rsmall_cq_reset_hold": begin
        test_rsmall_cq_reset_hold test = new();
        return test;
      end
      "rsmall_retx_epoch_wrap": begin
        test_rsmall_retx_epoch_wrap test = new();
        return test;
      end
      "rsmall_epoch_wrap_idle": begin
        test_rsmall_epoch_wrap_idle test = new();
        return test;
      end
      "give_back_read_return": begin
        test_give_back_read_return test = new();
        return test;
      end
      "give_back_read_late_peer": begin
        test_give_back_read_late_peer test = new();
        return test;
      end
      "give_back_mark_wrap": begin
        test_give_back_mark_wrap test = new();
        return test;
      end
      "rhold_read_job_race": begin
        test_rhold_read_job_race test = new();
        return test;
      end
      "rhold_ack_entry_reset": begin
        test_rhold_ack_entry_reset test = new();
        return test;
      end
      "rhold_ack_fence_event": begin
        test_rhold_ack_fence_event test = new();
        return test;
      end
      "rhold_cq_reset_fence": begin
        test_rhold_cq_reset_fence test = new();
        return test;
      end
      "rhold_create_hold": begin
        test_rhold_create_hold test = new();
        return test;
      end
      "rhold_ack_build_race": begin
        test_rhold_ack_build_race test = new();
        return test;
      end
      "rhold_rq_fetch_hold": begin
        test_rhold_rq_fetch_hold test = new();
        return test;
      end
      "reread_error_release": begin
        test_reread_error_release test = new();
        return test;
      end
      "reread_error_two_wqes": begin
        test_reread_error_two_wqes test = new();
        return test;
      end
      "reread_error_two_started": begin
        test_reread_error_two_started test = new();
        return test;
      end
      "resp_ack_owed_modify": begin
        test_resp_ack_owed_modify test = new();
        return test;
      end
      "rsmall_fetch_error_generation": begin
        test_rsmall_fetch_error_generation test = new();
        return test;
      end
      "rsmall_response_error_generation": begin
        test_rsmall_response_error_generation test = new();
        return test;
      end
      "rsmall_recv_fetch_error_generation": begin
        test_rsmall_recv_fetch_error_generation test = new();
        return test;
      end
      "handover_hold_query": begin
        test_handover_hold_query test = new();
        return test;
      end
      "rreset_job_done_generation": begin
        test_rreset_job_done_generation test = new();
        return test;
      end
      "rreset_queued_job_generation": begin
        test_rreset_queued_job_generation test = new();
        return test;
      end
      "rreset_responder_job_generation": begin
        test_rreset_responder_job_generation test = new();
        return test;
      end
      "rreset_stale_discard_generation": begin
        test_rreset_stale_discard_generation test = new();
        return test;
      end
      "rreset_retx_error_generation": begin
        test_rreset_retx_error_generation test = new();
        return test;
      end
      "rreset_cut_discard_generation": begin
        test_rreset_cut_discard_generation test = new();
        return test;
      end
      "rreset_neighbour_resets": begin
        test_rreset_neighbour_resets test = new();
        return test;
      end
      "give_back_slow_peer": begin
        test_give_back_slow_peer test = new();
        return test;
      end
      "cmdhold_write": begin
        test_cmdhold test = new("cmdhold_write", HOLD_WRITE);
        return test;
      end
      "cmdhold_write_response": begin
        test_cmdhold test = new("cmdhold_write_response", HOLD_RESPONSE);
        return test;
      end
      "cmdhold_read_address": begin
        test_cmdhold test = new("cmdhold_read_address", HOLD_READ_ADDRESS);
        return test;
      end
      "cmdhold_read_data": begin
        test_cmdhold test = new("cmdhold_read_data", HOLD_READ_DATA);
        return test;
      end
      "cmdhold_mac_tx": begin
        test_cmdhold test = new("cmdhold_mac_tx", HOLD_MAC_TX);
        return test;
      end
      "handover_list_reset": begin
        test_handover_list_reset test = new();
        return test;
      end
      "rthree_reread_two_errors": begin
        test_rthree_reread_two_errors test = new();
        return test;
      end
      "rthree_read_limit_error": begin
        test_rthree_read_limit_error test = new();
        return test;
      end
      "rthree_read_limit_local": begin
        test_rthree_read_limit_local test = new();
        return test;
      end
      "rthree_give_back_read_held": begin
        test_rthree_give_back_read_held test = new();
        return test;
      end
      "rthree_give_back_read_gap": begin
        test_rthree_give_back_read_gap test = new();
        return test;
      end
      "rthree_give_back_read_timeout": begin
        test_rthree_give_back_read_timeout test = new();
        return test;
      end
      "rthree_give_back_read_modify": begin
        test_rthree_give_back_read_modify test = new();
        return test;
      end
      "rthree_read_table_stress": begin
        test_rthree_read_table_stress test = new();
        return test;
      end
      "rthree_job_modify_err": begin
        test_rthree_job_modify_err test = new();
        return test;
      end
      "rthree_queued_job_modify_err": begin
        test_rthree_queued_job_modify_err test = new();
        return test;
      end
      "readpool_stopped_reads": begin
        test_readpool_stopped_reads test = new();
        return test;
      end
      "readpool_idle_reads": begin
        test_readpool_idle_reads test = new();
        return test;
      end
      "readpool_slot_reuse": begin
        test_readpool_slot_reuse test = new();
        return test;
      end
      "readpool_modify_late": begin
        test_readpool_modify_late test = new();
        return test;
      end
      "readpool_slow_read": begin
        test_readpool_slow_read test = new();
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
