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

  // Job queue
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

  rcz_fifo #(
      .WIDTH($bits(walk_pair_t)),
      .DEPTH(JobDepth)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(modify_walk_push_valid),
      .push_ready(job_push_ready),
      .push_data (modify_walk_push),
      .pop_valid (job_pop_valid),
      .pop_ready (job_pop_ready),
      .pop_data  (job_pop),
      .count     (job_count)
  );

  assign walk_sched_space = job_count <= ($clog2(JobDepth + 1))'(JobDepth - 3);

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
