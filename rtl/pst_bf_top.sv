// Pomfret-STE plane-wave beamformer with coherent compounding
//
// Jobs queued over APB run one at a time under pst_bf_seq, which walks the bands, angles and
// groups of a frame. pst_bf_rdma loads each band and angle's channel window into one half of
// pst_bf_chbuf while the lanes read the other half, pst_bf_seed prepares the next group, and every
// lane delays, interpolates and weights its element for four lines. The lanes are fed in groups of
// 16 through registered pst_bf_dist stages. pst_bf_sum adds the lanes and compounds the angles,
// and pst_bf_wdma writes the frame of the last angle over AXI.
module pst_bf_top #(
    parameter int unsigned ELEMENTS = pst_bf_pkg::ELEMENTS,
    parameter int unsigned BAND_SAMPLES = pst_bf_pkg::BAND_SAMPLES,
    parameter int unsigned WINDOW_WORDS = pst_bf_pkg::WINDOW_WORDS,
    parameter int unsigned MAX_LINES = pst_bf_pkg::MAX_LINES,
    parameter int unsigned MAX_SAMPLES = pst_bf_pkg::MAX_SAMPLES,
    localparam int unsigned CHBUF_RAMS  =
        (ELEMENTS / pst_bf_pkg::LANES_PER_RAM > 1) ? ELEMENTS / pst_bf_pkg::LANES_PER_RAM : 1,
    localparam int unsigned ELEMENT_W = (ELEMENTS > 1) ? $clog2(ELEMENTS) : 1,
    localparam int unsigned DIST_LANES =
        (ELEMENTS < pst_bf_pkg::DIST_GROUP_LANES) ? ELEMENTS : pst_bf_pkg::DIST_GROUP_LANES,
    localparam int unsigned DIST_GROUPS = (ELEMENTS + DIST_LANES - 1) / DIST_LANES
) (
    input  logic clk,
    input  logic rst_n,
    output logic irq,

    // APB4 subordinate
    input  logic                              apb_psel,
    input  logic                              apb_penable,
    input  logic                              apb_pwrite,
    input  logic [pst_bf_pkg::APB_ADDR_W-1:0] apb_paddr,
    input  logic [pst_bf_pkg::APB_DATA_W-1:0] apb_pwdata,
    input  logic [                       3:0] apb_pstrb,
    input  logic [                       2:0] apb_pprot,
    output logic [pst_bf_pkg::APB_DATA_W-1:0] apb_prdata,
    output logic                              apb_pready,
    output logic                              apb_pslverr,

    // AXI4 manager, read channels
    output logic                              axi_arvalid,
    input  logic                              axi_arready,
    output logic [  pst_bf_pkg::AXI_ID_W-1:0] axi_arid,
    output logic [pst_bf_pkg::AXI_ADDR_W-1:0] axi_araddr,
    output logic [                       7:0] axi_arlen,
    output logic [                       2:0] axi_arsize,
    output logic [                       1:0] axi_arburst,
    output logic [                       3:0] axi_arcache,
    output logic [                       2:0] axi_arprot,
    input  logic                              axi_rvalid,
    output logic                              axi_rready,
    input  logic [  pst_bf_pkg::AXI_ID_W-1:0] axi_rid,
    input  logic [pst_bf_pkg::AXI_DATA_W-1:0] axi_rdata,
    input  logic [                       1:0] axi_rresp,
    input  logic                              axi_rlast,

    // AXI4 manager, write channels
    output logic                              axi_awvalid,
    input  logic                              axi_awready,
    output logic [  pst_bf_pkg::AXI_ID_W-1:0] axi_awid,
    output logic [pst_bf_pkg::AXI_ADDR_W-1:0] axi_awaddr,
    output logic [                       7:0] axi_awlen,
    output logic [                       2:0] axi_awsize,
    output logic [                       1:0] axi_awburst,
    output logic [                       3:0] axi_awcache,
    output logic [                       2:0] axi_awprot,
    output logic                              axi_wvalid,
    input  logic                              axi_wready,
    output logic [pst_bf_pkg::AXI_DATA_W-1:0] axi_wdata,
    output logic [pst_bf_pkg::AXI_STRB_W-1:0] axi_wstrb,
    output logic                              axi_wlast,
    input  logic                              axi_bvalid,
    output logic                              axi_bready,
    input  logic [  pst_bf_pkg::AXI_ID_W-1:0] axi_bid,
    input  logic [                       1:0] axi_bresp
);

  import pst_bf_pkg::*;

  // Reset
  logic rst_sync_n;

  pst_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Job control
  bf_job_t                                                           csr_unit_job;
  logic                                                              csr_unit_start;
  logic                                                              csr_seq_abort;
  logic                                                              seq_unit_abort;
  logic                                                              seq_csr_aborting;
  logic                                                              seq_csr_done;
  bf_status_e                                                        seq_csr_status;
  logic           [    COUNT_W-1:0]                                  sum_csr_overflow_count;
  logic           [    COUNT_W-1:0]                                  sum_csr_saturated_count;

  // Window loads and channel buffer fill
  logic                                                              seq_rdma_load_valid;
  logic                                                              rdma_seq_load_ready;
  bf_load_t                                                          seq_rdma_load;
  logic                                                              rdma_seq_load_done;
  logic                                                              rdma_seq_error;
  logic                                                              rdma_seq_idle;
  logic                                                              rdma_chbuf_fill_valid;
  bf_fill_t                                                          rdma_chbuf_fill;

  // Group seeds
  logic                                                              seq_seed_group_valid;
  logic                                                              seed_seq_group_ready;
  bf_group_t                                                         seq_seed_group;
  logic                                                              seed_seq_idle;
  logic                                                              seed_lane_seed_valid;
  logic           [  ELEMENT_W-1:0]                                  seed_lane_seed_element;
  bf_seed_t       [GROUP_LINES-1:0]                                  seed_lane_seed;
  logic                                                              seed_seq_setup_valid;
  bf_setup_t                                                         seed_seq_setup;

  // Lanes
  logic                                                              seq_lane_next_valid;
  bf_lane_group_t                                                    seq_lane_next;
  logic           [   ELEMENTS-1:0]                                  lane_dist_ready;
  logic           [DIST_GROUPS-1:0]                                  dist_seq_ready;
  bf_token_t                                                         seq_lane_token;
  logic           [   ELEMENTS-1:0]                                  lane_chbuf_req_valid;
  logic           [   ELEMENTS-1:0]                                  lane_chbuf_req_half;
  logic           [   ELEMENTS-1:0][WORD_INDEX_W-1:0]                lane_chbuf_req_word;
  logic           [   ELEMENTS-1:0]                                  chbuf_lane_req_ready;
  logic           [   ELEMENTS-1:0]                                  chbuf_lane_rsp_valid;
  logic           [ CHBUF_RAMS-1:0][CHBUF_WORD_W-1:0]                chbuf_lane_rsp_data;
  logic           [   ELEMENTS-1:0][ GROUP_LINES-1:0][PRODUCT_W-1:0] lane_sum_product;
  logic           [   ELEMENTS-1:0][ GROUP_LINES-1:0]                lane_sum_overflow;

  // Sums and output
  bf_sum_token_t                                                     seq_sum_token;
  logic                                                              sum_seq_idle;
  bf_out_t                                                           sum_wdma_out;
  logic                                                              wdma_seq_credit;
  logic                                                              wdma_seq_error;
  logic                                                              wdma_seq_idle;

  pst_bf_csr #(
      .ELEMENTS    (ELEMENTS),
      .BAND_SAMPLES(BAND_SAMPLES),
      .WINDOW_WORDS(WINDOW_WORDS),
      .MAX_LINES   (MAX_LINES),
      .MAX_SAMPLES (MAX_SAMPLES)
  ) u_csr (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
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

  pst_bf_seq #(
      .ELEMENTS    (ELEMENTS),
      .BAND_SAMPLES(BAND_SAMPLES),
      .MAX_LINES   (MAX_LINES),
      .MAX_SAMPLES (MAX_SAMPLES)
  ) u_seq (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .csr_unit_job        (csr_unit_job),
      .csr_unit_start      (csr_unit_start),
      .csr_seq_abort       (csr_seq_abort),
      .seq_unit_abort      (seq_unit_abort),
      .seq_csr_aborting    (seq_csr_aborting),
      .seq_csr_done        (seq_csr_done),
      .seq_csr_status      (seq_csr_status),
      .seq_rdma_load_valid (seq_rdma_load_valid),
      .rdma_seq_load_ready (rdma_seq_load_ready),
      .seq_rdma_load       (seq_rdma_load),
      .rdma_seq_load_done  (rdma_seq_load_done),
      .rdma_seq_error      (rdma_seq_error),
      .rdma_seq_idle       (rdma_seq_idle),
      .seq_seed_group_valid(seq_seed_group_valid),
      .seed_seq_group_ready(seed_seq_group_ready),
      .seq_seed_group      (seq_seed_group),
      .seed_seq_idle       (seed_seq_idle),
      .seed_seq_setup_valid(seed_seq_setup_valid),
      .seed_seq_setup      (seed_seq_setup),
      .seq_lane_next_valid (seq_lane_next_valid),
      .seq_lane_next       (seq_lane_next),
      .dist_seq_ready      (dist_seq_ready),
      .seq_lane_token      (seq_lane_token),
      .seq_sum_token       (seq_sum_token),
      .sum_seq_idle        (sum_seq_idle),
      .wdma_seq_credit     (wdma_seq_credit),
      .wdma_seq_error      (wdma_seq_error),
      .wdma_seq_idle       (wdma_seq_idle)
  );

  pst_bf_rdma #(
      .ELEMENTS    (ELEMENTS),
      .WINDOW_WORDS(WINDOW_WORDS),
      .AXI_ID_W    (AXI_ID_W)
  ) u_rdma (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .csr_unit_job         (csr_unit_job),
      .csr_unit_start       (csr_unit_start),
      .seq_unit_abort       (seq_unit_abort),
      .seq_rdma_load_valid  (seq_rdma_load_valid),
      .rdma_seq_load_ready  (rdma_seq_load_ready),
      .seq_rdma_load        (seq_rdma_load),
      .rdma_seq_load_done   (rdma_seq_load_done),
      .rdma_seq_error       (rdma_seq_error),
      .rdma_seq_idle        (rdma_seq_idle),
      .rdma_chbuf_fill_valid(rdma_chbuf_fill_valid),
      .rdma_chbuf_fill      (rdma_chbuf_fill),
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

  pst_bf_chbuf #(
      .ELEMENTS    (ELEMENTS),
      .WINDOW_WORDS(WINDOW_WORDS)
  ) u_chbuf (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .rdma_chbuf_fill_valid(rdma_chbuf_fill_valid),
      .rdma_chbuf_fill      (rdma_chbuf_fill),
      .lane_chbuf_req_valid (lane_chbuf_req_valid),
      .lane_chbuf_req_half  (lane_chbuf_req_half),
      .lane_chbuf_req_word  (lane_chbuf_req_word),
      .chbuf_lane_req_ready (chbuf_lane_req_ready),
      .chbuf_lane_rsp_valid (chbuf_lane_rsp_valid),
      .chbuf_lane_rsp_data  (chbuf_lane_rsp_data)
  );

  pst_bf_seed #(
      .ELEMENTS    (ELEMENTS),
      .BAND_SAMPLES(BAND_SAMPLES)
  ) u_seed (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .csr_unit_job          (csr_unit_job),
      .csr_unit_start        (csr_unit_start),
      .seq_seed_group_valid  (seq_seed_group_valid),
      .seed_seq_group_ready  (seed_seq_group_ready),
      .seq_seed_group        (seq_seed_group),
      .seed_seq_idle         (seed_seq_idle),
      .seed_lane_seed_valid  (seed_lane_seed_valid),
      .seed_lane_seed_element(seed_lane_seed_element),
      .seed_lane_seed        (seed_lane_seed),
      .seed_seq_setup_valid  (seed_seq_setup_valid),
      .seed_seq_setup        (seed_seq_setup)
  );

  // Lane groups: registered distribution and ready reduction
  for (genvar group = 0; group < DIST_GROUPS; group++) begin : g_group
    bf_job_t                          dist_lane_job;
    logic                             dist_lane_start;
    logic                             dist_lane_seed_valid;
    logic           [  ELEMENT_W-1:0] dist_lane_seed_element;
    bf_seed_t       [GROUP_LINES-1:0] dist_lane_seed;
    logic                             dist_lane_next_valid;
    bf_lane_group_t                   dist_lane_next;
    bf_token_t                        dist_lane_token;

    pst_bf_dist #(
        .GROUP   (group),
        .ELEMENTS(ELEMENTS),
        .LANES   (DIST_LANES)
    ) u_dist (
        .clk                   (clk),
        .rst_n                 (rst_sync_n),
        .csr_unit_job          (csr_unit_job),
        .csr_unit_start        (csr_unit_start),
        .dist_lane_job         (dist_lane_job),
        .dist_lane_start       (dist_lane_start),
        .seed_lane_seed_valid  (seed_lane_seed_valid),
        .seed_lane_seed_element(seed_lane_seed_element),
        .seed_lane_seed        (seed_lane_seed),
        .dist_lane_seed_valid  (dist_lane_seed_valid),
        .dist_lane_seed_element(dist_lane_seed_element),
        .dist_lane_seed        (dist_lane_seed),
        .seq_lane_next_valid   (seq_lane_next_valid),
        .seq_lane_next         (seq_lane_next),
        .seq_lane_token        (seq_lane_token),
        .dist_lane_next_valid  (dist_lane_next_valid),
        .dist_lane_next        (dist_lane_next),
        .dist_lane_token       (dist_lane_token),
        .lane_dist_ready       (lane_dist_ready[group*DIST_LANES+:DIST_LANES]),
        .dist_seq_ready        (dist_seq_ready[group])
    );

    // One lane per element, sharing the read data of its channel buffer RAM
    for (genvar offset = 0; offset < DIST_LANES; offset++) begin : g_lane
      localparam int unsigned ELEMENT = group * DIST_LANES + offset;

      pst_bf_lane #(
          .ELEMENTS    (ELEMENTS),
          .WINDOW_WORDS(WINDOW_WORDS)
      ) u_lane (
          .clk                   (clk),
          .rst_n                 (rst_sync_n),
          .top_lane_element      (ELEMENT_W'(ELEMENT)),
          .csr_unit_job          (dist_lane_job),
          .csr_unit_start        (dist_lane_start),
          .seed_lane_seed_valid  (dist_lane_seed_valid),
          .seed_lane_seed_element(dist_lane_seed_element),
          .seed_lane_seed        (dist_lane_seed),
          .seq_lane_next_valid   (dist_lane_next_valid),
          .seq_lane_next         (dist_lane_next),
          .lane_seq_ready        (lane_dist_ready[ELEMENT]),
          .seq_lane_token        (dist_lane_token),
          .lane_chbuf_req_valid  (lane_chbuf_req_valid[ELEMENT]),
          .lane_chbuf_req_half   (lane_chbuf_req_half[ELEMENT]),
          .lane_chbuf_req_word   (lane_chbuf_req_word[ELEMENT]),
          .chbuf_lane_req_ready  (chbuf_lane_req_ready[ELEMENT]),
          .chbuf_lane_rsp_valid  (chbuf_lane_rsp_valid[ELEMENT]),
          .chbuf_lane_rsp_data   (chbuf_lane_rsp_data[ELEMENT/LANES_PER_RAM]),
          .lane_sum_product      (lane_sum_product[ELEMENT]),
          .lane_sum_overflow     (lane_sum_overflow[ELEMENT])
      );
    end
  end

  pst_bf_sum #(
      .ELEMENTS    (ELEMENTS),
      .BAND_SAMPLES(BAND_SAMPLES),
      .MAX_LINES   (MAX_LINES)
  ) u_sum (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .csr_unit_job           (csr_unit_job),
      .csr_unit_start         (csr_unit_start),
      .seq_sum_token          (seq_sum_token),
      .lane_sum_product       (lane_sum_product),
      .lane_sum_overflow      (lane_sum_overflow),
      .sum_wdma_out           (sum_wdma_out),
      .sum_seq_idle           (sum_seq_idle),
      .sum_csr_overflow_count (sum_csr_overflow_count),
      .sum_csr_saturated_count(sum_csr_saturated_count)
  );

  pst_bf_wdma #(
      .BAND_SAMPLES(BAND_SAMPLES),
      .AXI_ID_W    (AXI_ID_W)
  ) u_wdma (
      .clk            (clk),
      .rst_n          (rst_sync_n),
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

endmodule
