# Top-level tests of the two-engine testbench
#
# Each test runs dv/top/tb.f with top module tb_top, once per seed, in its own folder under
# $(BUILD_DIR)/test/top. A run passes on exit 0 with the word PASS and without the word FAIL in
# its output; the capture check needs scapy and tshark.

TOP_LIST ?= dv/top/tb.f
TOP_MODULE := tb_top

# Both engines start from a random two-state state drawn from the run's seed; empty runs four-state
TOP_DUT ?= rcz_top
TOP_TIMEOUT ?= 3600
TOP_SEEDS ?= 1 2

# Directed and random tests, then the performance measurements
TOP_TESTS := \
  send_write_read_basic \
  many_qps \
  psn_wrap \
  exception_stream \
  random_traffic \
  mixed_order \
  pool_blocked \
  lost_final_ack \
  reset_mid_traffic \
  first_cycle_after_reset \
  modify_err_16_inflight \
  nak_third_of_five \
  lost_read_response \
  lost_final_ack_timeout \
  random_faults \
  host_err_wqe_fetch \
  host_err_payload \
  host_err_responder \
  host_err_write \
  remote_errors \
  retry_exhaustion \
  sqd_drain \
  rst_write_fence \
  modify_mid_frame \
  qp_commands \
  qp_reuse \
  inflight_fill \
  retx_rob_full \
  slow_host \
  read_stall_abort \
  retx_follower \
  late_ack_rewind \
  read_double_timeout \
  rnr_pool_hold \
  reset_during_fetch \
  rnr_multi_packet_send \
  long_visit_doorbell \
  err_pool_release \
  host_err_discard \
  modify_err_nak_race \
  review_pool_hold \
  rnr_release_walk \
  lsn_release_walk \
  sq_wrap \
  flush_wait_send \
  flush_wait_recv \
  flush_wait_error \
  drr_round_fairness \
  drr_rewind_fairness \
  read_then_responder_error \
  read_then_access_error \
  flush_err_to_err \
  flush_read_slot \
  flush_timer_expiry \
  review_pool_two_stuck \
  review_reread_error \
  review_two_read_errors \
  read_abort_after_error \
  broadcast_read_errors \
  tag_wrap_cqe_stall \
  tag_wrap_recv_cqe \
  tag_wrap_read_fence \
  tag_wrap_modify_fence \
  tag_wrap_ack_hold \
  errq_command_tx_hold \
  errq_modify_tx_hold \
  errq_drained_error_query \
  errq_every_qp \
  errq_modify_rst_race \
  errq_generation_wrap \
  review_abort_last_frame \
  review_abort_psn_wrap \
  review_abort_cut_twice \
  review_abort_several_qps \
  review_abort_modify \
  review_abort_modify_mid \
  review_abort_dup_job \
  review_abort_error_nak \
  review_abort_command_wait \
  review_abort_stress \
  review_abort_read_error \
  review_abort_queue_full \
  review_abort_slots_full \
  review_abort_slow_host \
  give_back_silent_fill \
  give_back_reread_parked \
  give_back_fetch_error \
  give_back_busy_qp \
  give_back_release_race \
  give_back_window_walk \
  give_back_read_return \
  give_back_stress \
  give_back_read_late_peer \
  give_back_mark_wrap \
  handover_hold_query \
  tagage_fill_drops \
  tagage_fill_exceptions \
  txhold_modify_response_hold \
  txhold_create_tx_hold \
  rresp_mac_hold_command \
  send_epoch_wrap \
  tracker_err_hold_query \
  resp_ack_hold_command \
  rsmall_stale_error_generation \
  rsmall_ack_hold_command \
  rsmall_recv_cqe_hold_command \
  rsmall_flush_waiting_starts \
  rsmall_cq_reset_hold \
  rsmall_retx_epoch_wrap \
  rsmall_epoch_wrap_idle \
  rhold_read_job_race \
  rhold_ack_entry_reset \
  rhold_ack_fence_event \
  rhold_ack_build_race \
  rhold_cq_reset_fence \
  rhold_create_hold \
  rhold_rq_fetch_hold \
  reread_error_release \
  resp_ack_owed_modify \
  rsmall_fetch_error_generation \
  rsmall_response_error_generation \
  rsmall_recv_fetch_error_generation \
  rreset_job_done_generation \
  rreset_queued_job_generation \
  rreset_responder_job_generation \
  rreset_stale_discard_generation \
  rreset_retx_error_generation \
  rreset_cut_discard_generation \
  rreset_neighbour_resets \
  give_back_slow_peer \
  handover_list_reset \
  rthree_reread_two_errors \
  rthree_read_limit_error \
  rthree_read_limit_local \
  rthree_give_back_read_held \
  rthree_give_back_read_gap \
  rthree_give_back_read_timeout \
  rthree_give_back_read_modify \
  rthree_read_table_stress \
  rthree_job_modify_err \
  rthree_queued_job_modify_err \
  cmdhold_write \
  cmdhold_write_response \
  cmdhold_read_address \
  cmdhold_read_data \
  cmdhold_mac_tx \
  reread_error_two_wqes \
  reread_error_two_started \
  readpool_stopped_reads \
  readpool_idle_reads \
  readpool_slot_reuse \
  readpool_modify_late \
  readpool_slow_read \
  bcast_start_modify_err \
  bcast_start_error_query \
  rfour_sqd_start_drained \
  rfour_err_start_ring \
  rfour_rst_start_rts \
  rfour_sqd_give_back_rts
