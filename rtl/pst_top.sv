// Pomfret-STE speckle-tracking engine
//
// Jobs queued over APB are run one at a time. pst_rdma fills the band buffer over AXI, pst_band
// dispatches points in raster order to two correlator arrays, each followed by its statistics,
// normalization and peak units, and pst_wdma writes the records back in raster order.
module pst_top #(
    parameter int unsigned AXI_ID_W       = pst_pkg::AXI_ID_W,
    parameter int unsigned ARRAY_ROWS     = pst_pkg::ARRAY_ROWS,
    parameter int unsigned ARRAY_COLS     = pst_pkg::ARRAY_COLS,
    parameter int unsigned KERNEL_SAMPLES = pst_pkg::KERNEL_SAMPLES,
    parameter int unsigned KERNEL_LINES   = pst_pkg::KERNEL_LINES,
    parameter int unsigned SEARCH_RAMS    = pst_pkg::SEARCH_RAMS,
    parameter int unsigned REF_RAMS       = pst_pkg::REF_RAMS,
    localparam int unsigned SEG_WORDS     = pst_pkg::segment_words(KERNEL_SAMPLES, ARRAY_COLS),
    localparam int unsigned KERN_WORDS    = pst_pkg::kernel_words(KERNEL_SAMPLES),
    localparam int unsigned SEG_INDEX_W   = (SEG_WORDS > 1) ? $clog2(SEG_WORDS) : 1,
    localparam int unsigned KERN_INDEX_W  = (KERN_WORDS > 1) ? $clog2(KERN_WORDS) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  irq,

    // APB4 subordinate
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [pst_pkg::APB_ADDR_W-1:0] apb_paddr,
    input  logic [pst_pkg::APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [pst_pkg::APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // AXI4 manager, read
    output logic                  axi_arvalid,
    input  logic                  axi_arready,
    output logic [  AXI_ID_W-1:0] axi_arid,
    output logic [pst_pkg::AXI_ADDR_W-1:0] axi_araddr,
    output logic [           7:0] axi_arlen,
    output logic [           2:0] axi_arsize,
    output logic [           1:0] axi_arburst,
    output logic [           3:0] axi_arcache,
    output logic [           2:0] axi_arprot,
    input  logic                  axi_rvalid,
    output logic                  axi_rready,
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [pst_pkg::AXI_DATA_W-1:0] axi_rdata,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,

    // AXI4 manager, write
    output logic                  axi_awvalid,
    input  logic                  axi_awready,
    output logic [  AXI_ID_W-1:0] axi_awid,
    output logic [pst_pkg::AXI_ADDR_W-1:0] axi_awaddr,
    output logic [           7:0] axi_awlen,
    output logic [           2:0] axi_awsize,
    output logic [           1:0] axi_awburst,
    output logic [           3:0] axi_awcache,
    output logic [           2:0] axi_awprot,
    output logic                  axi_wvalid,
    input  logic                  axi_wready,
    output logic [pst_pkg::AXI_DATA_W-1:0] axi_wdata,
    output logic [pst_pkg::AXI_STRB_W-1:0] axi_wstrb,
    output logic                  axi_wlast,
    input  logic                  axi_bvalid,
    output logic                  axi_bready,
    input  logic [  AXI_ID_W-1:0] axi_bid,
    input  logic [           1:0] axi_bresp
);

  import pst_pkg::*;

  localparam int unsigned ARRAYS = 2;

  logic rst_sync_n;

  // Job control
  pst_job_t                 csr_unit_job;
  logic                     csr_unit_start;
  logic                     csr_unit_abort;
  logic                     rdma_csr_error;
  logic                     rdma_csr_idle;
  logic                     band_csr_idle;
  logic                     wdma_csr_error;
  logic                     wdma_csr_done;
  logic                     wdma_csr_idle;
  logic [POINT_COUNT_W-1:0] wdma_csr_records;
  logic [       ARRAYS-1:0] corr_csr_idle;
  logic [       ARRAYS-1:0] norm_csr_idle;
  logic [       ARRAYS-1:0] peak_csr_idle;

  // Line fills
  logic                     band_rdma_req_valid;
  pst_stream_e              band_rdma_req_stream;
  logic [      LINES_W-1:0] band_rdma_req_line;
  logic                     rdma_band_req_ready;
  logic                     rdma_band_fill_valid;
  pst_stream_e              rdma_band_fill_stream;
  logic [   AXI_DATA_W-1:0] rdma_band_fill_data;
  logic                     rdma_band_fill_last;
  logic [              1:0] band_rdma_fill_ready;

  // Array loads
  logic                                        band_corr_beat;
  logic                                        band_corr_line_valid [ARRAYS];
  pst_line_t                                   band_corr_line       [ARRAYS];
  logic                                        band_corr_seg_valid  [ARRAYS];
  logic [SEG_INDEX_W-1:0]                      band_corr_seg_index  [ARRAYS];
  logic [ ARRAY_ROWS-1:0][pst_pkg::AXI_DATA_W-1:0]      band_corr_seg_word   [ARRAYS];
  logic                                        band_corr_kern_valid [ARRAYS];
  logic [KERN_INDEX_W-1:0]                     band_corr_kern_index [ARRAYS];
  logic [ AXI_DATA_W-1:0]                      band_corr_kern_word  [ARRAYS];
  logic [     ARRAYS-1:0]                      corr_band_ready;

  // Drain, lanes and records
  logic            [ARRAYS-1:0] corr_wstat_capture;
  logic            [ARRAYS-1:0] corr_wstat_shift;
  logic            [ARRAYS-1:0] corr_norm_valid;
  pst_corr_beat_t               corr_norm_beat    [ARRAYS];
  pst_wstat_beat_t              wstat_norm_beat   [ARRAYS];
  logic            [ARRAYS-1:0] norm_corr_ready;
  logic            [ARRAYS-1:0] norm_peak_valid;
  pst_lane_beat_t               norm_peak_beat    [ARRAYS];
  logic            [ARRAYS-1:0] peak_norm_ready;
  logic            [ARRAYS-1:0] peak_wdma_valid;
  pst_record_t                  peak_wdma_record  [ARRAYS];
  logic            [ARRAYS-1:0] wdma_peak_ready;

  pst_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  pst_csr u_csr (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pprot       (apb_pprot),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .csr_unit_job    (csr_unit_job),
      .csr_unit_start  (csr_unit_start),
      .csr_unit_abort  (csr_unit_abort),
      .rdma_csr_error  (rdma_csr_error),
      .rdma_csr_idle   (rdma_csr_idle),
      .band_csr_idle   (band_csr_idle),
      .wdma_csr_error  (wdma_csr_error),
      .wdma_csr_done   (wdma_csr_done),
      .wdma_csr_idle   (wdma_csr_idle),
      .wdma_csr_records(wdma_csr_records),
      .corr_csr_idle   (corr_csr_idle),
      .norm_csr_idle   (norm_csr_idle),
      .peak_csr_idle   (peak_csr_idle),
      .irq             (irq)
  );

  pst_rdma #(
      .AXI_ID_W(AXI_ID_W)
  ) u_rdma (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .csr_unit_job         (csr_unit_job),
      .csr_unit_start       (csr_unit_start),
      .csr_unit_abort       (csr_unit_abort),
      .rdma_csr_error       (rdma_csr_error),
      .rdma_csr_idle        (rdma_csr_idle),
      .band_rdma_req_valid  (band_rdma_req_valid),
      .band_rdma_req_stream (band_rdma_req_stream),
      .band_rdma_req_line   (band_rdma_req_line),
      .rdma_band_req_ready  (rdma_band_req_ready),
      .rdma_band_fill_valid (rdma_band_fill_valid),
      .rdma_band_fill_stream(rdma_band_fill_stream),
      .rdma_band_fill_data  (rdma_band_fill_data),
      .rdma_band_fill_last  (rdma_band_fill_last),
      .band_rdma_fill_ready (band_rdma_fill_ready),
      .axi_arvalid          (axi_arvalid),
      .axi_arready          (axi_arready),
      .axi_arid             (axi_arid),
      .axi_araddr           (axi_araddr),
      .axi_arlen            (axi_arlen),
      .axi_arsize           (axi_arsize),
      .axi_arburst          (axi_arburst),
      .axi_arcache          (axi_arcache),
      .axi_arprot           (axi_arprot),
      .axi_rvalid           (axi_rvalid),
      .axi_rready           (axi_rready),
      .axi_rid              (axi_rid),
      .axi_rdata            (axi_rdata),
      .axi_rresp            (axi_rresp),
      .axi_rlast            (axi_rlast)
  );

  pst_band #(
      .ARRAY_ROWS    (ARRAY_ROWS),
      .ARRAY_COLS    (ARRAY_COLS),
      .KERNEL_SAMPLES(KERNEL_SAMPLES),
      .KERNEL_LINES  (KERNEL_LINES),
      .SEARCH_RAMS   (SEARCH_RAMS),
      .REF_RAMS      (REF_RAMS)
  ) u_band (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .csr_unit_job         (csr_unit_job),
      .csr_unit_start       (csr_unit_start),
      .csr_unit_abort       (csr_unit_abort),
      .band_csr_idle        (band_csr_idle),
      .band_rdma_req_valid  (band_rdma_req_valid),
      .band_rdma_req_stream (band_rdma_req_stream),
      .band_rdma_req_line   (band_rdma_req_line),
      .rdma_band_req_ready  (rdma_band_req_ready),
      .rdma_band_fill_valid (rdma_band_fill_valid),
      .rdma_band_fill_stream(rdma_band_fill_stream),
      .rdma_band_fill_data  (rdma_band_fill_data),
      .rdma_band_fill_last  (rdma_band_fill_last),
      .band_rdma_fill_ready (band_rdma_fill_ready),
      .band_corr_beat       (band_corr_beat),
      .band_corr_line_valid (band_corr_line_valid),
      .band_corr_line       (band_corr_line),
      .band_corr_seg_valid  (band_corr_seg_valid),
      .band_corr_seg_index  (band_corr_seg_index),
      .band_corr_seg_word   (band_corr_seg_word),
      .band_corr_kern_valid (band_corr_kern_valid),
      .band_corr_kern_index (band_corr_kern_index),
      .band_corr_kern_word  (band_corr_kern_word),
      .corr_band_ready      (corr_band_ready)
  );

  for (genvar array = 0; array < ARRAYS; array++) begin : g_array

    pst_corr #(
        .ARRAY_ROWS    (ARRAY_ROWS),
        .ARRAY_COLS    (ARRAY_COLS),
        .KERNEL_SAMPLES(KERNEL_SAMPLES),
        .KERNEL_LINES  (KERNEL_LINES)
    ) u_corr (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .band_corr_beat      (band_corr_beat),
        .band_corr_line_valid(band_corr_line_valid[array]),
        .band_corr_line      (band_corr_line[array]),
        .band_corr_seg_valid (band_corr_seg_valid[array]),
        .band_corr_seg_index (band_corr_seg_index[array]),
        .band_corr_seg_word  (band_corr_seg_word[array]),
        .band_corr_kern_valid(band_corr_kern_valid[array]),
        .band_corr_kern_index(band_corr_kern_index[array]),
        .band_corr_kern_word (band_corr_kern_word[array]),
        .corr_band_ready     (corr_band_ready[array]),
        .corr_wstat_capture  (corr_wstat_capture[array]),
        .corr_wstat_shift    (corr_wstat_shift[array]),
        .corr_norm_valid     (corr_norm_valid[array]),
        .corr_norm_beat      (corr_norm_beat[array]),
        .norm_corr_ready     (norm_corr_ready[array]),
        .corr_csr_idle       (corr_csr_idle[array])
    );

    pst_wstat #(
        .ARRAY_ROWS    (ARRAY_ROWS),
        .ARRAY_COLS    (ARRAY_COLS),
        .KERNEL_SAMPLES(KERNEL_SAMPLES),
        .KERNEL_LINES  (KERNEL_LINES)
    ) u_wstat (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .band_corr_beat      (band_corr_beat),
        .band_corr_line_valid(band_corr_line_valid[array]),
        .band_corr_line      (band_corr_line[array]),
        .band_corr_seg_valid (band_corr_seg_valid[array]),
        .band_corr_seg_index (band_corr_seg_index[array]),
        .band_corr_seg_word  (band_corr_seg_word[array]),
        .band_corr_kern_valid(band_corr_kern_valid[array]),
        .band_corr_kern_index(band_corr_kern_index[array]),
        .band_corr_kern_word (band_corr_kern_word[array]),
        .corr_wstat_capture  (corr_wstat_capture[array]),
        .corr_wstat_shift    (corr_wstat_shift[array]),
        .wstat_norm_beat     (wstat_norm_beat[array])
    );

    pst_norm #(
        .WINDOW_SIZE(KERNEL_SAMPLES * KERNEL_LINES)
    ) u_norm (
        .clk            (clk),
        .rst_n          (rst_sync_n),
        .corr_norm_valid(corr_norm_valid[array]),
        .corr_norm_beat (corr_norm_beat[array]),
        .wstat_norm_beat(wstat_norm_beat[array]),
        .norm_corr_ready(norm_corr_ready[array]),
        .norm_peak_valid(norm_peak_valid[array]),
        .norm_peak_beat (norm_peak_beat[array]),
        .peak_norm_ready(peak_norm_ready[array]),
        .norm_csr_idle  (norm_csr_idle[array])
    );

    pst_peak #(
        .ARRAY_ROWS(ARRAY_ROWS),
        .ARRAY_COLS(ARRAY_COLS)
    ) u_peak (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .csr_unit_job    (csr_unit_job),
        .norm_peak_valid (norm_peak_valid[array]),
        .norm_peak_beat  (norm_peak_beat[array]),
        .peak_norm_ready (peak_norm_ready[array]),
        .peak_wdma_valid (peak_wdma_valid[array]),
        .peak_wdma_record(peak_wdma_record[array]),
        .wdma_peak_ready (wdma_peak_ready[array]),
        .peak_csr_idle   (peak_csr_idle[array])
    );

  end

  pst_wdma #(
      .AXI_ID_W(AXI_ID_W)
  ) u_wdma (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .csr_unit_job    (csr_unit_job),
      .csr_unit_start  (csr_unit_start),
      .csr_unit_abort  (csr_unit_abort),
      .wdma_csr_error  (wdma_csr_error),
      .wdma_csr_done   (wdma_csr_done),
      .wdma_csr_idle   (wdma_csr_idle),
      .wdma_csr_records(wdma_csr_records),
      .peak_wdma_valid (peak_wdma_valid),
      .peak_wdma_record(peak_wdma_record),
      .wdma_peak_ready (wdma_peak_ready),
      .axi_awvalid     (axi_awvalid),
      .axi_awready     (axi_awready),
      .axi_awid        (axi_awid),
      .axi_awaddr      (axi_awaddr),
      .axi_awlen       (axi_awlen),
      .axi_awsize      (axi_awsize),
      .axi_awburst     (axi_awburst),
      .axi_awcache     (axi_awcache),
      .axi_awprot      (axi_awprot),
      .axi_wvalid      (axi_wvalid),
      .axi_wready      (axi_wready),
      .axi_wdata       (axi_wdata),
      .axi_wstrb       (axi_wstrb),
      .axi_wlast       (axi_wlast),
      .axi_bvalid      (axi_bvalid),
      .axi_bready      (axi_bready),
      .axi_bid         (axi_bid),
      .axi_bresp       (axi_bresp)
  );

endmodule
