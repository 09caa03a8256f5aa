// Assertions for pst_bf_csr
module pst_bf_csr_checker
  import pst_bf_pkg::APB_ADDR_W;
  import pst_bf_pkg::APB_DATA_W;
  import pst_bf_pkg::AXI_ADDR_W;
  import pst_bf_pkg::JOB_QUEUE_DEPTH;
  import pst_bf_pkg::DONE_QUEUE_DEPTH;
  import pst_bf_pkg::bf_job_t;
#(
    parameter int unsigned ELEMENTS = pst_bf_pkg::ELEMENTS
) (
    input logic clk,
    input logic rst_n,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    // Bits 1:0 of the address are ignored by the unit, and only the push bit of the data matters
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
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
    // Only the address fields take part in the range check
    /* verilator lint_off UNUSEDSIGNAL */
    input bf_job_t    staged_job_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       push_decide,
    input logic       job_push,
    input logic       push_refused,
    input logic       done_pop,
    input logic       job_start,
    input logic       busy_q,
    input logic [1:0] irq_status,
    input logic [1:0] irq_enable_q,
    input logic       clear_refused
);

  localparam logic [7:0] REG_CONTROL = 8'h02;
  localparam logic [2:0] JOB_FULL = 3'(JOB_QUEUE_DEPTH);
  localparam logic [2:0] DONE_FULL = 3'(DONE_QUEUE_DEPTH);

  localparam logic [63:0] ADDRESS_END = 64'd1 << AXI_ADDR_W;

  logic       out_of_reset_q;
  logic       running_q;
  logic       access_take;
  logic       upper_write;
  logic       push_setup;
  logic [1:0] upper_write_q;
  logic       push_held_q;
  logic [63:0] channel_end;
  logic [63:0] frame_end;
  logic        range_valid;

  // Reference ranges, in plain 64-bit arithmetic
  assign channel_end = 64'(staged_job_q.channel_base)
                     + 64'(staged_job_q.angles - 1'b1) * 64'(staged_job_q.angle_stride)
                     + 64'(ELEMENTS - 1) * 64'(staged_job_q.channel_pitch)
                     + 64'(staged_job_q.record_samples) * 64'd2;
  assign frame_end = 64'(staged_job_q.out_base)
                   + 64'(staged_job_q.lines - 1'b1) * 64'(staged_job_q.out_pitch)
                   + 64'(staged_job_q.samples) * 64'd2;
  assign range_valid = channel_end <= ADDRESS_END && frame_end <= ADDRESS_END;

  // Expected wait state
  assign access_take = apb_psel && (!apb_penable || !out_of_reset_q);
  assign upper_write = access_take && apb_pwrite && apb_paddr[9:6] != '0;
  assign push_setup  = access_take && apb_pwrite && apb_paddr[9:2] == REG_CONTROL && apb_pwdata[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_write_q <= '0;
      push_held_q   <= 1'b0;
    end else begin
      upper_write_q <= {upper_write_q[0], upper_write};
      push_held_q   <= push_setup && (upper_write_q != '0);
    end
  end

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
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> apb_pready == !push_held_q)
  else $error("pst_bf_csr: PREADY %b after the first cycle out of reset", apb_pready);

  a_push_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_decide == (push_setup && upper_write_q == '0 || push_held_q))
  else $error("pst_bf_csr: push decided outside its setup phase or its wait state");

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

  a_push_range :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> range_valid)
  else $error("pst_bf_csr: push accepted with records ending at %h or frame at %h", channel_end,
              frame_end);

  a_refuse_range :
  assert property (@(posedge clk) disable iff (!rst_n) push_decide && !range_valid |-> push_refused)
  else $error("pst_bf_csr: push past 2^40 not refused");

  a_push_or_refuse :
  assert property (@(posedge clk) disable iff (!rst_n) !(job_push && push_refused))
  else $error("pst_bf_csr: push both accepted and refused");

  a_post_room :
  assert property (@(posedge clk) disable iff (!rst_n) seq_csr_done |-> done_level < DONE_FULL)
  else $error("pst_bf_csr: completion written to a full completion queue");

  a_done_level_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> done_level == $past(
      done_level
  ) + 3'($past(
      seq_csr_done
  )) - 3'($past(
      done_pop
  )))
  else $error("pst_bf_csr: completion queue level does not follow posts and pops");

  a_job_level_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> job_level == $past(
      job_level
  ) + 3'($past(
      job_push
  )) - 3'($past(
      job_start
  )))
  else $error("pst_bf_csr: job queue level does not follow pushes and starts");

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
