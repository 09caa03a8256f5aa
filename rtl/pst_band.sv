// Band buffer and point dispatcher
//
// The band keeps a window of consecutive search and reference lines, line n of a stream in line
// RAM n mod SEARCH_RAMS or n mod REF_RAMS, and requests each line of the frame once, in order, as
// the oldest point in flight or waiting moves down the frame. Fill beats are written in arrival
// order, and a line is resident once its last beat is written. Points go out in raster order at
// beat boundaries, and each array is loaded one kernel line per beat from fixed RAM read slots.
module pst_band
  import pst_pkg::LINES_W,
    pst_pkg::SAMPLES_W,
    pst_pkg::AXI_DATA_W,
    pst_pkg::pst_job_t,
    pst_pkg::pst_stream_e,
    pst_pkg::STREAM_SEARCH,
    pst_pkg::STREAM_REF,
    pst_pkg::pst_line_t,
    pst_pkg::segment_words,
    pst_pkg::kernel_words;
#(
    parameter  int unsigned ARRAY_ROWS     = pst_pkg::ARRAY_ROWS,
    parameter  int unsigned ARRAY_COLS     = pst_pkg::ARRAY_COLS,
    parameter  int unsigned KERNEL_SAMPLES = pst_pkg::KERNEL_SAMPLES,
    parameter  int unsigned KERNEL_LINES   = pst_pkg::KERNEL_LINES,
    parameter  int unsigned SEARCH_RAMS    = pst_pkg::SEARCH_RAMS,
    parameter  int unsigned REF_RAMS       = pst_pkg::REF_RAMS,
    parameter  int unsigned LINE_WORDS     = pst_pkg::LINE_WORDS,
    localparam int unsigned ARRAYS         = 2,
    localparam int unsigned SEG_WORDS      = segment_words(KERNEL_SAMPLES, ARRAY_COLS),
    localparam int unsigned KERN_WORDS     = kernel_words(KERNEL_SAMPLES),
    localparam int unsigned SEG_INDEX_W    = (SEG_WORDS > 1) ? $clog2(SEG_WORDS) : 1,
    localparam int unsigned KERN_INDEX_W   = (KERN_WORDS > 1) ? $clog2(KERN_WORDS) : 1
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // The band takes only the line and sample counts of the job
    /* verilator lint_off UNUSEDSIGNAL */
    input  pst_job_t                                       csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           csr_unit_start,
    input  logic                                           csr_unit_abort,
    output logic                                           band_csr_idle,
    output logic                                           band_rdma_req_valid,
    output pst_stream_e                                    band_rdma_req_stream,
    output logic        [     LINES_W-1:0]                 band_rdma_req_line,
    input  logic                                           rdma_band_req_ready,
    input  logic                                           rdma_band_fill_valid,
    input  pst_stream_e                                    rdma_band_fill_stream,
    input  logic        [  AXI_DATA_W-1:0]                 rdma_band_fill_data,
    input  logic                                           rdma_band_fill_last,
    output logic        [             1:0]                 band_rdma_fill_ready,
    output logic                                           band_corr_beat,
    output logic                                           band_corr_line_valid [ARRAYS],
    output pst_line_t                                      band_corr_line       [ARRAYS],
    output logic                                           band_corr_seg_valid  [ARRAYS],
    output logic        [ SEG_INDEX_W-1:0]                 band_corr_seg_index  [ARRAYS],
    output logic        [  ARRAY_ROWS-1:0][AXI_DATA_W-1:0] band_corr_seg_word   [ARRAYS],
    output logic                                           band_corr_kern_valid [ARRAYS],
    output logic        [KERN_INDEX_W-1:0]                 band_corr_kern_index [ARRAYS],
    output logic        [  AXI_DATA_W-1:0]                 band_corr_kern_word  [ARRAYS],
    input  logic        [      ARRAYS-1:0]                 corr_band_ready
);

  localparam int unsigned SRAM_W = $clog2(SEARCH_RAMS);
  localparam int unsigned RRAM_W = (REF_RAMS > 1) ? $clog2(REF_RAMS) : 1;
  localparam int unsigned ADDR_W = (LINE_WORDS > 1) ? $clog2(LINE_WORDS) : 1;
  localparam int unsigned SEARCH_BELOW = ARRAY_ROWS / 2 + KERNEL_LINES / 2;
  localparam int unsigned SEARCH_ABOVE = (ARRAY_ROWS - 1 - ARRAY_ROWS / 2)
      + (KERNEL_LINES - 1 - KERNEL_LINES / 2);
  localparam int unsigned REF_BELOW = KERNEL_LINES / 2;
  localparam int unsigned REF_ABOVE = KERNEL_LINES - 1 - KERNEL_LINES / 2;

  // Job
  logic [  LINES_W-1:0] job_lines_q;
  logic [SAMPLES_W-1:0] job_samples_q;
  logic                 job_running_q;
  logic                 job_running_en;
  logic                 job_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_lines_q   <= '0;
      job_samples_q <= '0;
    end else if (csr_unit_start) begin
      job_lines_q   <= csr_unit_job.lines;
      job_samples_q <= csr_unit_job.samples;
    end
  end

  // An abort stops the job for good, so the band stays quiet after the abort ends until the next
  // start.
  assign job_running_en = csr_unit_start || csr_unit_abort;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_running_q <= 1'b0;
    end else if (job_running_en) begin
      job_running_q <= csr_unit_start;
    end
  end

  assign job_run = job_running_q && !csr_unit_abort;

  // Stream windows
  logic [LINES_W-1:0] oldest_y;
  logic               search_req_pending;
  logic [LINES_W-1:0] search_req_line;
  logic               search_req_take;
  logic               search_fill_take;
  logic [ SRAM_W-1:0] search_fill_ram;
  logic [ ADDR_W-1:0] search_fill_word;
  logic               search_written_s1;
  logic [LINES_W-1:0] search_resident;
  logic               search_fill_expected;
  logic               search_all_requested;
  logic               ref_req_pending;
  logic [LINES_W-1:0] ref_req_line;
  logic               ref_req_take;
  logic               ref_fill_take;
  logic [ RRAM_W-1:0] ref_fill_ram;
  logic [ ADDR_W-1:0] ref_fill_word;
  logic               ref_written_s1;
  logic [LINES_W-1:0] ref_resident;
  logic               ref_fill_expected;
  logic               ref_all_requested;

  pst_band_window #(
      .RAMS       (SEARCH_RAMS),
      .LINES_BELOW(SEARCH_BELOW),
      .LINE_WORDS (LINE_WORDS)
  ) u_search_window (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .band_window_start          (csr_unit_start),
      .band_window_run            (job_run),
      .band_window_lines          (job_lines_q),
      .dispatch_window_oldest_y   (oldest_y),
      .window_band_req_pending    (search_req_pending),
      .window_band_req_line       (search_req_line),
      .band_window_req_take       (search_req_take),
      .band_window_fill_take      (search_fill_take),
      .band_window_fill_last      (rdma_band_fill_last),
      .window_band_fill_ram       (search_fill_ram),
      .window_band_fill_word      (search_fill_word),
      .band_window_line_written_s1(search_written_s1),
      .window_dispatch_resident   (search_resident),
      .window_band_fill_expected  (search_fill_expected),
      .window_band_all_requested  (search_all_requested)
  );

  pst_band_window #(
      .RAMS       (REF_RAMS),
      .LINES_BELOW(REF_BELOW),
      .LINE_WORDS (LINE_WORDS)
  ) u_ref_window (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .band_window_start          (csr_unit_start),
      .band_window_run            (job_run),
      .band_window_lines          (job_lines_q),
      .dispatch_window_oldest_y   (oldest_y),
      .window_band_req_pending    (ref_req_pending),
      .window_band_req_line       (ref_req_line),
      .band_window_req_take       (ref_req_take),
      .band_window_fill_take      (ref_fill_take),
      .band_window_fill_last      (rdma_band_fill_last),
      .window_band_fill_ram       (ref_fill_ram),
      .window_band_fill_word      (ref_fill_word),
      .band_window_line_written_s1(ref_written_s1),
      .window_dispatch_resident   (ref_resident),
      .window_band_fill_expected  (ref_fill_expected),
      .window_band_all_requested  (ref_all_requested)
  );

  // Line requests
  // Both streams pending: the line whose first user is the earlier row goes first, search on a tie.
  logic                      req_valid_q;
  pst_stream_e               req_stream_q;
  logic        [LINES_W-1:0] req_line_q;
  logic                      req_load;
  logic                      req_search_first;
  logic                      req_valid_en;
  logic                      req_valid_d;
  logic        [  LINES_W:0] search_req_key;
  logic        [  LINES_W:0] ref_req_key;

  assign search_req_key = {1'b0, search_req_line} + (LINES_W + 1)'(REF_ABOVE);
  assign ref_req_key = {1'b0, ref_req_line} + (LINES_W + 1)'(SEARCH_ABOVE);
  assign req_load = !req_valid_q || rdma_band_req_ready;
  assign req_search_first = search_req_pending
      && (!ref_req_pending || (search_req_key <= ref_req_key));
  assign search_req_take = req_load && req_search_first;
  assign ref_req_take = req_load && ref_req_pending && !req_search_first;

  assign req_valid_en = req_load || !job_run || csr_unit_start;
  assign req_valid_d = job_run && !csr_unit_start && (search_req_take || ref_req_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_valid_en) begin
      req_valid_q <= req_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (search_req_take || ref_req_take) begin
      req_stream_q <= search_req_take ? STREAM_SEARCH : STREAM_REF;
      req_line_q   <= search_req_take ? search_req_line : ref_req_line;
    end
  end

  assign band_rdma_req_valid  = req_valid_q;
  assign band_rdma_req_stream = req_stream_q;
  assign band_rdma_req_line   = req_line_q;

  // Fill beats
  // Ready stays high: a requested line always has its RAM free, and beats that arrive during an
  // abort are taken and dropped.
  logic [            1:0] fill_ready_q;
  logic                   fill_take;
  logic [SEARCH_RAMS-1:0] sram_write_s1;
  logic [   REF_RAMS-1:0] rram_write_s1;
  logic [     ADDR_W-1:0] write_addr_s1;
  logic [ AXI_DATA_W-1:0] write_data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ready_q <= '0;
    end else begin
      fill_ready_q <= '1;
    end
  end

  assign band_rdma_fill_ready = fill_ready_q;
  assign fill_take = rdma_band_fill_valid && fill_ready_q[rdma_band_fill_stream] && job_run;
  assign search_fill_take = fill_take && (rdma_band_fill_stream == STREAM_SEARCH);
  assign ref_fill_take = fill_take && (rdma_band_fill_stream == STREAM_REF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sram_write_s1     <= '0;
      rram_write_s1     <= '0;
      search_written_s1 <= 1'b0;
      ref_written_s1    <= 1'b0;
    end else begin
      for (int ram = 0; ram < SEARCH_RAMS; ram++) begin
        sram_write_s1[ram] <= search_fill_take && (search_fill_ram == SRAM_W'(ram));
      end
      for (int ram = 0; ram < REF_RAMS; ram++) begin
        rram_write_s1[ram] <= ref_fill_take && (ref_fill_ram == RRAM_W'(ram));
      end
      search_written_s1 <= search_fill_take && rdma_band_fill_last;
      ref_written_s1    <= ref_fill_take && rdma_band_fill_last;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_take) begin
      write_addr_s1 <= search_fill_take ? search_fill_word : ref_fill_word;
      write_data_s1 <= rdma_band_fill_data;
    end
  end

  // Dispatch and read slots
  logic      [      ARRAYS-1:0]             active;
  logic                                     points_left;
  logic                                     dispatch_busy;
  logic      [ SEARCH_RAMS-1:0]             sram_read_s0;
  logic      [      ADDR_W-1:0]             sram_addr_s0;
  logic      [    REF_RAMS-1:0]             rram_read_s0;
  logic      [      ADDR_W-1:0]             rram_addr_s0;
  logic                                     seg_valid_s0;
  logic                                     seg_array_s0;
  logic      [ SEG_INDEX_W-1:0]             seg_index_s0;
  logic      [  ARRAY_ROWS-1:0]             seg_row_ok_s0;
  logic      [  ARRAY_ROWS-1:0][SRAM_W-1:0] seg_select_s0;
  logic                                     line_valid_s0;
  pst_line_t                                line_s0;
  logic                                     kern_valid_s0;
  logic                                     kern_array_s0;
  logic      [KERN_INDEX_W-1:0]             kern_index_s0;
  logic                                     kern_ok_s0;
  logic      [      RRAM_W-1:0]             kern_select_s0;

  pst_band_dispatch #(
      .ARRAY_ROWS    (ARRAY_ROWS),
      .ARRAY_COLS    (ARRAY_COLS),
      .KERNEL_SAMPLES(KERNEL_SAMPLES),
      .KERNEL_LINES  (KERNEL_LINES),
      .SEARCH_RAMS   (SEARCH_RAMS),
      .REF_RAMS      (REF_RAMS),
      .LINE_WORDS    (LINE_WORDS)
  ) u_dispatch (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .band_dispatch_start            (csr_unit_start),
      .band_dispatch_run              (job_run),
      .band_dispatch_lines            (job_lines_q),
      .band_dispatch_samples          (job_samples_q),
      .window_dispatch_search_resident(search_resident),
      .window_dispatch_ref_resident   (ref_resident),
      .dispatch_window_oldest_y       (oldest_y),
      .corr_band_ready                (corr_band_ready),
      .band_corr_beat                 (band_corr_beat),
      .dispatch_load_active           (active),
      .dispatch_band_points_left      (points_left),
      .dispatch_band_busy             (dispatch_busy),
      .dispatch_load_sram_read_s0     (sram_read_s0),
      .dispatch_load_sram_addr_s0     (sram_addr_s0),
      .dispatch_load_rram_read_s0     (rram_read_s0),
      .dispatch_load_rram_addr_s0     (rram_addr_s0),
      .dispatch_load_seg_valid_s0     (seg_valid_s0),
      .dispatch_load_seg_array_s0     (seg_array_s0),
      .dispatch_load_seg_index_s0     (seg_index_s0),
      .dispatch_load_seg_row_ok_s0    (seg_row_ok_s0),
      .dispatch_load_seg_select_s0    (seg_select_s0),
      .dispatch_load_line_valid_s0    (line_valid_s0),
      .dispatch_load_line_s0          (line_s0),
      .dispatch_load_kern_valid_s0    (kern_valid_s0),
      .dispatch_load_kern_array_s0    (kern_array_s0),
      .dispatch_load_kern_index_s0    (kern_index_s0),
      .dispatch_load_kern_ok_s0       (kern_ok_s0),
      .dispatch_load_kern_select_s0   (kern_select_s0)
  );

  // Line RAMs and loads
  logic load_busy;

  pst_band_load #(
      .ARRAY_ROWS    (ARRAY_ROWS),
      .ARRAY_COLS    (ARRAY_COLS),
      .KERNEL_SAMPLES(KERNEL_SAMPLES),
      .SEARCH_RAMS   (SEARCH_RAMS),
      .REF_RAMS      (REF_RAMS),
      .LINE_WORDS    (LINE_WORDS)
  ) u_load (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .band_load_sram_write_s1     (sram_write_s1),
      .band_load_rram_write_s1     (rram_write_s1),
      .band_load_write_addr_s1     (write_addr_s1),
      .band_load_write_data_s1     (write_data_s1),
      .dispatch_load_sram_read_s0  (sram_read_s0),
      .dispatch_load_sram_addr_s0  (sram_addr_s0),
      .dispatch_load_rram_read_s0  (rram_read_s0),
      .dispatch_load_rram_addr_s0  (rram_addr_s0),
      .dispatch_load_active        (active),
      .dispatch_load_seg_valid_s0  (seg_valid_s0),
      .dispatch_load_seg_array_s0  (seg_array_s0),
      .dispatch_load_seg_index_s0  (seg_index_s0),
      .dispatch_load_seg_row_ok_s0 (seg_row_ok_s0),
      .dispatch_load_seg_select_s0 (seg_select_s0),
      .dispatch_load_line_valid_s0 (line_valid_s0),
      .dispatch_load_line_s0       (line_s0),
      .dispatch_load_kern_valid_s0 (kern_valid_s0),
      .dispatch_load_kern_array_s0 (kern_array_s0),
      .dispatch_load_kern_index_s0 (kern_index_s0),
      .dispatch_load_kern_ok_s0    (kern_ok_s0),
      .dispatch_load_kern_select_s0(kern_select_s0),
      .load_band_busy              (load_busy),
      .band_corr_line_valid        (band_corr_line_valid),
      .band_corr_line              (band_corr_line),
      .band_corr_seg_valid         (band_corr_seg_valid),
      .band_corr_seg_index         (band_corr_seg_index),
      .band_corr_seg_word          (band_corr_seg_word),
      .band_corr_kern_valid        (band_corr_kern_valid),
      .band_corr_kern_index        (band_corr_kern_index),
      .band_corr_kern_word         (band_corr_kern_word)
  );

  // Idle
  // Lines not yet requested or filled and undispatched points count as work only while the job
  // runs. After an abort only the loads of dispatched points hold the band busy.
  logic idle_q;
  logic idle_d;

  assign idle_d = !dispatch_busy && !load_busy && !(|sram_write_s1) && !(|rram_write_s1)
      && !(job_run && (req_valid_q || search_fill_expected || ref_fill_expected || points_left
                       || !search_all_requested || !ref_all_requested));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= idle_d && !csr_unit_start;
    end
  end

  assign band_csr_idle = idle_q;

endmodule
