// Flush unit job queue checker binding

bind rcz_sq_flush rcz_fifo_chk #(
    .WIDTH($bits(flush_job_t)),
    .DEPTH(JobDepth)
) u_jobs_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(modify_flush_push_valid),
    .push_ready(job_push_ready),
    .push_data (modify_flush_push),
    .pop_valid (job_pop_valid),
    .pop_ready (job_pop_ready),
    .pop_data  (job_pop),
    .count     (job_count)
);
