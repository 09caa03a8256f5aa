// Unit testbench for pst_wdma: raster merge, burst packing, responses and abort
module tb_wdma;

  import pst_pkg::*;

  localparam int unsigned ARRAYS = 2;
  localparam int unsigned TIMEOUT_CYCLES = 400000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     number;
  } aw_entry_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_entry_t;

  typedef struct {
    longint unsigned due;
    int unsigned     number;
  } b_entry_t;

  logic                            clk;
  logic                            rst_n;
  pst_job_t                        job;
  logic                            start;
  logic                            abort;
  logic                            wdma_csr_error;
  logic                            wdma_csr_done;
  logic                            wdma_csr_idle;
  logic        [POINT_COUNT_W-1:0] wdma_csr_records;
  logic        [       ARRAYS-1:0] peak_valid;
  pst_record_t                     peak_record      [ARRAYS];
  logic        [       ARRAYS-1:0] peak_ready;
  logic                            awvalid;
  logic                            awready;
  logic        [     AXI_ID_W-1:0] awid;
  logic        [   AXI_ADDR_W-1:0] awaddr;
  logic        [              7:0] awlen;
  logic        [              2:0] awsize;
  logic        [              1:0] awburst;
  logic        [              3:0] awcache;
  logic        [              2:0] awprot;
  logic                            wvalid;
  logic                            wready;
  logic        [   AXI_DATA_W-1:0] wdata;
  logic        [   AXI_STRB_W-1:0] wstrb;
  logic                            wlast;
  logic                            bvalid;
  logic                            bready;
  logic        [     AXI_ID_W-1:0] bid;
  logic        [              1:0] bresp;

  pst_wdma #(
      .AXI_ID_W(AXI_ID_W)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_unit_job    (job),
      .csr_unit_start  (start),
      .csr_unit_abort  (abort),
      .wdma_csr_error  (wdma_csr_error),
      .wdma_csr_done   (wdma_csr_done),
      .wdma_csr_idle   (wdma_csr_idle),
      .wdma_csr_records(wdma_csr_records),
      .peak_wdma_valid (peak_valid),
      .peak_wdma_record(peak_record),
      .wdma_peak_ready (peak_ready),
      .axi_awvalid     (awvalid),
      .axi_awready     (awready),
      .axi_awid        (awid),
      .axi_awaddr      (awaddr),
      .axi_awlen       (awlen),
      .axi_awsize      (awsize),
      .axi_awburst     (awburst),
      .axi_awcache     (awcache),
      .axi_awprot      (awprot),
      .axi_wvalid      (wvalid),
      .axi_wready      (wready),
      .axi_wdata       (wdata),
      .axi_wstrb       (wstrb),
      .axi_wlast       (wlast),
      .axi_bvalid      (bvalid),
      .axi_bready      (bready),
      .axi_bid         (bid),
      .axi_bresp       (bresp)
  );

  // Test settings of the running job
  int unsigned                    stall_percent;
  int unsigned                    latency_max;
  int unsigned                    source_gap_max;
  int                             error_burst;
  logic                           awready_hold;
  logic                           sources_on;

  // Job bookkeeping
  int unsigned                    job_points;
  longint unsigned                out_base;
  logic            [RECORD_W-1:0] record_data      [MAX_POINTS];
  bit                             record_taken     [MAX_POINTS];
  int unsigned                    source_queue     [    ARRAYS]       [$];
  int unsigned                    gap_left         [    ARRAYS];
  int unsigned                    records_taken;
  byte unsigned                   memory           [longint unsigned];
  int unsigned                    byte_writes      [longint unsigned];
  aw_entry_t                      aw_queue         [         $];
  w_entry_t                       w_queue          [         $];
  b_entry_t                       b_queue          [         $];
  int unsigned                    bursts_presented;
  int unsigned                    bursts_accepted;
  int unsigned                    bursts_written;
  int unsigned                    bursts_answered;
  int unsigned                    records_okay;
  int unsigned                    done_pulses;
  int unsigned                    error_pulses;
  longint unsigned                cycle;
  longint unsigned                last_b_cycle;
  longint unsigned                done_cycle;
  longint unsigned                stop_cycle;
  longint unsigned                last_b_due;
  logic                           aw_pending_q;
  int unsigned                    failures;

  task automatic fail(input string message);
    failures++;
    $error("tb_wdma: %s (cycle %0d)", message, cycle);
    if (failures > 10) begin
      $fatal(1, "tb_wdma: too many failures");
    end
  endtask

  function automatic int unsigned chance(input int unsigned percent);
    return int'(($urandom % 100) < percent);
  endfunction

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Peak unit models, each stream in increasing raster order
  for (genvar array = 0; array < ARRAYS; array++) begin : g_source
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        peak_valid[array] <= 1'b0;
        gap_left[array]   <= 0;
      end else begin
        if (peak_valid[array] && peak_ready[array]) begin
          record_taken[peak_record[array].index] = 1'b1;
          records_taken++;
        end
        if (!peak_valid[array] || peak_ready[array]) begin
          if (gap_left[array] != 0) begin
            peak_valid[array] <= 1'b0;
            gap_left[array]   <= gap_left[array] - 1;
          end else if (sources_on && source_queue[array].size() != 0) begin
            int unsigned index;
            index = source_queue[array].pop_front();
            peak_valid[array]        <= 1'b1;
            peak_record[array].index <= POINT_W'(index);
            peak_record[array].last  <= (index == job_points - 1);
            peak_record[array].data  <= record_data[index];
            gap_left[array]          <= (source_gap_max == 0) ? 0 : $urandom % (source_gap_max + 1);
          end else begin
            peak_valid[array] <= 1'b0;
          end
        end
      end
    end
  end

  // Write subordinate: address and data acceptance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready      <= 1'b0;
      wready       <= 1'b0;
      aw_pending_q <= 1'b0;
    end else begin
      awready      <= !awready_hold && !chance(stall_percent);
      wready       <= !chance(stall_percent);
      aw_pending_q <= awvalid && !awready;
      if (awvalid && !aw_pending_q) begin
        check_new_burst();
      end
      if (awvalid && awready) begin
        aw_queue.push_back('{addr: longint'(awaddr), len: int'(awlen), number: bursts_accepted});
        bursts_accepted++;
      end
      if (wvalid && wready) begin
        w_queue.push_back('{data: wdata, strb: wstrb, last: wlast});
      end
      write_memory();
    end
  end

  // Write subordinate: responses in order after a random latency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      bid    <= '0;
      bresp  <= RESP_OKAY;
    end else begin
      if (bvalid && bready) begin
        if (bresp == RESP_OKAY) begin
          records_okay += records_in_burst(b_queue[0].number);
        end
        void'(b_queue.pop_front());
        bursts_answered++;
        last_b_cycle = cycle;
      end
      if ((!bvalid || bready) && b_queue.size() != 0 && (!bvalid || b_queue.size() > 1)) begin
        b_entry_t next;
        next = bvalid ? b_queue[1] : b_queue[0];
        if (next.due <= cycle && !chance(stall_percent)) begin
          bvalid <= 1'b1;
          bresp  <= (int'(next.number) == error_burst) ? RESP_SLVERR : RESP_OKAY;
        end else begin
          bvalid <= 1'b0;
        end
      end else if (bready) begin
        bvalid <= 1'b0;
      end
    end
  end

  function automatic int unsigned records_in_burst(input int unsigned number);
    int unsigned first;
    first = 32 * number;
    return (job_points - first < 32) ? job_points - first : 32;
  endfunction

  // A new address must cover exactly one block whose records have all been handed over
  task automatic check_new_burst();
    longint unsigned offset;
    int unsigned number;
    int unsigned records;
    bursts_presented++;
    if (stop_cycle != 0 && cycle > stop_cycle) begin
      fail("new burst after an error or abort");
    end
    offset = longint'(awaddr) - out_base;
    number = int'(offset >> 8);
    if (offset[7:0] != 0 || longint'(awaddr) < out_base || number != bursts_presented - 1) begin
      fail($sformatf("burst %0d at %h, expected block %0d", number, awaddr, bursts_presented - 1));
      return;
    end
    records = records_in_burst(number);
    if (int'(awlen) != (records + 1) / 2 - 1) begin
      fail($sformatf("burst %0d has AWLEN %0d for %0d records", number, awlen, records));
    end
    for (int unsigned index = 32 * number; index < 32 * number + records; index++) begin
      if (!record_taken[index]) begin
        fail($sformatf("burst %0d issued before record %0d was handed over", number, index));
      end
    end
  endtask

  // Pair data beats with addresses and store the enabled bytes
  task automatic write_memory();
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      aw_entry_t   burst;
      int unsigned beat;
      burst = aw_queue[0];
      beat  = 0;
      while (beat < w_queue.size() && !w_queue[beat].last) begin
        beat++;
      end
      if (beat == w_queue.size()) begin
        break;
      end
      if (beat != burst.len) begin
        fail($sformatf("burst %0d has %0d beats for AWLEN %0d", burst.number, beat + 1, burst.len));
      end
      for (int unsigned position = 0; position <= beat; position++) begin
        w_entry_t entry;
        entry = w_queue.pop_front();
        for (int unsigned lane = 0; lane < AXI_STRB_W; lane++) begin
          if (entry.strb[lane]) begin
            longint unsigned address;
            address = burst.addr + 16 * position + lane;
            memory[address] = entry.data[8*lane+:8];
            byte_writes[address] = byte_writes.exists(address) ? byte_writes[address] + 1 : 1;
          end
        end
      end
      void'(aw_queue.pop_front());
      bursts_written++;
      last_b_due = (cycle + 1 + $urandom % (latency_max + 1) > last_b_due)
          ? cycle + 1 + $urandom % (latency_max + 1) : last_b_due + 1;
      b_queue.push_back('{due: last_b_due, number: burst.number});
    end
  endtask

  // Completion and error pulses
  always @(posedge clk) begin
    if (rst_n && wdma_csr_done) begin
      done_pulses++;
      done_cycle = cycle;
    end
    if (rst_n && wdma_csr_error) begin
      error_pulses++;
    end
  end

  // Job setup with its record streams
  task automatic setup_job(input int unsigned lines, input int unsigned samples,
                           input longint unsigned base, input int unsigned split_percent);
    sources_on = 1'b0;
    job_points = ((lines + 1) / 2) * (samples / 16);
    out_base = base;
    job = '0;
    job.ref_base = 40'h00_1000_0000;
    job.search_base = 40'h00_2000_0000;
    job.out_base = AXI_ADDR_W'(base);
    job.pitch = 32'(4 * samples);
    job.lines = LINES_W'(lines);
    job.samples = SAMPLES_W'(samples);
    for (int unsigned index = 0; index < job_points; index++) begin
      record_data[index]  = {$urandom, $urandom};
      record_taken[index] = 1'b0;
    end
    memory.delete();
    byte_writes.delete();
    records_taken = 0;
    bursts_presented = 0;
    bursts_accepted = 0;
    bursts_written = 0;
    bursts_answered = 0;
    records_okay = 0;
    done_pulses = 0;
    error_pulses = 0;
    stop_cycle = 0;
    done_cycle = 0;
    last_b_cycle = 0;
    last_b_due = 0;
    // Runs of points alternate between the arrays, as dispatch does
    for (int unsigned index = 0, array = 0; index < job_points; index++) begin
      if (chance(split_percent) != 0) begin
        array = 1 - array;
      end
      source_queue[array].push_back(index);
    end
  endtask

  task automatic start_job();
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    sources_on = 1'b1;
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Runs a job to its done pulse and checks every record and byte
  task automatic run_clean_job(input string name, input int unsigned lines,
                               input int unsigned samples, input longint unsigned base);
    longint unsigned begin_cycle;
    longint unsigned spent;
    setup_job(lines, samples, base, 50);
    begin_cycle = cycle;
    start_job();
    spent = 0;
    while (done_pulses == 0 && spent < TIMEOUT_CYCLES) begin
      wait_cycles(1);
      spent++;
    end
    if (done_pulses == 0) begin
      fail($sformatf("%s: no done after %0d cycles", name, spent));
      return;
    end
    wait_cycles(4);
    if (done_pulses != 1) fail($sformatf("%s: %0d done pulses", name, done_pulses));
    if (error_pulses != 0) fail($sformatf("%s: error pulse without an error response", name));
    if (done_cycle != last_b_cycle + 1) begin
      fail($sformatf("%s: done at %0d, last response at %0d", name, done_cycle, last_b_cycle));
    end
    if (int'(wdma_csr_records) != job_points) begin
      fail($sformatf("%s: %0d records reported, %0d expected", name, wdma_csr_records, job_points));
    end
    if (bursts_answered != (job_points + 31) / 32) begin
      fail($sformatf("%s: %0d bursts answered", name, bursts_answered));
    end
    if (!wdma_csr_idle) fail($sformatf("%s: not idle after done", name));
    check_memory(name, job_points);
    $display("tb_wdma: %s: %0d records in %0d cycles", name, job_points, cycle - begin_cycle);
    if (job_points >= 1024 && (cycle - begin_cycle) > 8 * job_points) begin
      fail($sformatf("%s: %0d cycles for %0d records", name, cycle - begin_cycle, job_points));
    end
  endtask

  // Written records carry their data and land once each, and nothing else is written
  task automatic check_memory(input string name, input int unsigned written);
    int unsigned wrong;
    wrong = 0;
    for (int unsigned index = 0; index < written; index++) begin
      for (int unsigned lane = 0; lane < 8; lane++) begin
        longint unsigned address;
        address = out_base + 8 * index + lane;
        if (!byte_writes.exists(
                address
            ) || byte_writes[address] != 1 ||
                memory[address] != record_data[index][8*lane+:8]) begin
          wrong++;
        end
      end
    end
    foreach (byte_writes[address]) begin
      if (address < out_base || address >= out_base + 8 * job_points) begin
        wrong++;
      end
    end
    if (wrong != 0) fail($sformatf("%s: %0d bytes wrong in memory", name, wrong));
  endtask

  // Aborts the job at a chosen record count, or after a write error, and checks the drain
  task automatic run_aborted_job(input string name, input int unsigned lines,
                                 input int unsigned samples, input longint unsigned base,
                                 input int unsigned abort_after, input int burst_with_error,
                                 input bit hold_awready);
    longint unsigned spent;
    setup_job(lines, samples, base, 50);
    error_burst = burst_with_error;
    start_job();
    spent = 0;
    if (burst_with_error < 0) begin
      while (records_taken < abort_after && spent < TIMEOUT_CYCLES) begin
        wait_cycles(1);
        spent++;
      end
      // The abort arrives while a burst waits for AWREADY
      if (hold_awready) begin
        awready_hold = 1'b1;
        wait_cycles(1);
        while (!awvalid && spent < TIMEOUT_CYCLES) begin
          wait_cycles(1);
          spent++;
        end
        wait_cycles($urandom % 4);
        if (!awvalid || awready) fail($sformatf("%s: no address waiting at the abort", name));
      end
      abort = 1'b1;
      stop_cycle = cycle;
      wait_cycles(1 + $urandom % 20);
      awready_hold = 1'b0;
    end else begin
      while (error_pulses == 0 && spent < TIMEOUT_CYCLES) begin
        wait_cycles(1);
        spent++;
      end
      stop_cycle = last_b_cycle;
      abort = 1'b1;
    end
    while (!(wdma_csr_idle && source_queue[0].size() == 0 && source_queue[1].size() == 0
             && peak_valid == '0) && spent < TIMEOUT_CYCLES) begin
      wait_cycles(1);
      spent++;
    end
    wait_cycles(3);
    if (!wdma_csr_idle || spent >= TIMEOUT_CYCLES) begin
      fail($sformatf(
           "%s: never drained (idle %b, %0d and %0d records queued, %0d bursts issued, %0d answered)",
           name,
           wdma_csr_idle,
           source_queue[0].size(),
           source_queue[1].size(),
           bursts_presented,
           bursts_answered
           ));
    end
    if (done_pulses != 0) fail($sformatf("%s: done pulse in an aborted job", name));
    if (bursts_answered != bursts_presented || bursts_written != bursts_presented) begin
      fail($sformatf(
           "%s: %0d bursts issued, %0d written, %0d answered",
           name,
           bursts_presented,
           bursts_written,
           bursts_answered
           ));
    end
    if (error_pulses != ((burst_with_error >= 0) ? 1 : 0)) begin
      fail($sformatf("%s: %0d error pulses", name, error_pulses));
    end
    if (int'(wdma_csr_records) != records_okay) begin
      fail($sformatf(
           "%s: %0d records reported, %0d answered OKAY", name, wdma_csr_records, records_okay));
    end
    if (records_taken != job_points) fail($sformatf("%s: records left with the peak units", name));
    check_memory_partial(name);
    abort = 1'b0;
    error_burst = -1;
    wait_cycles(2);
    $display("tb_wdma: %s: %0d of %0d bursts written before the drain ended", name,
             bursts_presented, (job_points + 31) / 32);
  endtask

  // After an abort every written block is complete and correct
  task automatic check_memory_partial(input string name);
    check_memory(name, (32 * bursts_presented > job_points) ? job_points : 32 * bursts_presented);
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    // A falling edge of reset before the first clock edge, also from a random start state
    rst_n = 1'b1;
    #2 rst_n = 1'b0;
    start = 1'b0;
    abort = 1'b0;
    job = '0;
    cycle = 0;
    failures = 0;
    stall_percent = 0;
    latency_max = 10;
    source_gap_max = 0;
    error_burst = -1;
    awready_hold = 1'b0;
    sources_on = 1'b0;
    job_points = 1;
    out_base = 0;
    wait_cycles(5);
    if (awvalid || wvalid || bready || peak_ready != '0) fail("valid or ready high in reset");
    rst_n = 1'b1;
    wait_cycles(3);

    // Shapes, odd and even record counts, short and full blocks
    run_clean_job("single record", 1, 16, 40'h00_0000_0100);
    run_clean_job("two blocks minus four", 13, 64, 40'h12_3456_7800);
    stall_percent  = 25;
    source_gap_max = 3;
    run_clean_job("odd count with stalls", 9, 112, 40'h00_0010_0000);
    latency_max = 200;
    source_gap_max = 60;
    run_clean_job("long latency", 20, 256, 40'h00_0020_0000);
    source_gap_max = 0;
    stall_percent = 50;
    latency_max = 256;
    run_clean_job("heavy stalls", 31, 144, 40'h00_0030_0000);

    // Full frame across a 4 GiB boundary, which carries into bits 39:32
    stall_percent = 25;
    latency_max   = 200;
    run_clean_job("full frame", MAX_LINES, MAX_SAMPLES, 40'h00_FFFF_8000);

    // Read-side abort, with AWREADY held low as it comes
    stall_percent = 25;
    latency_max = 40;
    source_gap_max = 2;
    run_aborted_job("abort with AW stalled", 40, 512, 40'h00_0040_0000, 300, -1, 1'b1);
    run_clean_job("clean after abort", 13, 64, 40'h00_0050_0000);
    run_aborted_job("abort at once", 40, 512, 40'h00_0060_0000, 0, -1, 1'b0);
    run_aborted_job("abort near the end", 10, 512, 40'h00_0070_0000, 160, -1, 1'b0);
    run_clean_job("clean after late abort", 9, 112, 40'h00_0080_0000);

    // Write error on a response
    run_aborted_job("write error", 40, 512, 40'h00_0090_0000, 0, 3, 1'b0);
    run_clean_job("clean after write error", 20, 256, 40'h00_00A0_0000);
    run_aborted_job("write error on the last burst", 3, 176, 40'h00_00B0_0000, 0, 0, 1'b0);
    run_clean_job("clean at the end", 2, 32, 40'h00_00C0_0000);

    if (failures != 0) begin
      $fatal(1, "tb_wdma: %0d failures", failures);
    end
    $display("PASS wdma");
    $finish;
  end

  initial begin
    #(10 * 4 * TIMEOUT_CYCLES * 10);
    $fatal(1, "tb_wdma: watchdog expired");
  end

endmodule