TOP_PERF_TESTS := \
  perf_4k_64qp \
  perf_64b_256qp \
  perf_64b_1qp \
  perf_nak_retransmit \
  perf_nak_loaded

# Seeds of each test; random tests get more, measurements one
$(foreach test,$(TOP_TESTS),$(eval top_seeds.$(test) := $(TOP_SEEDS)))
top_seeds.random_traffic := 1 2 3 4 5 6
top_seeds.random_faults := 1 2 3 4
top_seeds.drr_rewind_fairness := 1 2 3 4
top_seeds.review_abort_stress := 1 2 3 4
top_seeds.give_back_slow_peer := 1
$(foreach test,$(TOP_PERF_TESTS),$(eval top_seeds.$(test) := 1))
top_seeds.perf_nak_loaded := 1 2

# The longest runs, under make test and under coverage, come first in every list of runs, because
# make starts jobs in the order of its lists and one of them started last would end the run alone
TOP_LONG_TESTS := give_back_slow_peer give_back_read_late_peer errq_every_qp give_back_stress give_back_release_race rnr_release_walk perf_4k_64qp \
  perf_64b_256qp tag_wrap_ack_hold tag_wrap_modify_fence drr_rewind_fairness tag_wrap_read_fence \
  tag_wrap_recv_cqe perf_64b_1qp tag_wrap_cqe_stall perf_nak_loaded
TOP_ORDER := $(filter $(TOP_TESTS) $(TOP_PERF_TESTS),$(TOP_LONG_TESTS)) \
  $(filter-out $(TOP_LONG_TESTS),$(TOP_TESTS) $(TOP_PERF_TESTS))

TOP_ARGS = +pcap_check=$(CURDIR)/dv/top/pcap_check.py
TOP_RESULTS :=

# Run one top-level test at one seed
define top_run_rule
$(BUILD_DIR)/test/top/$1.$2/result: FORCE
	@echo "test: top $1 seed $2"
	@mkdir -p $(BUILD_DIR)/test/top/$1.$2
	@cd $(BUILD_DIR)/test/top/$1.$2 && \
	timeout $(TOP_TIMEOUT) $(call SIM_CMD,$(CURDIR)/$(TOP_LIST),$(TOP_MODULE),$2,,+test=$1 +tb_seed=$2 $(TOP_ARGS),$(TOP_DUT)) \
	  > run.log 2>&1; \
	status=$$$$?; \
	if [ $$$$status -eq 124 ]; then echo "timed out after $(TOP_TIMEOUT) s" >> run.log; fi; \
	if [ $$$$status -eq 0 ] && grep -qw PASS run.log && ! grep -qw FAIL run.log; then result=PASS; else result=FAIL; tail -n 20 run.log; fi; \
	echo $$$$result > result; \
	echo "$$$$result top $1 seed $2, exit $$$$status, log $(BUILD_DIR)/test/top/$1.$2/run.log"
TOP_RESULTS += $(BUILD_DIR)/test/top/$1.$2/result
endef

