// Proof harness of pst_bf_wdma: every line segment of a job is written once, in order, and the
// job's writes end within a bound after its last depth
//
// The harness plays the sequencer and the sum unit for one job of up to MAX_LINES lines and
// BANDS bands of 16 samples, started in the first cycle after reset. Groups of the last angle come in
// band and group order, each only with a credit, one depth per cycle, with up to GAP idle cycles
// before each group. AXI waits at most one cycle on AWREADY and WREADY, or never with STALL at
// zero, and answers a burst within two cycles of its last beat. A segment of 16 samples is one burst of two beats at this size, so
// the n-th write address must be the n-th segment of the frame, line by line within a band.
module formal_bf_wdma
  import pst_bf_pkg::AXI_ADDR_W;
  import pst_bf_pkg::AXI_DATA_W;
  import pst_bf_pkg::AXI_ID_W;
  import pst_bf_pkg::GROUP_LINES;
  import pst_bf_pkg::LINES_W;
  import pst_bf_pkg::bf_job_t;
  import pst_bf_pkg::bf_out_t;
#(
    parameter int unsigned BAND_SAMPLES = 16,
    parameter int unsigned MAX_LINES = 8,
    parameter int unsigned BANDS = 2,
    parameter int unsigned ABORT = 0,
    parameter int unsigned GAP = 0,
    parameter int unsigned STALL = 1,
    parameter int unsigned DRAIN_BOUND = 34,
    parameter int unsigned JOB_BOUND = 52
) (
    input logic                  clk,
    input bf_job_t               any_job,
    input logic                  any_abort,
    input logic                  any_depth,
    input logic [GROUP_LINES*pst_bf_pkg::OUT_W-1:0] any_sample,
    input logic                  axi_awready,
    input logic                  axi_wready,
    input logic                  axi_bvalid,
    input logic [AXI_ID_W-1:0]   axi_bid,
    input logic [           1:0] axi_bresp
);

  localparam int unsigned SEGMENT_BYTES = 2 * BAND_SAMPLES;
  localparam logic [AXI_ADDR_W-1:0] OUT_BASE = 40'h12_3456_7800;
  localparam int unsigned GROUPS = MAX_LINES / GROUP_LINES;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic                  rst_n;
  bf_job_t               csr_unit_job;
  logic                  csr_unit_start;
  logic                  seq_unit_abort;
  bf_out_t               sum_wdma_out;
  logic                  wdma_seq_credit;
  logic                  wdma_seq_error;
  logic                  wdma_seq_idle;
  logic                  axi_awvalid;
  logic [  AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [           7:0] axi_awlen;
  logic [           2:0] axi_awsize;
  logic [           1:0] axi_awburst;
  logic [           3:0] axi_awcache;
  logic [           2:0] axi_awprot;
  logic                  axi_wvalid;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [          15:0] axi_wstrb;
  logic                  axi_wlast;
  logic                  axi_bready;

  pst_bf_wdma #(
      .BAND_SAMPLES(BAND_SAMPLES)
  ) u_wdma (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_unit_job   (csr_unit_job),
      .csr_unit_start (csr_unit_start),
      .seq_unit_abort (seq_unit_abort),
      .sum_wdma_out   (sum_wdma_out),
      .wdma_seq_credit(wdma_seq_credit),
      .wdma_seq_error (wdma_seq_error),
      .wdma_seq_idle  (wdma_seq_idle),
      .axi_awvalid    (axi_awvalid),
      .axi_awready    (axi_awready),
      .axi_awid       (axi_awid),
      .axi_awaddr     (axi_awaddr),
      .axi_awlen      (axi_awlen),
      .axi_awsize     (axi_awsize),
      .axi_awburst    (axi_awburst),
      .axi_awcache    (axi_awcache),
      .axi_awprot     (axi_awprot),
      .axi_wvalid     (axi_wvalid),
      .axi_wready     (axi_wready),
      .axi_wdata      (axi_wdata),
      .axi_wstrb      (axi_wstrb),
      .axi_wlast      (axi_wlast),
      .axi_bvalid     (axi_bvalid),
      .axi_bready     (axi_bready),
      .axi_bid        (axi_bid),
      .axi_bresp      (axi_bresp)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Job: taken at its start and held until the harness sees it finished
  bf_job_t job_q;
  logic    busy_q;
  logic    feeding_q;
  logic    stopped_q;
  logic    finished;

  logic started_q;

  // One frame layout, in which a burst's address names its line and band. The layout is a
  // constant rather than an assumption, so that the address logic folds away.
  bf_job_t start_job;

  always_comb begin
    start_job           = any_job;
    start_job.out_base  = OUT_BASE;
    start_job.out_pitch = 32'd256;
  end

  assign csr_unit_start = !init_q && !started_q;
  assign csr_unit_job   = csr_unit_start ? start_job : job_q;

  always_comb begin
    if (csr_unit_start) begin
      assume (any_job.lines >= LINES_W'(1) && 32'(any_job.lines) <= MAX_LINES);
      assume (any_job.samples >= 12'(BAND_SAMPLES) && 32'(any_job.samples) <= BANDS * BAND_SAMPLES);
      assume (any_job.samples % 12'(BAND_SAMPLES) == '0);
    end
  end

  // Abort as the sequencer gives it: from an abort or the first error until the job ends
  logic abort_now;

  assign abort_now = busy_q && !csr_unit_start && (stopped_q || wdma_seq_error
                     || (ABORT != 0 && any_abort));
  assign seq_unit_abort = abort_now;

  always_comb begin
    if (ABORT == 0) begin
      assume (axi_bresp == RESP_OKAY);
    end
  end

  // Groups of the last angle in band and group order, each after a credit
  logic [1:0]         credits_q;
  logic [1:0]         band_q;
  logic [1:0]         group_q;
  logic [4:0]         depth_q;
  logic [1:0]         bands;
  logic [1:0]         groups;
  logic [LINES_W-1:0] first_line;
  logic               group_running_q;
  logic               depth_send;
  logic               group_begin;
  logic               group_end;

  assign bands  = 2'(job_q.samples / 12'(BAND_SAMPLES));
  assign groups = 2'((job_q.lines + LINES_W'(GROUP_LINES - 1)) / LINES_W'(GROUP_LINES));
  assign first_line = LINES_W'(group_q) * LINES_W'(GROUP_LINES);

  assign group_begin = feeding_q && !group_running_q && credits_q != '0 && !abort_now;
  assign depth_send  = any_depth && (group_running_q || group_begin);
  assign group_end   = depth_send && depth_q == 5'(BAND_SAMPLES - 1);

  always_comb begin
    sum_wdma_out            = '0;
    sum_wdma_out.valid      = depth_send;
    sum_wdma_out.depth      = 8'(depth_q);
    sum_wdma_out.first_line = first_line;
    sum_wdma_out.band       = 3'(band_q);
    sum_wdma_out.group_last = depth_q == 5'(BAND_SAMPLES - 1);
    sum_wdma_out.sample     = any_sample;
    for (int line = 0; line < GROUP_LINES; line++) begin
      sum_wdma_out.line_mask[line] = 32'(first_line) + line < 32'(job_q.lines);
    end
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      started_q       <= 1'b0;
      busy_q          <= 1'b0;
      feeding_q       <= 1'b0;
      stopped_q       <= 1'b0;
      credits_q       <= 2'd2;
      band_q          <= '0;
      group_q         <= '0;
      depth_q         <= '0;
      group_running_q <= 1'b0;
    end else if (csr_unit_start) begin
      started_q       <= 1'b1;
      job_q           <= start_job;
      busy_q          <= 1'b1;
      feeding_q       <= 1'b1;
      stopped_q       <= 1'b0;
      credits_q       <= 2'd2;
      band_q          <= '0;
      group_q         <= '0;
      depth_q         <= '0;
      group_running_q <= 1'b0;
    end else begin
      if (abort_now) begin
        stopped_q <= 1'b1;
      end
      if (finished) begin
        busy_q <= 1'b0;
      end
      credits_q <= credits_q - 2'(group_begin) + 2'(wdma_seq_credit);
      if (group_begin && !depth_send) begin
        group_running_q <= 1'b1;
      end
      if (depth_send) begin
        depth_q         <= group_end ? '0 : depth_q + 1'b1;
        group_running_q <= !group_end;
      end
      if (abort_now && !group_running_q && !depth_send) begin
        feeding_q <= 1'b0;
      end
      if (group_end) begin
        if (group_q == groups - 1'b1) begin
          group_q <= '0;
          if (band_q == bands - 1'b1) begin
            feeding_q <= 1'b0;
          end else begin
            band_q <= band_q + 1'b1;
          end
        end else begin
          group_q <= group_q + 1'b1;
        end
      end
    end
  end

  // Depths of a group back to back, and a group waits at most GAP cycles once it has a credit.
  // A group that runs when the job stops still finishes, as the sequencer lets it.
  logic [2:0] wait_q;

  always_ff @(posedge clk) begin
    if (init_q || depth_send) begin
      wait_q <= '0;
    end else if (group_begin && wait_q != 3'(GAP)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    if (group_running_q || (group_begin && wait_q == 3'(GAP))) begin
      assume (any_depth);
    end
  end

  assign finished = busy_q && !feeding_q && !group_running_q && wdma_seq_idle && !csr_unit_start;

  // AXI: responses only for bursts whose last beat has gone, in order
  logic [4:0] bursts_sent_q;
  logic       b_fire;

  assign b_fire = axi_bvalid && axi_bready;

  always_ff @(posedge clk) begin
    if (init_q) begin
      bursts_sent_q <= '0;
    end else begin
      bursts_sent_q <= bursts_sent_q + 5'(axi_wvalid && axi_wready && axi_wlast) - 5'(b_fire);
    end
  end

  logic aw_waiting_q;
  logic w_waiting_q;
  logic b_waiting_q;
  logic b_late_q;

  always_ff @(posedge clk) begin
    aw_waiting_q <= !init_q && axi_awvalid && !axi_awready;
    w_waiting_q  <= !init_q && axi_wvalid && !axi_wready;
    b_waiting_q  <= !init_q && bursts_sent_q != '0 && !b_fire;
    b_late_q     <= !init_q && b_waiting_q && bursts_sent_q != '0 && !b_fire;
  end

  always_comb begin
    assume (!axi_bvalid || bursts_sent_q != '0);
    if (aw_waiting_q || STALL == 0) begin
      assume (axi_awready);
    end
    if (w_waiting_q || STALL == 0) begin
      assume (axi_wready);
    end
    if (b_late_q && bursts_sent_q != '0) begin
      assume (axi_bvalid);
    end
  end

  // Expected segment of the next write address
  logic [AXI_ADDR_W-1:0] line_address_q;
  logic [AXI_ADDR_W-1:0] band_offset_q;
  logic [LINES_W-1:0]    next_line_q;
  logic [1:0]            next_band_q;
  logic                  frame_done_q;
  logic                  aw_fire;

  assign aw_fire = axi_awvalid && axi_awready;

  always_ff @(posedge clk) begin
    if (csr_unit_start) begin
      line_address_q <= OUT_BASE;
      band_offset_q  <= '0;
      next_line_q    <= '0;
      next_band_q    <= '0;
      frame_done_q   <= 1'b0;
    end else if (aw_fire) begin
      if (next_line_q == job_q.lines - 1'b1) begin
        line_address_q <= job_q.out_base;
        band_offset_q  <= band_offset_q + AXI_ADDR_W'(SEGMENT_BYTES);
        next_line_q    <= '0;
        next_band_q    <= next_band_q + 1'b1;
        frame_done_q   <= next_band_q == bands - 1'b1;
      end else begin
        line_address_q <= line_address_q + AXI_ADDR_W'(job_q.out_pitch);
        next_line_q    <= next_line_q + 1'b1;
      end
    end
  end

  // Cycles since the start and since the last depth of the job
  logic [7:0] drain_q;
  logic [7:0] cycle_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      cycle_q <= '0;
    end else if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (init_q || feeding_q || group_running_q) begin
      drain_q <= '0;
    end else if (busy_q && drain_q != '1) begin
      drain_q <= drain_q + 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (rst_n && busy_q) begin
      assert (drain_q <= 8'(DRAIN_BOUND));
      assert (cycle_q <= 8'(JOB_BOUND));
    end
    if (rst_n) begin
      if (aw_fire) begin
        assert (busy_q && !frame_done_q);
        assert (axi_awaddr == line_address_q + band_offset_q);
        assert (axi_awlen == 8'd1);
      end
      if (finished && !stopped_q) begin
        assert (frame_done_q);
      end
    end
  end

endmodule
