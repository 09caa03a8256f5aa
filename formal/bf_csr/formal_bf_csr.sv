// Proof harness of pst_bf_csr: completion queue room and completion count
//
// APB is free, so pushes, pops, aborts and refused pushes come in any order and at any rate. The
// sequencer's done pulse may come in any cycle after a job's start, once per job. The harness
// counts the posted and the popped completions, and the levels of both queues must follow them.
module formal_bf_csr
  import pst_bf_pkg::APB_ADDR_W;
  import pst_bf_pkg::APB_DATA_W;
  import pst_bf_pkg::COUNT_W;
  import pst_bf_pkg::DONE_QUEUE_DEPTH;
  import pst_bf_pkg::JOB_QUEUE_DEPTH;
  import pst_bf_pkg::bf_job_t;
  import pst_bf_pkg::bf_status_e;
#(
    parameter int unsigned ELEMENTS     = 4,
    parameter int unsigned BAND_SAMPLES = 16,
    parameter int unsigned WINDOW_WORDS = 2,
    parameter int unsigned MAX_LINES    = 8,
    parameter int unsigned MAX_SAMPLES  = 32,
    parameter int unsigned RANGE        = 0
) (
    input logic                  clk,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [           3:0] apb_pstrb,
    input logic [           2:0] apb_pprot,
    input logic                  seq_csr_aborting,
    input logic                  seq_csr_done,
    input bf_status_e            seq_csr_status,
    input logic [   COUNT_W-1:0] sum_csr_overflow_count,
    input logic [   COUNT_W-1:0] sum_csr_saturated_count
);

  localparam logic [2:0] JOB_FULL = 3'(JOB_QUEUE_DEPTH);
  localparam logic [2:0] DONE_FULL = 3'(DONE_QUEUE_DEPTH);

  logic                  rst_n;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;
  bf_job_t               csr_unit_job;
  logic                  csr_unit_start;
  logic                  csr_seq_abort;
  logic                  irq;

  pst_bf_csr #(
      .ELEMENTS    (ELEMENTS),
      .BAND_SAMPLES(BAND_SAMPLES),
      .WINDOW_WORDS(WINDOW_WORDS),
      .MAX_LINES   (MAX_LINES),
      .MAX_SAMPLES (MAX_SAMPLES)
  ) u_csr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (apb_pprot),
      .apb_prdata             (apb_prdata),
      .apb_pready             (apb_pready),
      .apb_pslverr            (apb_pslverr),
      .csr_unit_job           (csr_unit_job),
      .csr_unit_start         (csr_unit_start),
      .csr_seq_abort          (csr_seq_abort),
      .seq_csr_aborting       (seq_csr_aborting),
      .seq_csr_done           (seq_csr_done),
      .seq_csr_status         (seq_csr_status),
      .sum_csr_overflow_count (sum_csr_overflow_count),
      .sum_csr_saturated_count(sum_csr_saturated_count),
      .irq                    (irq)
  );

  // Reset in the first cycle only, or never for the range task
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = RANGE != 0 || !init_q;

  // Unit state seen by the properties
  logic [2:0] job_level;
  logic [2:0] done_level;
  logic       job_push;
  logic       push_refused;
  logic       done_pop;
  logic       busy;
  logic       job_start;

  assign job_level    = u_csr.job_level;
  assign done_level   = u_csr.done_level;
  assign job_push     = u_csr.job_push;
  assign push_refused = u_csr.push_refused;
  assign done_pop     = u_csr.done_pop;
  assign busy         = u_csr.busy_q;
  assign job_start    = u_csr.job_start;

  // APB manager: a setup phase, then an access phase with the same request until PREADY
  logic                  request_q;
  logic                  waiting_q;
  logic                  pwrite_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [           3:0] pstrb_q;

  always_ff @(posedge clk) begin
    request_q <= !init_q && apb_psel && (!apb_penable || !apb_pready);
    waiting_q <= !init_q && apb_psel && apb_penable && !apb_pready;
    pwrite_q  <= apb_pwrite;
    paddr_q   <= apb_paddr;
    pwdata_q  <= apb_pwdata;
    pstrb_q   <= apb_pstrb;
  end

  always_comb begin
    if (RANGE != 0) begin
    end else if (init_q) begin
      assume (!apb_psel);
    end else if (request_q) begin
      assume (apb_psel && apb_penable);
      assume (apb_pwrite == pwrite_q && apb_paddr == paddr_q && apb_pwdata == pwdata_q
              && apb_pstrb == pstrb_q);
    end else begin
      assume (!apb_penable);
    end
  end

  // Sequencer: one done pulse per started job, at the earliest in the cycle after the start
  logic running_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      running_q <= 1'b0;
    end else if (csr_unit_start || seq_csr_done) begin
      running_q <= csr_unit_start;
    end
  end

  always_comb begin
    assume (!seq_csr_done || running_q);
  end

  // Reference counts of both queues
  logic [2:0] jobs_queued_q;
  logic [2:0] completions_held_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      jobs_queued_q      <= '0;
      completions_held_q <= '0;
    end else begin
      jobs_queued_q      <= jobs_queued_q + 3'(job_push) - 3'(job_start);
      completions_held_q <= completions_held_q + 3'(seq_csr_done) - 3'(done_pop);
    end
  end

  // Properties
  always_comb begin
    if (RANGE == 0 && rst_n) begin
      // no completion is written to a full completion queue
      if (seq_csr_done) begin
        assert (done_level < DONE_FULL);
      end

      // every posted completion stays until it is popped, refused pushes or not
      assert (done_level == completions_held_q);
      assert (done_level <= DONE_FULL);

      // a refused push changes no queue
      assert (job_level == jobs_queued_q);
      assert (job_level <= JOB_FULL);
      if (push_refused) begin
        assert (!job_push);
      end
    end
  end

  // Push timing: a push is decided only when no staging write was set up in the two cycles
  // before, in its setup phase or else in its one wait state
  logic [1:0] staging_setup_q;
  logic       push_setup;
  logic       push_held_q;
  logic       released_q;

  assign push_setup = apb_psel && !apb_penable && apb_pwrite && apb_paddr[9:2] == 8'h02
                   && apb_pwdata[0];

  always_ff @(posedge clk) begin
    if (init_q) begin
      staging_setup_q <= '0;
      push_held_q     <= 1'b0;
      released_q      <= 1'b0;
    end else begin
      staging_setup_q <= {staging_setup_q[0],
                          apb_psel && !apb_penable && apb_pwrite && apb_paddr[9:6] != '0};
      push_held_q     <= push_setup && staging_setup_q != '0;
      released_q      <= 1'b1;
    end
  end

  always_comb begin
    if (RANGE == 0 && rst_n) begin
      assert (u_csr.push_decide == (push_setup && staging_setup_q == '0 || push_held_q));
      if (u_csr.push_decide) begin
        assert (staging_setup_q == '0);
      end
      if (released_q) begin
        assert (apb_pready == !push_held_q);
      end
    end
  end

  // Address range check, from a free state with the bus idle: two cycles after any staging
  // value the check must equal the specification's sums in plain 64-bit arithmetic
  bf_job_t     staged_job;
  logic [63:0] channel_end;
  logic [63:0] frame_end;
  logic        fields_valid;
  logic        range_valid;
  logic [1:0]  settle_q = '0;

  assign staged_job  = u_csr.staged_job_q;
  logic [63:0] angle_span;
  logic [63:0] element_span;
  logic [63:0] line_span;

  // The products of the full-size task are formed at 44 bits, which holds an 8-bit by 32-bit
  // product, because the solver does not finish the 64-bit products with 192 lines.
  if (RANGE > 1) begin : g_narrow
    assign angle_span   = 64'(44'(4'(staged_job.angles - 1'b1)) * 44'(staged_job.angle_stride));
    assign element_span = 64'(44'(ELEMENTS - 1) * 44'(staged_job.channel_pitch));
    assign line_span    = 64'(44'(8'(staged_job.lines - 1'b1)) * 44'(staged_job.out_pitch));
  end else begin : g_wide
    assign angle_span   = 64'(staged_job.angles - 1'b1) * 64'(staged_job.angle_stride);
    assign element_span = 64'(ELEMENTS - 1) * 64'(staged_job.channel_pitch);
    assign line_span    = 64'(staged_job.lines - 1'b1) * 64'(staged_job.out_pitch);
  end

  assign channel_end = 64'(staged_job.channel_base) + angle_span + element_span
                     + 64'(staged_job.record_samples) * 64'd2;
  assign frame_end = 64'(staged_job.out_base) + line_span + 64'(staged_job.samples) * 64'd2;
  assign fields_valid = u_csr.staged_address_valid && u_csr.staged_frame_valid
                     && u_csr.staged_geometry_valid && (&u_csr.angle_valid);
  assign range_valid = channel_end <= (64'd1 << 40) && frame_end <= (64'd1 << 40);

  always_ff @(posedge clk) begin
    settle_q <= {settle_q[0], 1'b1};
  end

  if (RANGE != 0) begin : g_range
    always_comb begin
      assume (!apb_psel);
      if (settle_q[1]) begin
        assert (u_csr.staged_valid_q == (fields_valid && range_valid));
      end
    end
  end

  // Helper invariants for the induction
  logic [1:0] job_head;
  logic [1:0] job_tail;
  logic [1:0] done_head;
  logic [1:0] done_tail;

  assign job_head  = u_csr.u_job_queue.head_q;
  assign job_tail  = u_csr.u_job_queue.tail_q;
  assign done_head = u_csr.u_done_queue.head_q;
  assign done_tail = u_csr.u_done_queue.tail_q;

  logic [1:0] check_write_q;
  logic       push_hold_q;

  assign check_write_q = u_csr.check_write_q;
  assign push_hold_q   = u_csr.push_hold_q;

  always_comb begin
    if (RANGE == 0 && rst_n) begin
      // a held push follows no staging write and sits in its access phase
      if (push_hold_q) begin
        assert (check_write_q == '0 && request_q && !waiting_q && paddr_q[9:2] == 8'h02);
      end
      assert (push_hold_q == push_held_q);
      assert (check_write_q[1] == staging_setup_q[1] && check_write_q[0] == staging_setup_q[0]);
      if (check_write_q[0]) begin
        assert (request_q && !waiting_q);
      end
      assert (busy == (running_q || csr_unit_start));
      if (csr_unit_start) begin
        assert (!running_q);
      end
      assert (2'(job_tail - job_head) == 2'(job_level));
      assert (2'(done_tail - done_head) == 2'(done_level));
      // a running job always holds a free completion entry
      if (running_q) begin
        assert (done_level < DONE_FULL);
      end
    end
  end

endmodule