$(foreach test,$(TOP_ORDER),$(foreach seed,$(top_seeds.$(test)),$(eval $(call top_run_rule,$(test),$(seed)))))

# The parameter ends, each with every other parameter at its default, passed to both engines
TOP_PARAM_ENDS := NUM_QP=64 NUM_QP=4096 PMTU_MAX=256 PMTU_MAX=4096 WQE_INFLIGHT=4 WQE_INFLIGHT=64
TOP_PARAM_TESTS := random_faults inflight_fill qp_commands drr_round_fairness review_pool_two_stuck \
  give_back_silent_fill

# Run one top-level test with one parameter override at one seed
define top_param_rule
$(BUILD_DIR)/test/top/$1.$(subst =,-,$2).$3/result: FORCE
	@echo "test: top $1 $2 seed $3"
	@mkdir -p $(BUILD_DIR)/test/top/$1.$(subst =,-,$2).$3
	@cd $(BUILD_DIR)/test/top/$1.$(subst =,-,$2).$3 && \
	timeout $(TOP_TIMEOUT) $(call SIM_CMD,$(CURDIR)/$(TOP_LIST),$(TOP_MODULE),$3,$2,+test=$1 +tb_seed=$3 $(TOP_ARGS),$(TOP_DUT)) \
	  > run.log 2>&1; \
	status=$$$$?; \
	if [ $$$$status -eq 124 ]; then echo "timed out after $(TOP_TIMEOUT) s" >> run.log; fi; \
	if [ $$$$status -eq 0 ] && grep -qw PASS run.log && ! grep -qw FAIL run.log; then result=PASS; else result=FAIL; tail -n 20 run.log; fi; \
	echo $$$$result > result; \
	echo "$$$$result top $1 $2 seed $3, exit $$$$status, log $(BUILD_DIR)/test/top/$1.$(subst =,-,$2).$3/run.log"
TOP_RESULTS += $(BUILD_DIR)/test/top/$1.$(subst =,-,$2).$3/result
endef

$(foreach test,$(TOP_PARAM_TESTS),$(foreach set,$(TOP_PARAM_ENDS),$(foreach seed,$(TOP_SEEDS),$(eval $(call top_param_rule,$(test),$(set),$(seed))))))

# The give-back list test needs more rounds than the list has entries, so it runs where the
# list is smallest
$(foreach seed,$(TOP_SEEDS),$(eval $(call top_param_rule,give_back_reset_list,NUM_QP=64,$(seed))))

# The Read address table stress runs where the ring holds more WQEs than Reads may be outstanding
$(foreach seed,$(TOP_SEEDS),$(eval $(call top_param_rule,rthree_read_table_stress,WQE_INFLIGHT=64,$(seed))))

# The Read pool tests fill the pool with a count of QPs that depends on WQE_INFLIGHT, so they
# run at both of its ends as well
$(foreach test,readpool_stopped_reads readpool_idle_reads,$(foreach set,WQE_INFLIGHT=4 WQE_INFLIGHT=64,\
  $(foreach seed,$(TOP_SEEDS),$(eval $(call top_param_rule,$(test),$(set),$(seed))))))

# Every top-level run; make test depends on this list
.PHONY: test-top
test-top: $(TOP_RESULTS)
	@cat $(TOP_RESULTS) | awk '/^PASS$$/ { passed++ } /^FAIL$$/ { failed++ } \
	  END { printf "top: %d passed, %d failed\n", passed, failed; exit failed > 0 }'

# One target per performance figure, named as in the verification plan
.PHONY: perf-write4k-64qp perf-write64-256qp perf-write64-one-qp perf-nak-latency
perf-write4k-64qp: $(BUILD_DIR)/test/top/perf_4k_64qp.1/result
perf-write64-256qp: $(BUILD_DIR)/test/top/perf_64b_256qp.1/result
perf-write64-one-qp: $(BUILD_DIR)/test/top/perf_64b_1qp.1/result
perf-nak-latency: $(BUILD_DIR)/test/top/perf_nak_retransmit.1/result
perf-write4k-64qp perf-write64-256qp perf-write64-one-qp perf-nak-latency:
	@grep -h "target" $(patsubst %/result,%/run.log,$<) || true
	@grep -qx PASS $<
