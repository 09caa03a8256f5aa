// Assertions for pst_bf_csr
module pst_bf_csr_checker
  import pst_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    // Bits 1:0 of the address are ignored by the unit
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [APB_ADDR_W-1:0] apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,

    input bf_job_t csr_unit_job,
    input logic    csr_unit_start,
    input logic    csr_seq_abort,
    input logic    seq_csr_done,
    input logic    irq,

    input logic [2:0] job_level,
    input logic [2:0] done_level,
    input logic       job_push,
    input logic       push_refused,
    input logic       done_pop,
    input logic       busy_q,
    input logic [1:0] irq_status,
    input logic [1:0] irq_enable_q,
    input logic       clear_refused
);

  localparam logic [7:0] REG_CONTROL = 8'h02;
  localparam logic [2:0] JOB_FULL = 3'(JOB_QUEUE_DEPTH);
  localparam logic [2:0] DONE_FULL = 3'(DONE_QUEUE_DEPTH);

  logic out_of_reset_q;
  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (csr_unit_start || seq_csr_done) begin
      running_q <= csr_unit_start;
    end
  end

  // The assertions sample rst_n for disable iff, which the unit also uses as its asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !apb_pready && !apb_pslverr && apb_prdata == '0 && !irq
               && !csr_unit_start && !csr_seq_abort)
  else $error("pst_bf_csr: output active in reset");

  // APB completer
  a_apb_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> apb_pready)
  else $error("pst_bf_csr: PREADY low after the first cycle out of reset");

  a_apb_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_pslverr |-> apb_psel && apb_penable && apb_pready)
  else $error("pst_bf_csr: PSLVERR outside an access phase");

  a_apb_error_on_push :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_pslverr |-> apb_pwrite && apb_paddr[9:2] == REG_CONTROL)
  else $error("pst_bf_csr: PSLVERR on an access other than a push");

  a_apb_read_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(apb_psel && apb_penable && apb_pready && !apb_pwrite) |-> apb_prdata == '0)
  else $error("pst_bf_csr: PRDATA not zero outside a read");

  a_refused_answer :
  assert property (@(posedge clk) disable iff (!rst_n) push_refused |=> apb_pslverr)
  else $error("pst_bf_csr: refused push without PSLVERR");

  // Queues
  a_job_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) job_level <= JOB_FULL)
  else $error("pst_bf_csr: job queue level %0d", job_level);

  a_done_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) done_level <= DONE_FULL)
  else $error("pst_bf_csr: completion queue level %0d", done_level);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_level < JOB_FULL)
  else $error("pst_bf_csr: push into a full job queue");

  a_push_or_refuse :
  assert property (@(posedge clk) disable iff (!rst_n) !(job_push && push_refused))
  else $error("pst_bf_csr: push both accepted and refused");

  a_post_room :
  assert property (@(posedge clk) disable iff (!rst_n) seq_csr_done |-> done_level < DONE_FULL)
  else $error("pst_bf_csr: completion written to a full completion queue");

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) done_pop |-> done_level != '0)
  else $error("pst_bf_csr: pop of an empty completion queue");

  // Start and abort
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_unit_start |=> !csr_unit_start)
  else $error("pst_bf_csr: start longer than one cycle");

  a_start_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_unit_start |-> done_level < DONE_FULL && !running_q)
  else $error("pst_bf_csr: start with a job running or no completion room");

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && !csr_unit_start |-> $stable(
      csr_unit_job
  ))
  else $error("pst_bf_csr: running job changed");

  a_busy_matches :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q == (running_q || csr_unit_start))
  else $error("pst_bf_csr: busy does not match the started job");

  a_abort_running :
  assert property (@(posedge clk) disable iff (!rst_n) csr_seq_abort |-> running_q)
  else $error("pst_bf_csr: abort without a running job");

  // Interrupt
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status & irq_enable_q)
  ))
  else $error("pst_bf_csr: irq is not the registered OR of the enabled causes");

  a_pending_matches :
  assert property (@(posedge clk) disable iff (!rst_n) irq_status[0] == (done_level != '0))
  else $error("pst_bf_csr: completion pending does not match the level");

  a_refused_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
    irq_status[1] && !clear_refused |=> irq_status[1])
  else $error("pst_bf_csr: push refused bit lost");

  a_refused_set :
  assert property (@(posedge clk) disable iff (!rst_n) push_refused |=> irq_status[1])
  else $error("pst_bf_csr: refused push did not set the bit");

  /* verilator lint_on SYNCASYNCNET */

endmodule
