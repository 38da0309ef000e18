-F common.f
rcz_crc32_table_pkg.sv
rcz_tx_pkg.sv
rcz_rx_pkg.sv
rcz_resp_pkg.sv
rcz_retx_pkg.sv
rcz_sq_pkg.sv
rcz_icrc.sv
rcz_ipv4_csum.sv
rcz_dma_rd_split.sv
rcz_dma_rd_issue.sv
rcz_dma_rd_deliver.sv
rcz_dma_rd.sv
rcz_tx_epoch.sv
rcz_tx_arbiter.sv
rcz_tx_payload.sv
rcz_tx_sequencer.sv
rcz_tx_former.sv
rcz_tx_output.sv
rcz_tx_fence.sv
rcz_tx_build.sv
rcz_dma_wr.sv
rcz_cq.sv
rcz_rresp.sv
rcz_rx_ingress.sv
rcz_rx_classify.sv
rcz_rx_exc.sv
rcz_rx_disp.sv
rcz_rx_drain.sv
rcz_rx.sv
rcz_resp_decode.sv
rcz_resp_ring.sv
rcz_resp_fetch.sv
rcz_resp_modify.sv
rcz_resp_out.sv
rcz_resp.sv
rcz_qpc_rules.sv
rcz_qpc_freelist.sv
rcz_qpc_pending.sv
rcz_qpc_engine.sv
rcz_qpc.sv
rcz_csr.sv
rcz_retx_front.sv
rcz_retx_ring.sv
rcz_retx_step.sv
rcz_retx_track.sv
rcz_retx_address.sv
rcz_retx_emit.sv
rcz_retx_compl.sv
rcz_retx_timer.sv
rcz_retx.sv
rcz_sq_pool.sv
rcz_sq_fetch.sv
rcz_sq_walk.sv
rcz_sq_emit.sv
rcz_sq_flush.sv
rcz_sq_plan.sv
rcz_sq_modify.sv
rcz_sq_lists.sv
rcz_sq_sched.sv
rcz_top.sv
