// Send scheduler slot walker

module rcz_sq_walk
  import rcz_pkg::*;
  import rcz_sq_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       modify_walk_push_valid,
    input  walk_pair_t modify_walk_push,
    output logic       walk_sched_space,
    output logic       walk_pool_valid,
    output slot_t      walk_pool_slot,
    input  logic       pool_walk_ready,
    input  slot_t      pool_walk_link,
    output logic       walk_sched_done_valid,
    input  logic       sched_walk_done_ready,
    output qpn_t       walk_sched_done_qpn,
    output slot_t      walk_sched_done_next,
    output logic       walk_sched_idle
);

  localparam int JobDepth = 16;
  localparam int DoneDepth = 4;

  typedef struct packed {
    qpn_t  qpn;
    slot_t next;
  } walk_done_t;

  // Job queue, with the push one cycle behind the modify stage
  logic job_push_valid_q;
  walk_pair_t job_push_q;
  logic job_fifo_push;
  logic job_fifo_valid;
  walk_pair_t job_fifo_pop;
  logic [$clog2(JobDepth+1)-1:0] job_taken;
  logic job_pop_valid;
  logic job_pop_ready;
  walk_pair_t job_pop;
  logic [$clog2(JobDepth+1)-1:0] job_count;

  // Walk in progress
  logic active_q;
  logic report_q;
  qpn_t qpn_q;
  slot_t slot_q;
  slot_count_t remaining_q;
  walk_job_t second_q;

  logic last_step;
  logic step;
  logic finish;
  logic load;
  walk_job_t load_job;
  logic load_empty_report;

  // Reports wait in their own queue, so the walker keeps draining jobs while a report waits
  // for its op, and that op finds job space again
  logic done_push_valid;
  logic done_push_ready;
  walk_done_t done_push;
  walk_done_t done_pop;

  // Space is reserved for every op in flight before it issues
  /* verilator lint_off UNUSEDSIGNAL */
  logic job_push_ready;
  logic [$clog2(DoneDepth+1)-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the job push, because the modify stage decides it late in the cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_push_valid_q <= 1'b0;
    end else begin
      job_push_valid_q <= modify_walk_push_valid;
    end
  end

  // Load the job every cycle, so the late push decides nothing but the valid flag
  always_ff @(posedge clk) begin
    job_push_q <= modify_walk_push;
  end

  // Offer the registered job while the queue is empty, so the walker takes it in the same
  // cycle as without the register. It enters the queue only if the walker does not take it.
  assign job_pop_valid = job_fifo_valid || job_push_valid_q;
  assign job_pop = job_fifo_valid ? job_fifo_pop : job_push_q;
  assign job_fifo_push = job_push_valid_q && (job_fifo_valid || !job_pop_ready);

  rcz_fifo #(
      .WIDTH($bits(walk_pair_t)),
      .DEPTH(JobDepth)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_fifo_push),
      .push_ready(job_push_ready),
      .push_data (job_push_q),
      .pop_valid (job_fifo_valid),
      .pop_ready (job_pop_ready),
      .pop_data  (job_fifo_pop),
      .count     (job_count)
  );

  // Space for the three ops that may push before the next issue, beside the registered job
  assign job_taken = job_count + ($clog2(JobDepth + 1))'(job_push_valid_q);
  assign walk_sched_space = job_taken <= ($clog2(JobDepth + 1))'(JobDepth - 3);

  // Take the held second job, then the next pair
  assign load = !active_q && (second_q.valid || job_pop_valid) && done_push_ready;
  assign job_pop_ready = !active_q && !second_q.valid && done_push_ready;
  always_comb begin
    if (second_q.valid) begin
      load_job = second_q;
    end else if (job_pop.first.valid) begin
      load_job = job_pop.first;
    end else begin
      load_job = job_pop.second;
    end
  end
  assign load_empty_report = load && load_job.valid && (load_job.count == '0) && load_job.report;

  // Free one slot per cycle along the chain; the last one waits for room for its report
  assign walk_pool_valid = active_q && !(last_step && report_q && !done_push_ready);
  assign walk_pool_slot = slot_q;
  assign last_step = remaining_q == slot_count_t'(1);
  assign step = walk_pool_valid && pool_walk_ready;
  assign finish = step && last_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      second_q <= '0;
    end else begin
      if (load) begin
        active_q <= load_job.valid && (load_job.count != '0);
        if (second_q.valid) begin
          second_q <= '0;
        end else if (job_pop.first.valid) begin
          second_q <= job_pop.second;
        end
      end else if (finish) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      report_q <= load_job.report;
      qpn_q <= load_job.qpn;
      slot_q <= load_job.start;
      remaining_q <= load_job.count;
    end else if (step) begin
      slot_q <= pool_walk_link;
      remaining_q <= remaining_q - 1'b1;
    end
  end

  // Report the slot after the last one freed
  always_comb begin
    done_push_valid = (finish && report_q) || load_empty_report;
    if (load_empty_report) begin
      done_push = '{qpn: load_job.qpn, next: load_job.start};
    end else begin
      done_push = '{qpn: qpn_q, next: pool_walk_link};
    end
  end

  rcz_fifo #(
      .WIDTH($bits(walk_done_t)),
      .DEPTH(DoneDepth)
  ) u_done (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(done_push_valid),
      .push_ready(done_push_ready),
      .push_data (done_push),
      .pop_valid (walk_sched_done_valid),
      .pop_ready (sched_walk_done_ready),
      .pop_data  (done_pop),
      .count     (done_count)
  );

  assign walk_sched_done_qpn = done_pop.qpn;
  assign walk_sched_done_next = done_pop.next;
  assign walk_sched_idle = !active_q && !second_q.valid && !job_pop_valid && !walk_sched_done_valid;

endmodule
