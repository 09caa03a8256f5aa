// AXI4 write manager for the records
//
// Records from the two peak units wait in a FIFO per array, and the merge pops whichever head
// carries the next raster index. Record r goes to half r mod 2 of beat r[5:1] of a buffer that
// holds two 256-byte blocks, so a block can fill while the one before it is sent. A block gets its
// address once its last record is in, its data follows from the cycle after AWVALID rises, and the
// responses are counted in order. After an error or an abort we drop every record that is not yet
// in an issued burst and finish the bursts already issued.
module pst_wdma #(
    parameter int unsigned AXI_ID_W = pst_pkg::AXI_ID_W
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // Only lines, samples and the output base are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  pst_pkg::pst_job_t                                 csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                              csr_unit_start,
    input  logic                                              csr_unit_abort,
    output logic                                              wdma_csr_error,
    output logic                                              wdma_csr_done,
    output logic                                              wdma_csr_idle,
    output logic                 [pst_pkg::POINT_COUNT_W-1:0] wdma_csr_records,
    input  logic                 [                       1:0] peak_wdma_valid,
    input  pst_pkg::pst_record_t                              peak_wdma_record[2],
    output logic                 [                       1:0] wdma_peak_ready,
    output logic                                              axi_awvalid,
    input  logic                                              axi_awready,
    output logic                 [              AXI_ID_W-1:0] axi_awid,
    output logic                 [   pst_pkg::AXI_ADDR_W-1:0] axi_awaddr,
    output logic                 [                       7:0] axi_awlen,
    output logic                 [                       2:0] axi_awsize,
    output logic                 [                       1:0] axi_awburst,
    output logic                 [                       3:0] axi_awcache,
    output logic                 [                       2:0] axi_awprot,
    output logic                                              axi_wvalid,
    input  logic                                              axi_wready,
    output logic                 [   pst_pkg::AXI_DATA_W-1:0] axi_wdata,
    output logic                 [   pst_pkg::AXI_STRB_W-1:0] axi_wstrb,
    output logic                                              axi_wlast,
    input  logic                                              axi_bvalid,
    output logic                                              axi_bready,
    // Responses are taken in order on the single write ID
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 [              AXI_ID_W-1:0] axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [                       1:0] axi_bresp
);

  import pst_pkg::*;

  localparam int unsigned ARRAYS = 2;
  localparam int unsigned RECORD_QUEUE_DEPTH = 2;
  localparam int unsigned RECORD_COUNT_W = $clog2(RECORD_QUEUE_DEPTH + 1);
  localparam int unsigned WRITE_OUTSTANDING = 4;
  localparam int unsigned OUTSTANDING_W = $clog2(WRITE_OUTSTANDING + 1);
  localparam int unsigned BLOCK_SLOTS = 2;
  localparam int unsigned BUFFER_BEATS = BLOCK_SLOTS * AXI_MAX_BURST_BEATS;
  localparam int unsigned BEAT_INDEX_W = $clog2(BUFFER_BEATS);
  localparam int unsigned BLOCK_RECORDS = 2 * AXI_MAX_BURST_BEATS;
  localparam int unsigned BLOCK_RECORDS_W = $clog2(BLOCK_RECORDS + 1);
  localparam int unsigned BLOCK_ADDR_W = AXI_ADDR_W - 8;
  localparam int unsigned SLOT_COUNT_W = $clog2(BLOCK_SLOTS + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [AXI_STRB_W-1:0] STRB_ALL = '1;
  localparam logic [AXI_STRB_W-1:0] STRB_LOW_HALF = {
    {(AXI_STRB_W / 2) {1'b0}}, {(AXI_STRB_W / 2) {1'b1}}
  };

  typedef struct packed {
    logic [3:0] len;
    logic       odd;
    logic       job_last;
  } burst_desc_t;

  typedef struct packed {
    logic [BLOCK_RECORDS_W-1:0] records;
    logic                       job_last;
  } response_t;

  // Job setup
  logic                                  job_clear;
  logic                                  start_s1;
  logic             [ POINT_COUNT_W-1:0] job_points_s1;
  logic             [       POINT_W-1:0] last_index_q;
  logic             [       LINES_W-1:0] job_rows;
  logic             [     SAMPLES_W-5:0] job_columns;

  // Error and abort
  logic                                  discard_q;
  logic                                  error_now;
  logic                                  stop_now;

  // Record queues and merge
  logic             [        ARRAYS-1:0] queue_ready;
  logic             [        ARRAYS-1:0] head_valid;
  pst_record_t                           head_record           [      ARRAYS];
  logic             [        ARRAYS-1:0] head_match;
  logic             [        ARRAYS-1:0] head_pop;
  logic             [RECORD_COUNT_W-1:0] queue_count_unused    [      ARRAYS];
  logic                                  merge_allowed;
  logic                                  merge_pop;
  logic             [       POINT_W-1:0] next_index_q;

  // Packing into the block buffer
  logic                                  pack_valid_s1;
  logic             [       POINT_W-1:0] pack_index_s1;
  pst_record_data_t                      pack_data_s1;
  logic                                  pack_job_last;
  logic                                  pack_block_end;
  logic                                  pack_write;
  logic             [      RECORD_W-1:0] buffer_low_q          [BUFFER_BEATS];
  logic             [      RECORD_W-1:0] buffer_high_q         [BUFFER_BEATS];
  burst_desc_t                           burst_desc_q          [ BLOCK_SLOTS];
  logic             [  SLOT_COUNT_W-1:0] blocks_held_q;
  logic             [  SLOT_COUNT_W-1:0] blocks_waiting_q;

  // Address channel
  logic                                  aw_load;
  logic                                  awvalid_q;
  logic             [  BLOCK_ADDR_W-1:0] aw_block_q;
  logic             [  BLOCK_ADDR_W-1:0] awaddr_block_q;
  logic             [               3:0] awlen_q;
  logic                                  aw_slot_q;
  burst_desc_t                           aw_desc;
  logic             [ OUTSTANDING_W-1:0] outstanding_q;
  logic             [ OUTSTANDING_W-1:0] outstanding_next;

  // Data channel
  logic             [  SLOT_COUNT_W-1:0] w_bursts_q;
  logic                                  w_slot_q;
  logic             [               3:0] w_beat_q;
  logic             [               3:0] w_len;
  logic                                  w_odd;
  logic                                  w_load;
  logic                                  w_load_last;
  logic                                  w_load_odd;
  logic             [  BEAT_INDEX_W-1:0] w_read_index;
  logic                                  wvalid_q;
  logic             [    AXI_DATA_W-1:0] wdata_q;
  logic             [    AXI_STRB_W-1:0] wstrb_q;
  logic                                  wlast_q;

  // Response channel
  logic                                  bready_q;
  logic                                  b_fire;
  logic                                  b_okay;
  response_t                             response_push_data;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  response_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  response_t                             response_head;
  logic                                  response_ready_unused;
  logic             [ OUTSTANDING_W-1:0] response_count_unused;
  logic                                  error_q;
  logic                                  done_q;
  logic             [ POINT_COUNT_W-1:0] records_q;
  logic                                  idle_q;

  assign job_clear = csr_unit_start;

  // Point count, in two steps after the start pulse
  assign job_rows    = (csr_unit_job.lines + 1'b1) >> 1;
  assign job_columns = csr_unit_job.samples[SAMPLES_W-1:4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_s1 <= 1'b0;
    end else begin
      start_s1 <= csr_unit_start;
    end
  end

  always_ff @(posedge clk) begin
    if (csr_unit_start) begin
      job_points_s1 <= POINT_COUNT_W'(job_rows) * POINT_COUNT_W'(job_columns);
    end
    if (start_s1) begin
      last_index_q <= job_points_s1 - 1'b1;
    end
  end

  // Error and abort
  assign b_fire    = axi_bvalid && bready_q;
  assign b_okay    = (axi_bresp == RESP_OKAY);
  assign error_now = b_fire && !b_okay;

  // An error response stops the merge, the buffer and the address channel from the next cycle on,
  // so the response handshake only drives the response counters and a few flops. An address loaded
  // in the error cycle is offered one cycle after the response, which the abort rules allow.
  assign stop_now = discard_q || csr_unit_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
    end else if (job_clear) begin
      discard_q <= 1'b0;
    end else if (error_now || csr_unit_abort) begin
      discard_q <= 1'b1;
    end
  end

  // Record queues, emptied and kept empty while discarding
  for (genvar array = 0; array < ARRAYS; array++) begin : g_array

    pst_fifo #(
        .WIDTH($bits(pst_record_t)),
        .DEPTH(RECORD_QUEUE_DEPTH)
    ) u_record_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .fifo_clear(job_clear || stop_now),
        .push_valid(peak_wdma_valid[array]),
        .push_ready(queue_ready[array]),
        .push_data (peak_wdma_record[array]),
        .pop_valid (head_valid[array]),
        .pop_ready (head_pop[array]),
        .pop_data  (head_record[array]),
        .fifo_count(queue_count_unused[array])
    );

    assign head_match[array] = head_valid[array] && (head_record[array].index == next_index_q);
    assign head_pop[array]   = head_match[array] && merge_allowed;

  end

  // Raster merge, one record every other cycle at most
  assign merge_allowed = !pack_valid_s1 && (blocks_held_q < SLOT_COUNT_W'(BLOCK_SLOTS)) && !stop_now;
  assign merge_pop = (head_pop != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index_q  <= '0;
      pack_valid_s1 <= 1'b0;
    end else begin
      if (job_clear) begin
        next_index_q <= '0;
      end else if (merge_pop) begin
        next_index_q <= next_index_q + 1'b1;
      end
      pack_valid_s1 <= merge_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_pop) begin
      pack_index_s1 <= head_pop[1] ? head_record[1].index : head_record[0].index;
      pack_data_s1  <= head_pop[1] ? head_record[1].data : head_record[0].data;
    end
  end

  // Block buffer write
  assign pack_job_last  = (pack_index_s1 == last_index_q);
  assign pack_block_end = (pack_index_s1[4:0] == 5'd31) || pack_job_last;
  assign pack_write     = pack_valid_s1 && !stop_now;

  always_ff @(posedge clk) begin
    if (pack_write && !pack_index_s1[0]) begin
      buffer_low_q[pack_index_s1[5:1]] <= pack_data_s1;
    end
    if (pack_write && pack_index_s1[0]) begin
      buffer_high_q[pack_index_s1[5:1]] <= pack_data_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (pack_write && pack_block_end) begin
      burst_desc_q[pack_index_s1[5]] <= '{
          len: pack_index_s1[4:1],
          odd: pack_job_last && !pack_index_s1[0],
          job_last: pack_job_last
      };
    end
  end

  // Blocks in the buffer, and those of them still waiting for an address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks_held_q    <= '0;
      blocks_waiting_q <= '0;
    end else if (job_clear) begin
      blocks_held_q    <= '0;
      blocks_waiting_q <= '0;
    end else begin
      if ((pack_write && pack_block_end) && !(w_load && w_load_last)) begin
        blocks_held_q <= blocks_held_q + 1'b1;
      end else if (!(pack_write && pack_block_end) && (w_load && w_load_last)) begin
        blocks_held_q <= blocks_held_q - 1'b1;
      end
      if (stop_now) begin
        blocks_waiting_q <= '0;
      end else if ((pack_write && pack_block_end) && !aw_load) begin
        blocks_waiting_q <= blocks_waiting_q + 1'b1;
      end else if (!(pack_write && pack_block_end) && aw_load) begin
        blocks_waiting_q <= blocks_waiting_q - 1'b1;
      end
    end
  end

  // Address channel, AWVALID low for a cycle between bursts
  assign aw_desc = burst_desc_q[aw_slot_q];
  assign aw_load = (blocks_waiting_q != '0) && !awvalid_q && !stop_now
      && (outstanding_q < OUTSTANDING_W'(WRITE_OUTSTANDING));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
      aw_slot_q <= 1'b0;
    end else begin
      if (aw_load) begin
        awvalid_q <= 1'b1;
      end else if (axi_awready) begin
        awvalid_q <= 1'b0;
      end
      if (job_clear) begin
        aw_slot_q <= 1'b0;
      end else if (aw_load) begin
        aw_slot_q <= !aw_slot_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_clear) begin
      aw_block_q <= csr_unit_job.out_base[AXI_ADDR_W-1:8];
    end else if (aw_load) begin
      aw_block_q <= aw_block_q + 1'b1;
    end
    if (aw_load) begin
      awaddr_block_q <= aw_block_q;
      awlen_q        <= aw_desc.len;
    end
  end

  // Writes from address load to response
  always_comb begin
    outstanding_next = outstanding_q;
    if (aw_load && !b_fire) begin
      outstanding_next = outstanding_q + 1'b1;
    end else if (b_fire && !aw_load) begin
      outstanding_next = outstanding_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_next;
    end
  end

  // Data channel, counting bursts whose address has been loaded
  assign w_len        = burst_desc_q[w_slot_q].len;
  assign w_odd        = burst_desc_q[w_slot_q].odd;
  assign w_load       = (w_bursts_q != '0) && (!wvalid_q || axi_wready);
  assign w_load_last  = (w_beat_q == w_len);
  assign w_load_odd   = w_load_last && w_odd;
  assign w_read_index = {w_slot_q, w_beat_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_bursts_q <= '0;
      w_slot_q   <= 1'b0;
      w_beat_q   <= '0;
      wvalid_q   <= 1'b0;
    end else begin
      if (aw_load && !(w_load && w_load_last)) begin
        w_bursts_q <= w_bursts_q + 1'b1;
      end else if (!aw_load && (w_load && w_load_last)) begin
        w_bursts_q <= w_bursts_q - 1'b1;
      end
      if (job_clear) begin
        w_slot_q <= 1'b0;
        w_beat_q <= '0;
      end else if (w_load) begin
        w_slot_q <= w_load_last ? !w_slot_q : w_slot_q;
        w_beat_q <= w_load_last ? '0 : w_beat_q + 1'b1;
      end
      if (w_load) begin
        wvalid_q <= 1'b1;
      end else if (axi_wready) begin
        wvalid_q <= 1'b0;
      end
    end
  end

  // The unused half of an odd last beat is driven as zero
  always_ff @(posedge clk) begin
    if (w_load) begin
      wdata_q <= {
        w_load_odd ? RECORD_W'(0) : buffer_high_q[w_read_index], buffer_low_q[w_read_index]
      };
      wstrb_q <= w_load_odd ? STRB_LOW_HALF : STRB_ALL;
      wlast_q <= w_load_last;
    end
  end

  // Response channel
  assign response_push_data = '{
          records: BLOCK_RECORDS_W'({aw_desc.len, 1'b1}) + 1'b1 - BLOCK_RECORDS_W'(aw_desc.odd),
          job_last: aw_desc.job_last
      };

  pst_fifo #(
      .WIDTH($bits(response_t)),
      .DEPTH(WRITE_OUTSTANDING)
  ) u_response_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_clear(job_clear),
      .push_valid(aw_load),
      .push_ready(response_ready_unused),
      .push_data (response_push_data),
      .pop_valid (response_valid),
      .pop_ready (b_fire),
      .pop_data  (response_head),
      .fifo_count(response_count_unused)
  );

  // The count is summed apart from the response handshake and kept, so that axi_bvalid, which
  // arrives late in the cycle, only selects the sum instead of gating the addend.
  (* keep *)
  logic [POINT_COUNT_W-1:0] records_sum;

  assign records_sum = records_q + POINT_COUNT_W'(response_head.records);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q  <= 1'b0;
      error_q   <= 1'b0;
      done_q    <= 1'b0;
      records_q <= '0;
      idle_q    <= 1'b1;
    end else begin
      bready_q <= 1'b1;
      error_q  <= error_now;
      done_q   <= b_fire && b_okay && response_head.job_last && !discard_q && !csr_unit_abort;
      if (job_clear) begin
        records_q <= '0;
      end else if (b_fire && b_okay) begin
        records_q <= records_sum;
      end
      idle_q <= (outstanding_next == '0);
    end
  end

  // Outputs
  assign wdma_csr_error   = error_q;
  assign wdma_csr_done    = done_q;
  assign wdma_csr_idle    = idle_q;
  assign wdma_csr_records = records_q;
  assign wdma_peak_ready  = queue_ready;

  assign axi_awvalid      = awvalid_q;
  assign axi_awid         = '0;
  assign axi_awaddr       = {awaddr_block_q, 8'd0};
  assign axi_awlen        = {4'd0, awlen_q};
  assign axi_awsize       = 3'd4;
  assign axi_awburst      = 2'b01;
  assign axi_awcache      = 4'b0011;
  assign axi_awprot       = 3'b000;
  assign axi_wvalid       = wvalid_q;
  assign axi_wdata        = wdata_q;
  assign axi_wstrb        = wstrb_q;
  assign axi_wlast        = wlast_q;
  assign axi_bready       = bready_q;

endmodule
