// Proof harness of pst_wdma at the reduced grid
module formal_wdma
  import pst_pkg::*;
#(
    parameter int unsigned COLUMNS = 4,
    parameter int unsigned ROWS = 4,
    parameter int unsigned ABORT = 0,
    parameter int unsigned PROGRESS = 0,
    parameter int unsigned TAKE_BOUND = 0,
    localparam int unsigned POINTS = COLUMNS * ROWS,
    localparam int unsigned INDEX_W = $clog2(POINTS)
) (
    input logic                            clk,
    input pst_job_t                        any_job,
    input logic                            any_start,
    input logic                            any_abort,
    input logic                            any_post,
    input logic             [         1:0] any_peak_valid,
    input pst_record_data_t [         1:0] any_record_data,
    input logic             [  POINTS-1:0] any_owner,
    input logic             [ INDEX_W-1:0] any_watch,
    input logic                            axi_awready,
    input logic                            axi_wready,
    input logic                            axi_bvalid,
    input logic             [AXI_ID_W-1:0] axi_bid,
    input logic             [         1:0] axi_bresp
);

  localparam int unsigned BLOCK_RECORDS = 32;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // DUT
  logic                            rst_n;
  pst_job_t                        csr_unit_job;
  logic                            csr_unit_start;
  logic                            csr_unit_abort;
  logic                            wdma_csr_error;
  logic                            wdma_csr_done;
  logic                            wdma_csr_idle;
  logic        [POINT_COUNT_W-1:0] wdma_csr_records;
  logic        [              1:0] peak_wdma_valid;
  pst_record_t                     peak_wdma_record [2];
  logic        [              1:0] wdma_peak_ready;
  logic                            axi_awvalid;
  logic        [     AXI_ID_W-1:0] axi_awid;
  logic        [   AXI_ADDR_W-1:0] axi_awaddr;
  logic        [              7:0] axi_awlen;
  logic        [              2:0] axi_awsize;
  logic        [              1:0] axi_awburst;
  logic        [              3:0] axi_awcache;
  logic        [              2:0] axi_awprot;
  logic                            axi_wvalid;
  logic        [   AXI_DATA_W-1:0] axi_wdata;
  logic        [   AXI_STRB_W-1:0] axi_wstrb;
  logic                            axi_wlast;
  logic                            axi_bready;

  pst_wdma u_wdma (
      .clk             (clk),
      .rst_n           (rst_n),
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

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Job layout
  function automatic logic [7:0] job_points(input pst_job_t job);
    return 8'((job.lines + 1'b1) >> 1) * 8'(job.samples[SAMPLES_W-1:4]);
  endfunction

  function automatic logic [2:0] burst_count(input logic [7:0] points);
    return 3'((points + 8'd31) >> 5);
  endfunction

  function automatic logic [5:0] burst_records(input logic [7:0] points, input logic [2:0] burst);
    logic [7:0] records;
    records = points - {burst, 5'd0};
    return (records > 8'(BLOCK_RECORDS)) ? 6'(BLOCK_RECORDS) : 6'(records);
  endfunction

  function automatic logic [3:0] burst_len(input logic [7:0] points, input logic [2:0] burst);
    return 4'((7'(burst_records(points, burst)) + 7'd1) / 2 - 7'd1);
  endfunction

  // Job control as the sequencer drives it
  logic                   started_q;
  logic                   busy_q;
  logic     [        1:0] settle_q;
  logic                   done_seen_q;
  logic                   stopped_q;
  logic                   settled_q;
  logic                   abort_q;
  logic                   error_q;
  logic                   post;
  logic                   aborted_q;
  pst_job_t               job_q;
  logic     [        7:0] points_q;
  logic     [        2:0] bursts_q;
  logic     [ POINTS-1:0] owner_q;
  logic     [INDEX_W-1:0] watch_q;
  logic     [        7:0] watch_index;

  assign watch_index = 8'(watch_q);
  assign csr_unit_start = any_start;
  assign csr_unit_abort = any_abort;
  assign csr_unit_job = any_job;

  assign post = any_post && busy_q && settle_q == '0 && !csr_unit_start && wdma_csr_idle
      && !wdma_csr_error && (done_seen_q || csr_unit_abort) && peak_wdma_valid == '0;

  always_ff @(posedge clk) begin
    watch_q <= any_watch;
    if (init_q) begin
      started_q   <= 1'b0;
      busy_q      <= 1'b0;
      settle_q    <= '0;
      done_seen_q <= 1'b0;
      stopped_q   <= 1'b0;
      settled_q   <= 1'b0;
      abort_q     <= 1'b0;
      error_q     <= 1'b0;
      aborted_q   <= 1'b0;
    end else begin
      if (post && stopped_q) begin
        aborted_q <= 1'b1;
      end
      abort_q <= csr_unit_abort;
      error_q <= wdma_csr_error;
      if (csr_unit_start) begin
        started_q   <= 1'b1;
        busy_q      <= 1'b1;
        settle_q    <= 2'd2;
        done_seen_q <= 1'b0;
        stopped_q   <= 1'b0;
        settled_q   <= 1'b0;
        job_q       <= any_job;
        owner_q     <= any_owner;
        points_q    <= job_points(any_job);
        bursts_q    <= burst_count(job_points(any_job));
      end else begin
        if (post) begin
          busy_q <= 1'b0;
        end
        if (settle_q != '0) begin
          settle_q <= settle_q - 1'b1;
        end
        if (busy_q && wdma_csr_done) begin
          done_seen_q <= 1'b1;
        end
        if (csr_unit_abort || (axi_bvalid && axi_bready && axi_bresp != RESP_OKAY)) begin
          stopped_q <= 1'b1;
        end
        // An error response stops the design from the next cycle on, and an abort at once
        if (csr_unit_abort || stopped_q) begin
          settled_q <= 1'b1;
        end
      end
    end
  end

  // The geometry is fixed per task, because a free one leaves the solver with the point count
  // multiplier
  always_comb begin
    assume (init_q || any_watch == watch_q);
    assume (32'(any_watch) < POINTS);
    assume (!csr_unit_start || (!init_q && !busy_q));
    if (csr_unit_start) begin
      assume (any_job.lines == LINES_W'(2 * ROWS) || any_job.lines == LINES_W'(2 * ROWS - 1));
      assume (any_job.samples == SAMPLES_W'(16 * COLUMNS));
      assume (any_job.out_base[7:0] == '0);
    end
    if (busy_q && !csr_unit_start) begin
      assume (any_job == job_q);
    end
    if (ABORT == 0) begin
      assume (!csr_unit_abort);
      assume (axi_bresp == RESP_OKAY);
    end else begin
      assume (!csr_unit_abort || (busy_q && !csr_unit_start));
      assume (!(abort_q && busy_q) || csr_unit_abort);
      assume (!(error_q && busy_q) || csr_unit_abort);
    end
  end

  // Peak streams. Each point belongs to the array named in owner_q, and each array sends its own
  // points in raster order with any timing.
  logic             [ POINTS-1:0] sent_q;
  logic             [        1:0] peak_valid_q;
  logic             [        1:0] peak_ready_q;
  pst_record_data_t               peak_data_q  [2];
  logic             [        1:0] peak_has;
  logic             [INDEX_W-1:0] peak_next    [2];
  logic             [        1:0] peak_fire;

  always_comb begin
    for (int array = 0; array < 2; array++) begin
      peak_has[array]  = 1'b0;
      peak_next[array] = '0;
      for (int index = POINTS - 1; index >= 0; index--) begin
        if (8'(index) < points_q && owner_q[index] == array[0] && !sent_q[index]) begin
          peak_has[array]  = 1'b1;
          peak_next[array] = INDEX_W'(index);
        end
      end
    end
  end

  for (genvar array = 0; array < 2; array++) begin : g_peak
    assign peak_wdma_valid[array]        = any_peak_valid[array];
    assign peak_wdma_record[array].index = POINT_W'(peak_next[array]);
    assign peak_wdma_record[array].last  = (8'(peak_next[array]) == points_q - 1'b1);
    assign peak_wdma_record[array].data  = any_record_data[array];
    assign peak_fire[array]              = peak_wdma_valid[array] && wdma_peak_ready[array];
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      peak_valid_q <= '0;
      peak_ready_q <= '0;
    end else begin
      peak_valid_q <= peak_wdma_valid;
      peak_ready_q <= wdma_peak_ready;
    end
    peak_data_q <= '{any_record_data[0], any_record_data[1]};
    if (csr_unit_start) begin
      sent_q <= '0;
    end else begin
      for (int array = 0; array < 2; array++) begin
        if (peak_fire[array]) begin
          sent_q[peak_next[array]] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int array = 0; array < 2; array++) begin
      assume (!peak_wdma_valid[array] || (busy_q && !csr_unit_start && peak_has[array]));
      if (peak_valid_q[array] && !peak_ready_q[array] && busy_q && !csr_unit_start) begin
        assume (peak_wdma_valid[array] && any_record_data[array] == peak_data_q[array]);
      end
    end
  end

  // Watched record. The solver picks one index and we check its data wherever it goes, so a
  // record that lands in the wrong place shows up there.
  logic             watch_seen_q;
  pst_record_data_t watch_data_q;

  always_ff @(posedge clk) begin
    if (init_q || csr_unit_start) begin
      watch_seen_q <= 1'b0;
    end else begin
      for (int array = 0; array < 2; array++) begin
        if (peak_fire[array] && peak_next[array] == watch_q) begin
          watch_seen_q <= 1'b1;
          watch_data_q <= any_record_data[array];
        end
      end
    end
  end

  // Write subordinate and its view of the bursts
  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;
  logic                  aw_new;
  logic                  aw_wait_q;
  logic                  aw_valid_q;
  logic                  aw_ready_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic [           7:0] aw_len_q;
  logic                  w_wait_q;
  logic [AXI_DATA_W-1:0] w_data_q;
  logic [AXI_STRB_W-1:0] w_strb_q;
  logic                  w_last_q;
  logic                  b_wait_q;
  logic [           1:0] b_resp_q;
  logic [           2:0] aw_count_q;
  logic [           2:0] aw_done_q;
  logic [           2:0] w_count_q;
  logic [           3:0] w_beat_q;
  logic [           2:0] b_count_q;
  logic [    POINTS-1:0] written_q;
  logic [           7:0] low_index;
  logic [           7:0] high_index;
  logic [AXI_ADDR_W-1:0] burst_addr;

  assign aw_fire    = axi_awvalid && axi_awready;
  assign w_fire     = axi_wvalid && axi_wready;
  assign b_fire     = axi_bvalid && axi_bready;
  assign aw_new     = axi_awvalid && !aw_wait_q;
  assign low_index  = {w_count_q, w_beat_q, 1'b0};
  assign high_index = {w_count_q, w_beat_q, 1'b1};
  assign burst_addr = job_q.out_base + {aw_count_q, 8'd0};

  always_ff @(posedge clk) begin
    if (init_q) begin
      aw_wait_q  <= 1'b0;
      aw_valid_q <= 1'b0;
      w_wait_q   <= 1'b0;
      b_wait_q   <= 1'b0;
      aw_count_q <= '0;
      aw_done_q  <= '0;
      w_count_q  <= '0;
      w_beat_q   <= '0;
      b_count_q  <= '0;
      written_q  <= '0;
    end else begin
      aw_wait_q  <= axi_awvalid && !axi_awready;
      aw_valid_q <= axi_awvalid;
      w_wait_q   <= axi_wvalid && !axi_wready;
      b_wait_q   <= axi_bvalid && !axi_bready;
      if (csr_unit_start) begin
        aw_count_q <= '0;
        aw_done_q  <= '0;
        w_count_q  <= '0;
        w_beat_q   <= '0;
        b_count_q  <= '0;
        written_q  <= '0;
      end else begin
        aw_count_q <= aw_count_q + 3'(aw_new);
        aw_done_q  <= aw_done_q + 3'(aw_fire);
        b_count_q  <= b_count_q + 3'(b_fire);
        if (w_fire) begin
          w_beat_q  <= axi_wlast ? '0 : w_beat_q + 1'b1;
          w_count_q <= w_count_q + 3'(axi_wlast);
          if (low_index < 8'(POINTS)) begin
            written_q[low_index] <= 1'b1;
          end
          if (high_index < 8'(POINTS) && axi_wstrb[AXI_STRB_W-1]) begin
            written_q[high_index] <= 1'b1;
          end
        end
      end
    end
    aw_ready_q <= axi_awready;
    aw_addr_q  <= axi_awaddr;
    aw_len_q   <= axi_awlen;
    w_data_q   <= axi_wdata;
    w_strb_q   <= axi_wstrb;
    w_last_q   <= axi_wlast;
    b_resp_q   <= axi_bresp;
  end

  // A response only for a burst whose address and last data beat were both taken
  always_comb begin
    assume (!axi_bvalid || (b_count_q < aw_done_q && b_count_q < w_count_q));
    if (b_wait_q) begin
      assume (axi_bvalid && axi_bresp == b_resp_q);
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (!init_q) begin
      // Address channel
      if (aw_wait_q) begin
        assert (axi_awvalid && axi_awaddr == aw_addr_q && axi_awlen == aw_len_q);
      end
      if (aw_valid_q && aw_ready_q) begin
        assert (!axi_awvalid);
      end
      if (axi_awvalid) begin
        assert (axi_awid == '0 && axi_awsize == 3'd4 && axi_awburst == 2'b01
                && axi_awcache == 4'b0011 && axi_awprot == 3'b000);
      end
      if (aw_new) begin
        assert (busy_q && !settled_q);
        assert (aw_count_q < bursts_q);
        assert (axi_awaddr == burst_addr);
        assert (axi_awlen == 8'(burst_len(points_q, aw_count_q)));
      end

      // Data channel, record r at byte 8r of the output
      if (w_wait_q) begin
        assert (axi_wvalid && axi_wdata == w_data_q && axi_wstrb == w_strb_q
                && axi_wlast == w_last_q);
      end
      if (axi_wvalid) begin
        assert (w_count_q < aw_count_q || (w_count_q == aw_count_q && aw_new && w_beat_q == '0));
        assert (axi_wlast == (w_beat_q == burst_len(points_q, w_count_q)));
        assert (low_index < points_q);
        if (high_index < points_q) begin
          assert (axi_wstrb == '1);
        end else begin
          assert (axi_wstrb == 16'h00FF && axi_wlast);
        end
      end
      if (w_fire) begin
        assert (!written_q[low_index]);
        if (high_index < points_q) begin
          assert (!written_q[high_index]);
        end
        if (watch_index == low_index) begin
          assert (watch_seen_q && axi_wdata[RECORD_W-1:0] == watch_data_q);
        end
        if (watch_index == high_index) begin
          assert (watch_seen_q && axi_wdata[AXI_DATA_W-1:RECORD_W] == watch_data_q);
        end
      end

      // Responses
      if (busy_q) begin
        assert (axi_bready);
      end
      if (b_fire || wdma_csr_error) begin
        assert (busy_q);
      end

      // Completion, once and only after every record is written and answered
      if (wdma_csr_done) begin
        assert (busy_q && !done_seen_q && !stopped_q && !wdma_csr_error);
        for (int index = 0; index < POINTS; index++) begin
          assert (8'(index) >= points_q || written_q[index]);
        end
        assert (b_count_q == bursts_q && w_count_q == bursts_q);
        assert (aw_count_q == bursts_q && aw_done_q == bursts_q);
        assert (wdma_csr_records == POINT_COUNT_W'(points_q));
      end

      // Idle only once every burst that was issued has finished
      if (wdma_csr_idle) begin
        assert (aw_done_q == aw_count_q && w_count_q == aw_count_q && b_count_q == aw_count_q);
        assert (!axi_awvalid && !axi_wvalid && w_beat_q == '0);
      end
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (!init_q) begin
      cover (wdma_csr_done && owner_q[0] != owner_q[POINTS-1]);
      cover (post && stopped_q && aw_count_q != '0);
      // A second job fits the cover depth only on a small grid
      if (POINTS <= 4) begin
        cover (wdma_csr_done && aborted_q);
      end
    end
  end

  // Supporting invariants
  localparam int unsigned RECORD_DEPTH = 2;
  localparam int unsigned RESPONSE_DEPTH = 4;

  typedef struct packed {
    logic [5:0] records;
    logic       job_last;
  } response_t;

  typedef struct packed {
    logic [3:0] len;
    logic       odd;
    logic       job_last;
  } burst_desc_t;

  logic        [2:0] aw_loads;
  logic        [2:0] w_loaded;
  logic        [7:0] merged;
  logic        [7:0] packed_records;
  logic        [2:0] formed;
  logic        [7:0] load_next;
  logic        [2:0] response_count;
  logic        [1:0] response_read;
  pst_record_t       queue_entry      [             2] [RECORD_DEPTH];
  logic        [1:0] queue_count      [             2];
  logic        [1:0] queue_push_ready;
  logic        [1:0] queue_pop_valid;
  logic        [1:0] queue_write;
  logic        [1:0] queue_read;
  response_t         response_entry   [RESPONSE_DEPTH];
  burst_desc_t       desc_entry       [             2];
  logic        [2:0] last_burst;

  assign aw_loads = aw_count_q + 3'(aw_new);
  assign w_loaded = w_count_q + 3'(axi_wvalid && axi_wlast);
  assign merged = 8'(u_wdma.next_index_q);
  assign packed_records = merged - 8'(u_wdma.pack_valid_s1);
  assign formed = 3'(packed_records >> 5) + 3'(packed_records == points_q && points_q[4:0] != '0);
  assign load_next = {w_loaded, u_wdma.w_beat_q, 1'b0};
  assign response_count = u_wdma.u_response_queue.count_q;
  assign response_read = u_wdma.u_response_queue.read_ptr_q;
  assign last_burst = bursts_q - 1'b1;

  for (genvar array = 0; array < 2; array++) begin : g_queue
    assign queue_count[array]      = u_wdma.g_array[array].u_record_queue.count_q;
    assign queue_push_ready[array] = u_wdma.g_array[array].u_record_queue.push_ready_q;
    assign queue_pop_valid[array]  = u_wdma.g_array[array].u_record_queue.pop_valid_q;
    assign queue_write[array]      = u_wdma.g_array[array].u_record_queue.write_ptr_q;
    assign queue_read[array]       = u_wdma.g_array[array].u_record_queue.read_ptr_q;
    for (genvar slot = 0; slot < RECORD_DEPTH; slot++) begin : g_slot
      assign queue_entry[array][slot] = pst_record_t'(
          u_wdma.g_array[array].u_record_queue.mem_q[
              u_wdma.g_array[array].u_record_queue.read_ptr_q ^ 1'(slot)]);
    end
  end

  for (genvar slot = 0; slot < RESPONSE_DEPTH; slot++) begin : g_response
    assign response_entry[slot] = response_t'(
        u_wdma.u_response_queue.mem_q[response_read+2'(slot)]);
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_desc
    assign desc_entry[slot] = burst_desc_t'(u_wdma.burst_desc_q[slot]);
  end

  // Same numbering as the design: the block of record r is r / 32
  function automatic logic desc_matches(input burst_desc_t desc, input logic [2:0] burst);
    return desc.len == burst_len(points_q, burst) && desc.job_last == (burst == last_burst) &&
        desc.odd == (burst == last_burst && points_q[0]);
  endfunction

  // Sent records of an array form a prefix of the points it owns
  function automatic logic sent_in_order();
    logic ok;
    ok = 1'b1;
    for (int later = 0; later < POINTS; later++) begin
      if (sent_q[later] && 8'(later) >= points_q) begin
        ok = 1'b0;
      end
      for (int earlier = 0; earlier < later; earlier++) begin
        if (sent_q[later] && owner_q[earlier] == owner_q[later] && !sent_q[earlier]) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  // Sent and not yet merged, which the FIFO of the array must hold
  function automatic logic [7:0] pending_count(input int array);
    logic [7:0] count;
    count = '0;
    for (int index = 0; index < POINTS; index++) begin
      if (sent_q[index] && owner_q[index] == array[0] && 8'(index) >= merged) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  function automatic logic entry_matches(input pst_record_t entry, input int array);
    return entry.index < POINT_W'(points_q) && entry.index >= POINT_W'(merged)
        && owner_q[INDEX_W'(entry.index)] == array[0] && sent_q[INDEX_W'(entry.index)]
        && entry.last == (entry.index == POINT_W'(points_q - 1'b1))
        && (entry.index != POINT_W'(watch_q) || (watch_seen_q && entry.data == watch_data_q));
  endfunction

  always_ff @(posedge clk) begin
    if (!init_q) begin
      assert (u_wdma.idle_q == (u_wdma.outstanding_q == '0));
      assert (u_wdma.discard_q == stopped_q);
      assert (!settled_q || stopped_q);
      assert (!watch_seen_q || sent_q[watch_q]);
      if (u_wdma.error_q) begin
        assert (stopped_q);
      end

      if (!started_q) begin
        assert (!busy_q && !stopped_q && settle_q == '0);
        assert (!u_wdma.start_s1 && !u_wdma.pack_valid_s1 && !u_wdma.awvalid_q);
        assert (!u_wdma.wvalid_q && !u_wdma.done_q && u_wdma.outstanding_q == '0);
        assert (u_wdma.w_bursts_q == '0 && response_count == '0);
        assert (queue_count[0] == '0 && queue_count[1] == '0);
        assert (aw_count_q == '0 && aw_done_q == '0 && w_count_q == '0 && b_count_q == '0);
      end else begin
        // FIFO bookkeeping
        for (int array = 0; array < 2; array++) begin
          assert (queue_count[array] <= 2'(RECORD_DEPTH));
          assert (queue_push_ready[array] == (queue_count[array] != 2'(RECORD_DEPTH)));
          assert (queue_pop_valid[array] == (queue_count[array] != '0));
          assert (queue_write[array] == queue_read[array] ^ queue_count[array][0]);
        end
        assert (response_count <= 3'(RESPONSE_DEPTH));
        assert (u_wdma.u_response_queue.push_ready_q == (response_count != 3'(RESPONSE_DEPTH)));
        assert (u_wdma.u_response_queue.pop_valid_q == (response_count != '0));
        assert (u_wdma.u_response_queue.write_ptr_q == response_read + 2'(response_count));


        // Job registers
        assert (u_wdma.bready_q);
        assert (u_wdma.start_s1 == (settle_q == 2'd2));
        assert (u_wdma.job_points_s1 == POINT_COUNT_W'(points_q));
        if (settle_q <= 2'd1) begin
          assert (u_wdma.last_index_q == POINT_W'(points_q - 1'b1));
        end
        if (settle_q == 2'd2) begin
          assert (merged == '0 && queue_count[0] == '0 && queue_count[1] == '0);
        end
        if (settle_q != '0) begin
          assert (!u_wdma.pack_valid_s1);
        end
        assert (points_q == 8'(POINTS) && bursts_q == burst_count(8'(POINTS)));
        assert (job_q.out_base[7:0] == '0);
        assert (!done_seen_q || b_count_q == bursts_q);
        assert (sent_in_order());

        // Address channel
        assert (aw_loads <= bursts_q);
        assert (u_wdma.aw_block_q == job_q.out_base[AXI_ADDR_W-1:8] + 32'(aw_loads));
        assert (u_wdma.aw_slot_q == aw_loads[0]);
        assert (aw_done_q == aw_loads - 3'(u_wdma.awvalid_q));
        if (u_wdma.awvalid_q) begin
          assert (u_wdma.awaddr_block_q == job_q.out_base[AXI_ADDR_W-1:8] + 32'(aw_loads - 1'b1));
          assert (u_wdma.awlen_q == burst_len(points_q, aw_loads - 1'b1));
        end

        // Data channel
        assert (w_loaded <= aw_loads);
        assert (u_wdma.w_bursts_q == 2'(aw_loads - w_loaded));
        assert (u_wdma.w_slot_q == w_loaded[0]);
        if (axi_wvalid && !axi_wlast) begin
          assert (u_wdma.w_beat_q == w_beat_q + 1'b1);
        end else begin
          assert (u_wdma.w_beat_q == '0);
        end
        if (!axi_wvalid) begin
          assert (w_beat_q == '0);
        end
        for (int index = 0; index < POINTS; index++) begin
          if (8'(index) < points_q) begin
            assert (written_q[index] == (8'(index) < low_index));
          end
        end
        if (axi_wvalid && watch_index[7:1] == low_index[7:1]) begin
          assert (watch_seen_q);
          if (watch_q[0]) begin
            assert (axi_wdata[AXI_DATA_W-1:RECORD_W] == watch_data_q);
          end else begin
            assert (axi_wdata[RECORD_W-1:0] == watch_data_q);
          end
        end

        // Responses
        assert (b_count_q <= w_count_q && b_count_q <= aw_done_q);
        assert (u_wdma.outstanding_q == 3'(aw_loads - b_count_q));
        assert (response_count == 3'(aw_loads - b_count_q));
        for (int slot = 0; slot < RESPONSE_DEPTH; slot++) begin
          if (3'(slot) < response_count) begin
            assert (response_entry[slot].records == burst_records(points_q, b_count_q + 3'(slot)));
            assert (response_entry[slot].job_last == (b_count_q + 3'(slot) == last_burst));
          end
        end
        if (!stopped_q) begin
          assert (u_wdma.records_q == POINT_COUNT_W'(
              ({b_count_q, 5'd0} > points_q) ? points_q : {b_count_q, 5'd0}));
        end
        if (u_wdma.done_q) begin
          assert (b_count_q == bursts_q);
        end

        // Blocks whose address is loaded and whose data is still to go
        for (int burst = 0; burst < 4; burst++) begin
          if (3'(burst) >= w_loaded && 3'(burst) < aw_loads) begin
            assert (desc_matches(desc_entry[burst%2], 3'(burst)));
          end
        end
        if (watch_index >= load_next && 3'(watch_index >> 5) < aw_loads) begin
          assert (watch_seen_q);
          if (watch_q[0]) begin
            assert (u_wdma.buffer_high_q[watch_index[5:1]] == watch_data_q);
          end else begin
            assert (u_wdma.buffer_low_q[watch_index[5:1]] == watch_data_q);
          end
        end

        if (settled_q) begin
          assert (queue_count[0] == '0 && queue_count[1] == '0);
          assert (!u_wdma.pack_valid_s1 && u_wdma.blocks_waiting_q == '0);
          assert (!u_wdma.done_q);
        end else if (!stopped_q) begin
          if (b_count_q == bursts_q) begin
            assert (done_seen_q || u_wdma.done_q);
          end
          // Records on their way into the block buffer
          assert (merged <= points_q);
          assert (u_wdma.next_index_q == POINT_W'(merged));
          for (int index = 0; index < POINTS; index++) begin
            if (8'(index) < merged) begin
              assert (sent_q[index]);
            end
          end
          for (int array = 0; array < 2; array++) begin
            assert (8'(queue_count[array]) == pending_count(array));
            if (queue_count[array] != '0) begin
              assert (entry_matches(queue_entry[array][0], array));
            end
            if (queue_count[array] == 2'd2) begin
              assert (entry_matches(queue_entry[array][1], array));
              assert (queue_entry[array][0].index < queue_entry[array][1].index);
            end
          end
          if (u_wdma.pack_valid_s1) begin
            assert (merged != '0);
            assert (u_wdma.pack_index_s1 == POINT_W'(merged - 1'b1));
            if (u_wdma.pack_index_s1 == POINT_W'(watch_q)) begin
              assert (watch_seen_q && u_wdma.pack_data_s1 == watch_data_q);
            end
          end

          // Blocks in the buffer
          assert (aw_loads <= formed);
          assert (u_wdma.blocks_held_q == 2'(formed - w_loaded));
          assert (u_wdma.blocks_waiting_q == 2'(formed - aw_loads));
          assert (formed - w_loaded <= 3'd2);
          assert (packed_records <= {w_loaded + 3'd2, 5'd0});
          for (int burst = 0; burst < 4; burst++) begin
            if (3'(burst) >= w_loaded && 3'(burst) < formed) begin
              assert (desc_matches(desc_entry[burst%2], 3'(burst)));
            end
          end
          if (watch_index >= load_next && watch_index < packed_records) begin
            assert (watch_seen_q);
            if (watch_q[0]) begin
              assert (u_wdma.buffer_high_q[watch_index[5:1]] == watch_data_q);
            end else begin
              assert (u_wdma.buffer_low_q[watch_index[5:1]] == watch_data_q);
            end
          end
        end

        if (!busy_q) begin
          assert (u_wdma.outstanding_q == '0 && !u_wdma.pack_valid_s1);
          assert (queue_count[0] == '0 && queue_count[1] == '0);
          assert (settle_q == '0);
        end
      end
    end
  end

  // Bounded progress, proved by induction over a stall counter: every progress event restarts
  // it, it stays below STALL_BOUND, and the job age stays below STALL_BOUND per event so far
  localparam int unsigned DELAY = 4;
  localparam int unsigned STALL_BOUND = DELAY + 1;
  localparam int unsigned BEATS = (POINTS + 1) / 2;
  localparam int unsigned BURSTS = (POINTS + BLOCK_RECORDS - 1) / BLOCK_RECORDS;
  localparam int unsigned JOB_EVENTS = POINTS + 3 * BURSTS + BEATS + 1;
  localparam int unsigned STOP_EVENTS = 2 * BURSTS + BEATS;
  localparam int unsigned JOB_BOUND = STALL_BOUND * (JOB_EVENTS + 1);
  localparam int unsigned ABORT_BOUND = STALL_BOUND * (STOP_EVENTS + 1);

  if (PROGRESS != 0) begin : g_progress
    logic [2:0] peak_idle_q   [2];
    logic [2:0] aw_stall_q;
    logic [2:0] w_stall_q;
    logic [2:0] b_idle_q;
    logic       b_pending;
    logic [2:0] job_step;
    logic [2:0] stop_step;
    logic [9:0] job_age_q;
    logic [6:0] job_events_q;
    logic [3:0] job_stall_q;
    logic [9:0] stop_age_q;
    logic [6:0] stop_events_q;
    logic [3:0] stop_stall_q;
    logic [7:0] w_fires_q;
    logic       in_job;
    logic       in_stop;

    assign b_pending = b_count_q < aw_done_q && b_count_q < w_count_q;
    assign job_step  = 3'(u_wdma.merge_pop) + 3'(aw_new) + 3'(aw_fire) + 3'(w_fire) + 3'(b_fire)
        + 3'(wdma_csr_done);
    assign stop_step = 3'(aw_fire) + 3'(w_fire) + 3'(b_fire);
    assign in_job = busy_q && !stopped_q && !done_seen_q;
    assign in_stop = busy_q && stopped_q && !wdma_csr_idle;

    always_ff @(posedge clk) begin
      if (init_q) begin
        peak_idle_q <= '{default: '0};
        aw_stall_q  <= '0;
        w_stall_q   <= '0;
        b_idle_q    <= '0;
      end else begin
        for (int array = 0; array < 2; array++) begin
          peak_idle_q[array] <= (busy_q && peak_has[array] && !peak_wdma_valid[array])
              ? peak_idle_q[array] + 1'b1 : '0;
        end
        aw_stall_q <= (axi_awvalid && !axi_awready) ? aw_stall_q + 1'b1 : '0;
        w_stall_q  <= (axi_wvalid && !axi_wready) ? w_stall_q + 1'b1 : '0;
        b_idle_q   <= (b_pending && !axi_bvalid) ? b_idle_q + 1'b1 : '0;
      end
      if (init_q || csr_unit_start) begin
        job_age_q     <= '0;
        job_events_q  <= '0;
        job_stall_q   <= '0;
        stop_age_q    <= '0;
        stop_events_q <= '0;
        stop_stall_q  <= '0;
        w_fires_q     <= '0;
      end else begin
        if (job_age_q != '1) begin
          job_age_q <= job_age_q + 1'b1;
        end
        job_events_q <= job_events_q + 7'(job_step);
        job_stall_q  <= (job_step != '0 || job_stall_q == '1) ? '0 : job_stall_q + 1'b1;
        if (stopped_q) begin
          if (stop_age_q != '1) begin
            stop_age_q <= stop_age_q + 1'b1;
          end
          stop_events_q <= stop_events_q + 7'(stop_step);
          stop_stall_q  <= (stop_step != '0 || stop_stall_q == '1) ? '0 : stop_stall_q + 1'b1;
        end
        w_fires_q <= w_fires_q + 8'(w_fire);
      end
    end

    // Every party answers within DELAY cycles
    always_comb begin
      for (int array = 0; array < 2; array++) begin
        assume (!busy_q || csr_unit_start || !peak_has[array] || peak_wdma_valid[array]
                || 32'(peak_idle_q[array]) < DELAY - 1);
      end
      assume (!axi_awvalid || axi_awready || 32'(aw_stall_q) < DELAY - 1);
      assume (!axi_wvalid || axi_wready || 32'(w_stall_q) < DELAY - 1);
      assume (!b_pending || axi_bvalid || 32'(b_idle_q) < DELAY - 1);
    end

    always_ff @(posedge clk) begin
      if (!init_q) begin
        if (in_job) begin
          assert (32'(job_stall_q) < STALL_BOUND);
          assert (32'(job_age_q) < JOB_BOUND);
        end
        if (in_stop) begin
          assert (32'(stop_stall_q) < STALL_BOUND);
          assert (32'(stop_age_q) < ABORT_BOUND);
        end

        // Supporting invariants
        if (started_q) begin
          assert (w_fires_q == 8'((({3'd0, w_count_q, 5'd0} > 8'(points_q))
                                   ? points_q : {w_count_q, 5'd0}) + 8'd1) / 2 + 8'(w_beat_q));
          assert (32'(aw_stall_q) < DELAY && 32'(w_stall_q) < DELAY && 32'(b_idle_q) < DELAY);
          if (in_job) begin
            assert (32'(job_age_q) <= STALL_BOUND * 32'(job_events_q) + 32'(job_stall_q));
            assert (job_events_q == 7'(merged) + 7'(aw_count_q) + 7'(aw_done_q)
                    + 7'(w_fires_q) + 7'(b_count_q) + 7'(done_seen_q));
          end
          if (in_stop) begin
            assert (32'(stop_age_q) <= STALL_BOUND * 32'(stop_events_q) + 32'(stop_stall_q));
            assert (stop_events_q <= 7'(aw_done_q) + 7'(w_fires_q) + 7'(b_count_q));
          end
          if (!stopped_q) begin
            assert (stop_age_q == '0 && stop_events_q == '0 && stop_stall_q == '0);
          end
        end
      end
    end
  end

  // Take bound. A record counts as waiting from the first cycle in which it and every record of a
  // lower index have been offered, and it must be taken within TAKE_BOUND cycles, the first one
  // included. Offers stay up until taken, so the condition holds until the record is taken.
  if (TAKE_BOUND != 0) begin : g_take
    logic [1:0] lower_offered;
    logic [5:0] take_wait_q   [2];

    always_comb begin
      for (int array = 0; array < 2; array++) begin
        lower_offered[array] = 1'b1;
        for (int index = 0; index < POINTS; index++) begin
          if (8'(index) < points_q && INDEX_W'(index) < peak_next[array]
              && owner_q[index] != array[0] && !sent_q[index]
              && !(peak_wdma_valid[1-array] && peak_next[1-array] == INDEX_W'(index))) begin
            lower_offered[array] = 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int array = 0; array < 2; array++) begin
        if (init_q || csr_unit_start || !busy_q || stopped_q) begin
          take_wait_q[array] <= '0;
        end else if (peak_wdma_valid[array] && !wdma_peak_ready[array] && lower_offered[array]
                     && take_wait_q[array] != '1) begin
          take_wait_q[array] <= take_wait_q[array] + 1'b1;
        end else begin
          take_wait_q[array] <= '0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!init_q) begin
        for (int array = 0; array < 2; array++) begin
          if (busy_q && !stopped_q && !csr_unit_start && peak_wdma_valid[array]
              && lower_offered[array]) begin
            assert (32'(take_wait_q[array]) < TAKE_BOUND);
          end
          if (take_wait_q[array] != '0) begin
            assert (peak_wdma_valid[array] && lower_offered[array] && busy_q);
          end
        end
      end
    end
  end

endmodule
