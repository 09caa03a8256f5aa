// Assertions for pst_csr
module pst_csr_checker
  import pst_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,

    input pst_job_t csr_unit_job,
    input logic     csr_unit_start,
    input logic     csr_unit_abort,
    input logic     rdma_csr_error,
    input logic     wdma_csr_error,
    input logic     irq,

    input logic [3:0] job_level,
    input logic [3:0] done_level,
    input logic       job_push,
    input logic       push_refused,
    input logic       job_post,
    input logic       done_pop,
    input logic       busy_q,
    input logic       aborting_q,
    input logic [2:0] irq_status,
    input logic [2:0] irq_enable_q,
    input logic       clear_aborted,
    input logic       clear_refused
);

  localparam logic [5:0] REG_PUSH = 6'h10;
  localparam int unsigned JOB_FULL = JOB_QUEUE_DEPTH;
  localparam int unsigned DONE_FULL = DONE_QUEUE_DEPTH;

  logic running_q;
  logic out_of_reset_q;

  // First cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Job bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (csr_unit_start || job_post) begin
      running_q <= csr_unit_start;
    end
  end

  // The assertions sample rst_n for disable iff, which the unit also uses as its asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !apb_pready && !apb_pslverr && apb_prdata == '0 && !irq
               && !csr_unit_start && !csr_unit_abort)
  else $error("pst_csr: output active in reset");

  // APB requester rules
  a_apb_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel)
  else $error("pst_csr: PENABLE without PSEL");

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("pst_csr: setup phase not followed by an access phase");

  a_apb_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !(apb_penable && apb_pready)
    |=> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && (!apb_pwrite || $stable(
      apb_pwdata
  )))
  else $error("pst_csr: APB request changed before completion");

  // APB completer rules
  a_apb_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> apb_pready)
  else $error("pst_csr: PREADY low outside reset");

  a_apb_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_pslverr |-> apb_psel && apb_penable && apb_pready)
  else $error("pst_csr: PSLVERR outside an access phase");

  a_apb_error_on_push :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_pslverr |-> apb_pwrite && apb_paddr[7:2] == REG_PUSH)
  else $error("pst_csr: PSLVERR on an access other than a push");

  a_apb_read_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(apb_psel && apb_penable && apb_pready && !apb_pwrite) |-> apb_prdata == '0)
  else $error("pst_csr: PRDATA not zero outside a read");

  // Queue levels
  a_job_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) job_level <= 4'(JOB_FULL))
  else $error("pst_csr: job queue level %0d", job_level);

  a_done_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) done_level <= 4'(DONE_FULL))
  else $error("pst_csr: completion queue level %0d", done_level);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_level < 4'(JOB_FULL))
  else $error("pst_csr: push into a full job queue");

  a_push_or_refuse :
  assert property (@(posedge clk) disable iff (!rst_n) !(job_push && push_refused))
  else $error("pst_csr: push both accepted and refused");

  a_post_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_post |-> done_level < 4'(DONE_FULL))
  else $error("pst_csr: post into a full completion queue");

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) done_pop |-> done_level != '0)
  else $error("pst_csr: pop of an empty completion queue");

  a_done_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> done_level == $past(
      done_level
  ) + 4'($past(
      job_post
  )) - 4'($past(
      done_pop
  )))
  else $error("pst_csr: completion level moved without a post or pop");

  // Start
  a_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) csr_unit_start |-> $past(
      !busy_q && job_level != '0 && done_level < 4'(DONE_FULL)
  ))
  else $error("pst_csr: start without an idle sequencer, a job and completion room");

  a_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    !busy_q && job_level != '0 && done_level < 4'(DONE_FULL) |=> csr_unit_start)
  else $error("pst_csr: runnable job not started");

  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_unit_start |=> !csr_unit_start)
  else $error("pst_csr: start longer than one cycle");

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q && !csr_unit_start |-> $stable(
      csr_unit_job
  ))
  else $error("pst_csr: active job changed while running");

  // Abort
  a_abort_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) csr_unit_abort |-> busy_q)
  else $error("pst_csr: abort without a running job");

  a_abort_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy_q && !job_post && (rdma_csr_error || wdma_csr_error) |=> csr_unit_abort)
  else $error("pst_csr: error not followed by abort");

  a_abort_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_unit_abort && !job_post |=> csr_unit_abort)
  else $error("pst_csr: abort dropped before the post");

  a_abort_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) job_post |=> !csr_unit_abort)
  else $error("pst_csr: abort held after the post");

  // One completion per started job
  a_start_not_running :
  assert property (@(posedge clk) disable iff (!rst_n) csr_unit_start |-> !running_q)
  else $error("pst_csr: start while a job runs");

  a_post_running :
  assert property (@(posedge clk) disable iff (!rst_n) job_post |-> running_q)
  else $error("pst_csr: post without a started job");

  a_busy_matches :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q == (running_q || csr_unit_start))
  else $error("pst_csr: busy does not match the started job");

  // Interrupt
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status & irq_enable_q)
  ))
  else $error("pst_csr: irq is not the registered OR of enabled causes");

  a_pending_matches :
  assert property (@(posedge clk) disable iff (!rst_n) irq_status[0] == (done_level != '0))
  else $error("pst_csr: completion pending does not match the level");

  a_aborted_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
    irq_status[1] && !clear_aborted |=> irq_status[1])
  else $error("pst_csr: job aborted bit lost");

  a_refused_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
    irq_status[2] && !clear_refused |=> irq_status[2])
  else $error("pst_csr: push refused bit lost");

  a_aborted_event :
  assert property (@(posedge clk) disable iff (!rst_n) job_post && aborting_q |=> irq_status[1])
  else $error("pst_csr: aborted post did not set the job aborted bit");

  a_refused_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_refused |=> irq_status[2] && apb_pslverr)
  else $error("pst_csr: refused push did not set the bit and PSLVERR");

  a_aborted_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !irq_status[1] ##1 irq_status[1] |-> $past(
      job_post && aborting_q
  ))
  else $error("pst_csr: job aborted bit set without an aborted post");

  a_refused_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !irq_status[2] ##1 irq_status[2] |-> $past(
      push_refused
  ))
  else $error("pst_csr: push refused bit set without a refused push");

  /* verilator lint_on SYNCASYNCNET */

endmodule
