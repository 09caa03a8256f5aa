// Directed top-level testbench of pst_top
module tb_top;
  import pst_tb_pkg::*;

  localparam int POLL_CYCLES = 256;
  localparam int RESET_CYCLES = 5;
  localparam int DRAIN_CYCLES = 200;
  localparam int QUIET_CYCLES = 2000;
  localparam int START_IDLE_CYCLES = 200;

  logic clk = 0;
  logic rst_n = 1;

  pst_tb_config config_h;
  pst_tb_memory memory;
  pst_tb_scoreboard scoreboard;
  string dir;
  string case_name;
  longint unsigned timeout_cycles;
  longint unsigned idle_limit;
  logic [2:0] irq_enable;

  // Era state shared by pusher and collector
  int accepted;
  int popped;
  bit pushing_done;
  string pusher_state = "idle";
  bit reset_done;
  bit era_started;
  bit irq_masked_watch;

  // Assertions stay off until one rising edge in reset has cleared the random start state. The
  // internal reset can start low without an edge, and its flops then clear only on that edge.
  // With clocked_start the clock runs with rst_n high first, and the assertions wait for the
  // release. The configuration is read at time 0, before either block looks at it.
  initial begin
    $assertoff;
    #1;
    if (config_h.clocked_start == 0) rst_n = 0;
    #1 forever #1 clk = ~clk;
  end

  initial begin
    #1;
    if (config_h.clocked_start == 0) begin
      @(posedge clk);
      @(negedge clk);
      $asserton;
    end
  end

  `include "pst_tb_harness.svh"

  tb_cover #(
      .AXI_ID_W(AXI_ID_W)
  ) u_cover (
      .clk             (clk),
      .rst_n           (rst_n),
      .irq             (irq),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .axi_arvalid     (axi_arvalid),
      .axi_arready     (axi_arready),
      .axi_arid        (axi_arid),
      .axi_araddr      (axi_araddr),
      .axi_rvalid      (axi_rvalid),
      .axi_rready      (axi_rready),
      .axi_rid         (axi_rid),
      .axi_rresp       (axi_rresp),
      .axi_rlast       (axi_rlast),
      .axi_awvalid     (axi_awvalid),
      .axi_awready     (axi_awready),
      .axi_awaddr      (axi_awaddr),
      .axi_wvalid      (axi_wvalid),
      .axi_wready      (axi_wready),
      .axi_wdata       (axi_wdata),
      .axi_wstrb       (axi_wstrb),
      .axi_wlast       (axi_wlast),
      .axi_bvalid      (axi_bvalid),
      .axi_bready      (axi_bready),
      .axi_bresp       (axi_bresp),
      .csr_push_take   (u_dut.u_csr.push_take),
      .csr_job_level   (u_dut.u_csr.job_level),
      .csr_done_level  (u_dut.u_csr.done_level),
      .csr_busy        (u_dut.u_csr.busy_q),
      .csr_unit_start  (u_dut.csr_unit_start),
      .peak_wdma_valid (u_dut.peak_wdma_valid),
      .wdma_peak_ready (u_dut.wdma_peak_ready),
      .peak_wdma_record(u_dut.peak_wdma_record),
      .tb_write_error_last(u_memory.write_error_last)
  );

  // Cycle count and watchdog
  always @(posedge clk) begin
    tb_cycle <= tb_cycle + 1;
    if (timeout_cycles != 0 && tb_cycle >= timeout_cycles)
      tb_fail($sformatf("watchdog: %0d cycles elapsed. %s", tb_cycle, pending()));
    if (scoreboard != null && scoreboard.jobs_open() && tb_cycle > scoreboard.last_progress_cycle + idle_limit)
      tb_fail($sformatf("watchdog: no AXI progress for %0d cycles. %s", idle_limit, pending()));
  end

  function automatic string pending();
    return $sformatf(
        "%s. %s. %s. Pusher: %s, %0d pushes accepted, %0d completions popped",
        scoreboard.pending(),
        u_memory.pending(),
        u_apb.pending(),
        pusher_state,
        accepted,
        popped
    );
  endfunction

  function automatic string base_name(string path);
    int last = path.len() - 1;
    while (last > 0 && path[last] == "/") last--;
    for (int i = last; i >= 0; i--) if (path[i] == "/") return path.substr(i + 1, last);
    return path.substr(0, last);
  endfunction

  // Both PRDATA and irq are registered from the setup cycle, so they must agree
  task automatic read_irq_status(output logic [31:0] status);
    int unsigned caller_epoch = u_apb.epoch;
    logic expected;

    u_apb.read(REG_IRQ_STATUS, status);
    if (u_apb.epoch != caller_epoch) return;
    if (status[31:3] != 0)
      tb_fail($sformatf("IRQ_STATUS read %08h, bits 31:3 must be zero", status));
    expected = |(status[2:0] & irq_enable);
    if (config_h.irq_check && irq !== expected)
      tb_fail($sformatf(
              "irq: expected %b from IRQ_STATUS %03b and IRQ_ENABLE %03b, seen %b",
              expected,
              status[2:0],
              irq_enable,
              irq
              ));
  endtask

  // Sticky cause set, then cleared by its own W1C
  task automatic check_sticky_irq(input int cause, input string what);
    int unsigned caller_epoch = u_apb.epoch;
    logic [31:0] status;

    read_irq_status(status);
    if (u_apb.epoch != caller_epoch) return;
    if (!status[cause])
      tb_fail($sformatf("IRQ_STATUS %03b after %s, expected bit %0d set", status[2:0], what, cause
              ));
    u_apb.write(REG_IRQ_STATUS, 32'(1) << cause);
    read_irq_status(status);
    if (u_apb.epoch != caller_epoch) return;
    if (status[cause])
      tb_fail($sformatf(
              "IRQ_STATUS %03b after W1C of bit %0d following %s, expected it clear",
              status[2:0],
              cause,
              what
              ));
  endtask

  // Reset values, field widths, strobes, unmapped and read-only addresses
  task automatic register_check();
    logic [7:0] staging[11] = '{
        REG_REF_BASE_LO,
        REG_REF_BASE_HI,
        REG_SEARCH_BASE_LO,
        REG_SEARCH_BASE_HI,
        REG_OUT_BASE_LO,
        REG_OUT_BASE_HI,
        REG_PITCH,
        REG_LINES,
        REG_SAMPLES,
        REG_THRESHOLD,
        REG_TAG
    };
    logic [31:0] staging_mask[11] = '{
        32'hFFFF_FFFF,
        32'h0000_00FF,
        32'hFFFF_FFFF,
        32'h0000_00FF,
        32'hFFFF_FFFF,
        32'h0000_00FF,
        32'hFFFF_FFFF,
        32'h0000_00FF,
        32'h0000_0FFF,
        32'h0000_FFFF,
        32'h0000_00FF
    };
    logic [7:0] unmapped[6] = '{8'h08, 8'h0C, 8'h3C, 8'h5C, 8'h80, 8'hFC};
    logic [7:0] read_only[5] = '{REG_ID, REG_CONFIG, REG_LEVELS, REG_STATUS, REG_RECORDS};

    // Reset values
    u_apb.read_expect(REG_ID, ID_VALUE, "ID");
    u_apb.read_expect(REG_CONFIG, CONFIG_VALUE, "CONFIG");
    foreach (staging[i])
      u_apb.read_expect(staging[i], '0, $sformatf("staging register %02h at reset", staging[i]));
    u_apb.read_expect(REG_LEVELS, '0, "LEVELS at reset");
    u_apb.read_expect(REG_STATUS, '0, "STATUS at reset");
    u_apb.read_expect(REG_RECORDS, '0, "RECORDS at reset");
    u_apb.read_expect(REG_IRQ_STATUS, '0, "IRQ_STATUS at reset");
    u_apb.read_expect(REG_IRQ_ENABLE, '0, "IRQ_ENABLE at reset");
    u_apb.read_expect(REG_COMPLETION, '0, "COMPLETION of an empty queue");

    // Unmapped and read-only addresses ignore writes
    foreach (unmapped[i]) begin
      u_apb.write(unmapped[i], '1);
      u_apb.read_expect(unmapped[i], '0, $sformatf("unmapped %02h", unmapped[i]));
    end
    foreach (read_only[i]) u_apb.write(read_only[i], '1);
    u_apb.write(REG_COMPLETION, '1);
    u_apb.read_expect(REG_ID, ID_VALUE, "ID after a write");
    u_apb.read_expect(REG_CONFIG, CONFIG_VALUE, "CONFIG after a write");
    u_apb.read_expect(REG_LEVELS, '0, "LEVELS after a write");
    u_apb.read_expect(REG_STATUS, '0, "STATUS after a write");
    u_apb.read_expect(REG_RECORDS, '0, "RECORDS after a write");
    u_apb.read_expect(REG_COMPLETION, '0, "COMPLETION after a write");

    // Field widths
    foreach (staging[i]) begin
      u_apb.write(staging[i], '1);
      u_apb.read_expect(staging[i], staging_mask[i], $sformatf(
                        "staging register %02h after writing ones", staging[i]));
    end
    u_apb.write(REG_IRQ_ENABLE, '1);
    u_apb.read_expect(REG_IRQ_ENABLE, 32'h7, "IRQ_ENABLE after writing ones");
    u_apb.write(REG_IRQ_ENABLE, '0);
    u_apb.write(REG_IRQ_STATUS, '1);
    u_apb.read_expect(REG_IRQ_STATUS, '0, "IRQ_STATUS after W1C of ones");

    // Byte strobes
    u_apb.write(REG_PITCH, '0);
    u_apb.write(REG_PITCH, 32'h1122_3344, 4'b0101);
    u_apb.read_expect(REG_PITCH, 32'h0022_0044, "PITCH after a write with PSTRB 0101");
    u_apb.write(REG_PITCH, 32'hAABB_CCDD, 4'b1010);
    u_apb.read_expect(REG_PITCH, 32'hAA22_CC44, "PITCH after a write with PSTRB 1010");

    // Back to the reset state the driver assumes
    foreach (staging[i]) u_apb.write(staging[i], '0);

    irq_enable = config_h.irq_check ? 3'b111 : 3'b001;
    u_apb.write(REG_IRQ_ENABLE, 32'(irq_enable));
    u_apb.read_expect(REG_IRQ_ENABLE, 32'(irq_enable), "IRQ_ENABLE");
  endtask

  // Reset changes on the falling clock edge. The scoreboard forgets the jobs only after the memory
  // has stopped taking handshakes.
  task automatic pulse_reset(input int cycles);
    @(negedge clk);
    rst_n = 0;
    @(posedge clk);
    scoreboard.reset_applied();
    repeat (cycles - 1) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
  endtask

  // The first access after the release starts in the cycle after rst_n rises
  task automatic apply_reset(input int cycles);
    pulse_reset(cycles);
    if (config_h.reset_write_first) begin
      u_apb.write_after_reset(REG_TAG, 32'h0000_00A5);
      u_apb.read_expect(REG_TAG, 32'h0000_00A5, "TAG written by the first access after reset");
      u_apb.write(REG_TAG, '0);
    end else begin
      u_apb.read_id_after_reset();
    end
  endtask

  // Every byte strobe on every read-write register while jobs run and wait in the queue, then the
  // unmapped and read-only addresses. The staging values change under the queued jobs, which keep
  // their own copies.
  task automatic staging_sweep();
    logic [7:0] writable[12] = '{
        REG_REF_BASE_LO,
        REG_REF_BASE_HI,
        REG_SEARCH_BASE_LO,
        REG_SEARCH_BASE_HI,
        REG_OUT_BASE_LO,
        REG_OUT_BASE_HI,
        REG_PITCH,
        REG_LINES,
        REG_SAMPLES,
        REG_THRESHOLD,
        REG_TAG,
        REG_IRQ_ENABLE
    };
    logic [31:0] widths[12] = '{
        32'hFFFF_FFFF,
        32'h0000_00FF,
        32'hFFFF_FFFF,
        32'h0000_00FF,
        32'hFFFF_FFFF,
        32'h0000_00FF,
        32'hFFFF_FFFF,
        32'h0000_00FF,
        32'h0000_0FFF,
        32'h0000_FFFF,
        32'h0000_00FF,
        32'h0000_0007
    };
    logic [7:0] read_only[6] = '{REG_ID, REG_CONFIG, REG_COMPLETION, REG_LEVELS, REG_STATUS,
                                 REG_RECORDS};
    int unsigned caller_epoch = u_apb.epoch;
    logic [31:0] value;
    logic [31:0] data;
    logic [31:0] bytes;
    logic [31:0] levels;
    logic [2:0] enable_saved = irq_enable;

    u_apb.read(REG_LEVELS, levels);
    tb_info($sformatf("staging sweep with LEVELS %08h", levels));
    foreach (writable[r]) begin
      if (writable[r] == REG_IRQ_ENABLE) value = 32'(irq_enable);
      else value = u_apb.staged[writable[r]];
      for (int strobe = 0; strobe < 16; strobe++) begin
        data = $urandom;
        for (int b = 0; b < 4; b++) bytes[8*b+:8] = {8{strobe[b]}};
        value = (value & ~bytes | data & bytes) & widths[r];

        // The collector's irq check takes the new enables from the first access after the write
        u_apb.write(writable[r], data, 4'(strobe));
        if (writable[r] == REG_IRQ_ENABLE) irq_enable = value[2:0];
        u_apb.read_expect(writable[r], value, $sformatf(
                          "register %02h after writing %08h with PSTRB %04b during a job",
                          writable[r], data, 4'(strobe)));
        if (u_apb.epoch != caller_epoch) return;
      end
      if (writable[r] != REG_IRQ_ENABLE) u_apb.staged[writable[r]] = value;
    end
    u_apb.write(REG_IRQ_ENABLE, 32'(enable_saved));
    irq_enable = enable_saved;

    for (int address = 0; address < 256; address += 4) begin
      if (mapped(8'(address))) continue;
      u_apb.read_expect(8'(address), '0, $sformatf("unmapped %02h during a job", address));
    end
    u_apb.read_expect(REG_ID, ID_VALUE, "ID during a job");
    u_apb.read_expect(REG_CONFIG, CONFIG_VALUE, "CONFIG during a job");
    u_apb.read_expect(REG_PUSH, '0, "PUSH during a job");
    u_apb.read_expect(REG_LEVELS, levels, "LEVELS after the staging sweep", 32'h0000_000F);

    // Read-only and unmapped writes during the job, including COMPLETION, which must not pop
    u_apb.read(REG_LEVELS, levels);
    foreach (read_only[i]) u_apb.write(read_only[i], '1);
    for (int address = 0; address < 256; address += 4) if (!mapped(8'(address))) u_apb.write(8'(address), '1);
    u_apb.read_expect(REG_LEVELS, levels, "LEVELS after writes to read-only and unmapped addresses during a job");
    u_apb.read_expect(REG_ID, ID_VALUE, "ID after writes during a job");
    u_apb.read_expect(REG_CONFIG, CONFIG_VALUE, "CONFIG after writes during a job");
  endtask

  task automatic wait_for_queue_space(input int unsigned era_epoch);
    logic [31:0] levels;
    if (accepted - popped < QUEUE_DEPTH) return;
    forever begin
      u_apb.read(REG_LEVELS, levels);
      if (u_apb.epoch != era_epoch || levels[3:0] < QUEUE_DEPTH) return;
      repeat (POLL_CYCLES / 4) @(posedge clk);
    end
  endtask

  task automatic pusher(input int phase, input int unsigned era_epoch);
    pst_tb_job job;
    bit refused;
    bit ok;
    bit swept;

    foreach (scoreboard.jobs[i]) begin
      job = scoreboard.jobs[i];
      if (job.phase != phase) continue;
      if (u_apb.epoch != era_epoch) break;

      pusher_state = $sformatf("waiting for queue space for job %0d", job.number);
      if (job.status != STATUS_REFUSED) wait_for_queue_space(era_epoch);
      if (job.status == STATUS_REFUSED && config_h.staging_sweep && !swept) begin
        pusher_state = $sformatf("sweeping the staging registers before job %0d", job.number);
        staging_sweep();
        swept = 1;
        if (u_apb.epoch != era_epoch) break;
      end
      pusher_state = $sformatf("pushing job %0d", job.number);
      era_started  = 1;
      u_apb.push_job(job, refused, ok);
      if (!ok) break;

      if (job.status == STATUS_REFUSED) begin
        if (!refused)
          tb_fail($sformatf("%s: push accepted, expected it refused with PSLVERR", job.name()));
        if (config_h.irq_check)
          check_sticky_irq(IRQ_REFUSED, $sformatf("the refused push of job %0d", job.number));
      end else begin
        if (refused)
          tb_fail($sformatf("%s: push refused with PSLVERR, expected it accepted", job.name()));
        scoreboard.job_pushed(job);
        accepted++;
      end
    end
    pusher_state = "done";
    pushing_done = 1;
  endtask

  // Pop what LEVELS reports, then check STATUS and RECORDS while the block is idle
  task automatic collect(input int unsigned era_epoch, input longint unsigned seen_cycle);
    logic [31:0] levels;
    logic [31:0] entry;
    logic [31:0] status;
    logic [31:0] status_after;
    logic [31:0] records;
    logic [31:0] irq_status;
    pst_tb_job job;
    pst_tb_job next;

    u_apb.read(REG_LEVELS, levels);
    if (u_apb.epoch != era_epoch) return;
    if (levels[3:0] > QUEUE_DEPTH || levels[11:8] > QUEUE_DEPTH || levels[7:4] != 0 || levels[31:12] != 0)
      tb_fail($sformatf("LEVELS read %08h, levels must be 0 to 8 and other bits zero", levels));
    if (levels[11:8] == 0) return;

    if (config_h.irq_check) begin
      u_apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_COMPLETION);
      read_irq_status(irq_status);
      if (u_apb.epoch != era_epoch) return;
      if (!irq_status[IRQ_COMPLETION])
        tb_fail($sformatf(
                "IRQ_STATUS %03b with %0d completions queued, expected bit 0 set",
                irq_status[2:0],
                levels[11:8]
                ));
    end

    repeat (levels[11:8]) begin
      u_apb.pop_completion(entry);
      if (u_apb.epoch != era_epoch) return;
      job = scoreboard.completion(entry, seen_cycle);
      popped++;
      if (config_h.irq_check && entry[9:8] != STATUS_DONE)
        check_sticky_irq(IRQ_ABORTED, $sformatf("the aborted job %0d", job.number));
    end

    u_apb.read(REG_STATUS, status);
    u_apb.read(REG_RECORDS, records);
    u_apb.read(REG_STATUS, status_after);
    u_apb.read(REG_LEVELS, levels);
    if (u_apb.epoch != era_epoch) return;
    if (levels[11:8] != 0) return;

    if (status[31:16] != 0 || status[7:2] != 0 || status[1] && !status[0])
      tb_fail($sformatf("STATUS read %08h, aborting without busy or stray bits", status));
    next = scoreboard.running_job();
    if (status[0] && next != null) begin
      if (status[15:8] != next.tag)
        tb_fail($sformatf("STATUS active tag %02h while %s runs", status[15:8], next.name()));
      if (status[1] && next.status == STATUS_DONE)
        tb_fail($sformatf(
                "STATUS aborting while %s runs, expected to finish with status 0", next.name()));

      // A running job counts only its own records, and only those answered OKAY so far
      if (status_after[0] && status_after[15:8] == next.tag && records > 32'(next.okay_records))
        tb_fail($sformatf(
                "RECORDS %0d while %s runs, above the %0d records answered OKAY so far",
                records,
                next.name(),
                next.okay_records
                ));
    end
    if (!status[0] && !status_after[0]) begin
      if (status_after[15:8] != job.tag)
        tb_fail($sformatf(
                "STATUS active tag %02h after %s, expected its tag", status_after[15:8], job.name()
                ));
      if (records != 32'(job.okay_records))
        tb_fail($sformatf(
                "RECORDS after %s: expected %0d records answered OKAY, seen %0d",
                job.name(),
                job.okay_records,
                records
                ));
    end
  endtask

  // Let the completion queue fill, check that the sequencer stalls, then pop one entry at a time
  task automatic hold_completions(input int unsigned era_epoch);
    logic [31:0] levels;
    logic [31:0] entry;
    logic [31:0] status;
    logic [31:0] irq_status;
    int target;
    int queued;
    int reads_before;
    int writes_before;
    longint unsigned seen_cycle;

    while (!pushing_done && u_apb.epoch == era_epoch) @(posedge clk);
    target = accepted < QUEUE_DEPTH ? accepted : QUEUE_DEPTH;
    queued = accepted - target;
    forever begin
      u_apb.read(REG_LEVELS, levels);
      if (u_apb.epoch != era_epoch) return;
      if (int'(levels[11:8]) > target)
        tb_fail($sformatf("LEVELS %08h shows more than %0d completions", levels, target));
      if (int'(levels[11:8]) == target) break;
      repeat (POLL_CYCLES) @(posedge clk);
    end
    seen_cycle = tb_cycle;

    // Stalled with a full completion queue
    if (int'(levels[3:0]) != queued)
      tb_fail($sformatf(
              "LEVELS %08h with the completion queue full, expected %0d jobs queued", levels, queued
              ));
    u_apb.read_expect(REG_STATUS, '0, "STATUS busy with the completion queue full", 32'h1);
    reads_before  = u_memory.reads_accepted;
    writes_before = u_memory.writes_accepted;
    repeat (QUIET_CYCLES) begin
      @(posedge clk);
      if (axi_arvalid || axi_awvalid)
        tb_fail("AXI address valid while the completion queue is full and no job may run");
    end
    if (u_memory.reads_accepted != reads_before || u_memory.writes_accepted != writes_before)
      tb_fail("AXI transfer started while the completion queue is full");
    u_apb.read_expect(REG_STATUS, '0, "STATUS busy with the completion queue full", 32'h1);
    u_apb.read_expect(REG_LEVELS, levels, "LEVELS with the completion queue full");
    if (config_h.irq_check) begin
      read_irq_status(irq_status);
      if (!irq_status[IRQ_COMPLETION])
        tb_fail("IRQ_STATUS completion pending clear with a full completion queue");
    end

    repeat (target) begin
      u_apb.pop_completion(entry);
      if (u_apb.epoch != era_epoch) return;
      void'(scoreboard.completion(entry, seen_cycle));
      popped++;
      if (config_h.irq_check && entry[9:8] != STATUS_DONE)
        check_sticky_irq(IRQ_ABORTED, "an aborted job");
    end
  endtask

  // Back-to-back pops, so that some completions are posted in the cycle of a pop. The pusher gets
  // the bus every other access while it still has jobs.
  task automatic collect_spam(input int unsigned era_epoch);
    logic [31:0] entry;

    while (u_apb.epoch == era_epoch && !(pushing_done && popped == accepted)) begin
      u_apb.pop_completion(entry);
      if (u_apb.epoch != era_epoch) return;
      if (entry[31]) begin
        void'(scoreboard.completion(entry, tb_cycle));
        popped++;
      end else if (entry != 0) begin
        tb_fail($sformatf("COMPLETION read %08h without the valid bit, expected zero", entry));
      end
      if (!pushing_done) repeat (2) @(posedge clk);
    end
  endtask

  task automatic collector(input int unsigned era_epoch);
    int waited;
    longint unsigned seen_cycle;

    if (config_h.pop_spam) begin
      collect_spam(era_epoch);
      return;
    end
    if (config_h.status_poll) begin
      collect_status_poll(era_epoch);
      return;
    end
    if (config_h.w1c_spam) begin
      collect_w1c_spam(era_epoch);
      return;
    end

    if (config_h.pop_at_end) hold_completions(era_epoch);
    forever begin
      if (u_apb.epoch != era_epoch || pushing_done && popped == accepted) return;
      waited = 0;
      while (!irq && waited < POLL_CYCLES && u_apb.epoch == era_epoch) begin
        @(posedge clk);
        waited++;
      end
      seen_cycle = tb_cycle;
      collect(era_epoch, seen_cycle);

      // irq follows IRQ_STATUS with a two-cycle lag
      repeat (3) @(posedge clk);
    end
  endtask

  task automatic run_era(input int phase);
    int unsigned era_epoch = u_apb.epoch;

    accepted = 0;
    popped = 0;
    pushing_done = 0;
    fork
      pusher(phase, era_epoch);
      collector(era_epoch);
    join
  endtask

  task automatic push_expect(input pst_tb_job job, input logic [3:0] strobe = 4'hF);
    bit refused;
    bit ok;

    u_apb.push_job(job, refused, ok, strobe);
    if (!ok) tb_fail($sformatf("%s: push cut short by a reset", job.name()));
    if (refused != (job.status == STATUS_REFUSED))
      tb_fail($sformatf(
              "%s: push %s, expected it %s",
              job.name(),
              refused ? "refused with PSLVERR" : "accepted",
              job.status == STATUS_REFUSED ? "refused" : "accepted"
              ));
    if (!refused) begin
      scoreboard.job_pushed(job);
      accepted++;
    end
  endtask

  task automatic wait_for_levels(input logic [31:0] expected, input string what);
    logic [31:0] levels;
    forever begin
      u_apb.read(REG_LEVELS, levels);
      if (levels == expected) return;
      repeat (POLL_CYCLES) @(posedge clk);
    end
  endtask

  // The head job of a full queue starts one cycle after a pop frees the completion queue, so its
  // start pulse falls in the setup cycle of the next access. A push there still sees 8 jobs.
  task automatic run_push_at_start();
    int unsigned era_epoch = u_apb.epoch;
    logic [31:0] entry;
    bit refused;
    bit ok;

    if (scoreboard.jobs.size() != 2 * QUEUE_DEPTH + 2 ||
        scoreboard.jobs[2*QUEUE_DEPTH].status != STATUS_REFUSED ||
        scoreboard.jobs[2*QUEUE_DEPTH+1].status == STATUS_REFUSED)
      tb_fail("push_at_start: the case must list 16 jobs, then a refused push and its retry");
    accepted = 0;
    popped = 0;
    pushing_done = 0;
    era_started = 1;

    pusher_state = "filling the completion queue";
    for (int i = 0; i < QUEUE_DEPTH; i++) push_expect(scoreboard.jobs[i]);
    wait_for_levels(32'h0000_0800, "LEVELS with 8 completions");
    pusher_state = "filling the job queue";
    for (int i = QUEUE_DEPTH; i < 2 * QUEUE_DEPTH; i++) push_expect(scoreboard.jobs[i]);
    u_apb.read_expect(REG_LEVELS, 32'h0000_0808, "LEVELS with both queues full");
    u_apb.read_expect(REG_STATUS, '0, "STATUS busy with both queues full", 32'h1);

    pusher_state = "pushing in the start cycle";
    u_apb.stage_job(scoreboard.jobs[2*QUEUE_DEPTH], ok);
    u_apb.pop_completion(entry);
    void'(scoreboard.completion(entry, tb_cycle));
    popped++;
    u_apb.push(refused, ok);
    if (!refused)
      tb_fail("push in the cycle the head job leaves a full queue: accepted, expected refused");
    if (config_h.irq_check) check_sticky_irq(IRQ_REFUSED, "the push in the start cycle");
    u_apb.read_expect(REG_LEVELS, 32'h0000_0707, "LEVELS after the refused push");
    push_expect(scoreboard.jobs[2*QUEUE_DEPTH+1]);
    pusher_state = "done";
    pushing_done = 1;
    collector(era_epoch);
  endtask

  // As above with room in the job queue: the push set up in the start cycle of the head job must be
  // accepted, and the queue keeps its level because one job leaves and one enters
  task automatic run_push_at_start_room();
    int unsigned era_epoch = u_apb.epoch;
    int queued = scoreboard.jobs.size() - QUEUE_DEPTH - 1;
    logic [31:0] entry;
    bit refused;
    bit ok;

    if (queued < 1 || queued >= QUEUE_DEPTH)
      tb_fail("push_at_start_room: the case must list 8 jobs, 1 to 7 queued behind them and one more");
    foreach (scoreboard.jobs[i])
      if (scoreboard.jobs[i].status != STATUS_DONE)
        tb_fail("push_at_start_room: every job must be expected to complete with status 0");
    accepted = 0;
    popped = 0;
    pushing_done = 0;
    era_started = 1;

    pusher_state = "filling the completion queue";
    for (int i = 0; i < QUEUE_DEPTH; i++) push_expect(scoreboard.jobs[i]);
    wait_for_levels(32'h0000_0800, "LEVELS with 8 completions");
    pusher_state = "queueing jobs behind the full completion queue";
    for (int i = QUEUE_DEPTH; i < QUEUE_DEPTH + queued; i++) push_expect(scoreboard.jobs[i]);
    u_apb.read_expect(REG_LEVELS, 32'h0000_0800 | 32'(queued), "LEVELS with the completion queue full");
    u_apb.read_expect(REG_STATUS, '0, "STATUS busy with the completion queue full", 32'h1);

    pusher_state = "pushing in the start cycle";
    u_apb.stage_job(scoreboard.jobs[QUEUE_DEPTH+queued], ok);
    u_apb.pop_completion(entry);
    void'(scoreboard.completion(entry, tb_cycle));
    popped++;
    u_apb.push(refused, ok);
    if (refused)
      tb_fail("push in the start cycle of the head job with room in the queue: refused, expected accepted");
    scoreboard.job_pushed(scoreboard.jobs[QUEUE_DEPTH+queued]);
    accepted++;
    u_apb.read_expect(REG_LEVELS, 32'h0000_0700 | 32'(queued), "LEVELS after the push in the start cycle");
    u_apb.read_expect(REG_STATUS, {16'h0, scoreboard.jobs[QUEUE_DEPTH].tag, 8'h01},
                      "STATUS with the head job started", 32'h0000_FF01);
    pusher_state = "done";
    pushing_done = 1;
    collector(era_epoch);
  endtask

  // Address rules the port checker leaves out: AWVALID drops for a cycle after each handshake, and
  // after an error response no address is offered for the first time more than two cycles later
  // until the next job starts. They apply from the first reset on.
  localparam int ABORT_OFFER_CYCLES = 2;
  logic ar_offered_q;
  logic aw_offered_q;
  logic aw_handshake_q;
  bit error_open;
  bit address_rules_on = 0;
  longint unsigned error_response_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_offered_q   <= 0;
      aw_offered_q   <= 0;
      aw_handshake_q <= 0;
      error_open = 0;
      address_rules_on = 1;
    end else if (address_rules_on) begin
      if (aw_handshake_q && axi_awvalid)
        tb_fail($sformatf("AWVALID high at %h in the cycle after a handshake", axi_awaddr));
      if (error_open && tb_cycle > error_response_cycle + ABORT_OFFER_CYCLES) begin
        if (axi_arvalid && !ar_offered_q)
          tb_fail($sformatf(
                  "AR at %h first offered %0d cycles after the error response of cycle %0d",
                  axi_araddr,
                  tb_cycle - error_response_cycle,
                  error_response_cycle
                  ));
        if (axi_awvalid && !aw_offered_q)
          tb_fail($sformatf(
                  "AW at %h first offered %0d cycles after the error response of cycle %0d",
                  axi_awaddr,
                  tb_cycle - error_response_cycle,
                  error_response_cycle
                  ));
      end
      if (u_dut.csr_unit_start) error_open = 0;
      if (!error_open && (axi_rvalid && axi_rready && axi_rresp != 2'b00 ||
                          axi_bvalid && axi_bready && axi_bresp != 2'b00)) begin
        error_open = 1;
        error_response_cycle = tb_cycle;
      end
      ar_offered_q   <= axi_arvalid && !axi_arready;
      aw_offered_q   <= axi_awvalid && !axi_awready;
      aw_handshake_q <= axi_awvalid && axi_awready;
    end
  end

  // STATUS read back to back, with LEVELS and the completions every eighth read. The read returns
  // the state of its setup cycle, one before the access edge. Aborting must be set from two cycles
  // after the error response at the latest, and never before it.
  task automatic collect_status_poll(input int unsigned era_epoch);
    logic [31:0] status;
    logic [31:0] levels;
    logic [31:0] entry;
    longint unsigned setup_cycle;
    int reads = 0;

    while (u_apb.epoch == era_epoch && !(pushing_done && popped == accepted)) begin
      u_apb.read(REG_STATUS, status);
      if (u_apb.epoch != era_epoch) return;
      setup_cycle = tb_cycle - 1;
      if (status[31:16] != 0 || status[7:2] != 0 || status[1] && !status[0])
        tb_fail($sformatf("STATUS read %08h, aborting without busy or stray bits", status));
      if (status[1] && !(error_open && setup_cycle > error_response_cycle))
        tb_fail($sformatf("STATUS aborting in cycle %0d with no error response before it",
                          setup_cycle));
      if (status[0] && !status[1] && error_open && setup_cycle >= error_response_cycle + 2)
        tb_fail($sformatf(
                "STATUS busy but not aborting in cycle %0d, after the error response of cycle %0d",
                setup_cycle,
                error_response_cycle
                ));

      reads++;
      if (reads % 8 == 0) begin
        u_apb.read(REG_LEVELS, levels);
        if (u_apb.epoch != era_epoch) return;
        repeat (levels[11:8]) begin
          u_apb.pop_completion(entry);
          if (u_apb.epoch != era_epoch) return;
          void'(scoreboard.completion(entry, tb_cycle));
          popped++;
        end
      end
      if (!pushing_done) repeat (2) @(posedge clk);
    end
  endtask

  // Pops that meet a completion on one clock edge with entries in the queue, seen on the CSR's
  // completion level: a pop alone lowers it, and with the post it stays
  int pop_post_collisions;
  logic pop_setup_q;
  logic [3:0] done_level_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_setup_q <= 0;
    end else begin
      if (pop_setup_q && u_dut.u_csr.done_level == done_level_q) pop_post_collisions++;
      pop_setup_q <= apb_psel && !apb_penable && !apb_pwrite && apb_paddr[7:2] == REG_COMPLETION[7:2]
          && u_dut.u_csr.done_level != 0;
      done_level_q <= u_dut.u_csr.done_level;
    end
  end

  // Start an access whose setup cycle is the given one, as labelled by the APB driver
  task automatic wait_for_setup(input longint unsigned setup, output bit late);
    @(negedge clk);
    late = tb_cycle + 2 > setup;
    while (tb_cycle + 2 < setup) @(negedge clk);
  endtask

  // Pops placed on the clock edge that posts a completion, with 7 down to 1 entries queued. This
  // run pushes the jobs itself, so that nothing else holds the bus, and the last write response of
  // each job waits until a chosen cycle. Two rounds poll LEVELS on odd and even cycles after it to
  // find when the completion shows. The completions then pile up to 7 without pops, and each later
  // round pops the head one cycle before the completion shows, so that the pop and the post share
  // their edge. LEVELS must keep its completion count, and one more pop walks it down by one.
  task automatic run_pop_post_sweep();
    logic [31:0] levels;
    logic [31:0] entry;
    longint unsigned release_cycle;
    longint unsigned visible = 0;
    int jobs = scoreboard.jobs.size();
    int next_push = 0;
    int level_before;
    int rounds = 0;
    int pop_rounds = 0;
    int pop_levels = 0;
    bit late;

    if (jobs < 2 + 5 + 7)
      tb_fail("pop_post_sweep: the case needs 14 jobs, two to find the timing, five to fill and seven pops");
    foreach (scoreboard.jobs[i])
      if (scoreboard.jobs[i].status != STATUS_DONE)
        tb_fail("pop_post_sweep: every job must be expected to complete with status 0");
    accepted = 0;
    popped = 0;
    pushing_done = 0;
    era_started = 1;
    u_memory.final_hold = 1;

    pusher_state = "pushing the first nine jobs";
    while (next_push < jobs && next_push < QUEUE_DEPTH + 1) push_expect(scoreboard.jobs[next_push++]);

    while (u_memory.final_responses < jobs) begin
      pusher_state = $sformatf("round %0d", rounds);
      wait (u_memory.final_waiting);
      u_apb.read(REG_LEVELS, levels);
      level_before = int'(levels[11:8]);
      release_cycle = tb_cycle + 6;
      u_memory.final_release = release_cycle;

      if (rounds < 2 || level_before < QUEUE_DEPTH - 1 && pop_rounds == 0 || level_before == 0) begin
        // Poll from the release, on odd cycles in the first round and even ones after
        wait_for_setup(release_cycle + 1 + longint'(rounds % 2), late);
        forever begin
          u_apb.read(REG_LEVELS, levels);
          if (int'(levels[11:8]) == level_before + 1) break;
          if (u_apb.setup_cycle > release_cycle + 200)
            tb_fail("pop_post_sweep: no completion within 200 cycles of the last write response");
        end
        if (rounds < 2 && (visible == 0 || u_apb.setup_cycle - release_cycle < visible))
          visible = u_apb.setup_cycle - release_cycle;
        tb_info($sformatf("pop_post_sweep: completion shows in LEVELS %0d cycles after the release",
                          u_apb.setup_cycle - release_cycle));
      end else begin
        wait_for_setup(release_cycle + visible - 1, late);
        if (late) tb_fail("pop_post_sweep: the pop could not be placed in time");
        u_apb.pop_completion(entry);
        if (u_apb.setup_cycle != release_cycle + visible - 1)
          tb_fail($sformatf("pop_post_sweep: pop set up in cycle %0d, planned %0d",
                            u_apb.setup_cycle, release_cycle + visible - 1));
        void'(scoreboard.completion(entry, tb_cycle));
        popped++;
        u_apb.read_expect(REG_LEVELS, 32'(level_before) << 8, $sformatf(
                          "LEVELS after a pop on the edge of a completion, with %0d queued before",
                          level_before), 32'h0000_0F00);
        pop_rounds++;
        pop_levels |= 1 << level_before;

        // One more pop walks the count down for the next round
        u_apb.pop_completion(entry);
        void'(scoreboard.completion(entry, tb_cycle));
        popped++;
      end
      rounds++;
      if (next_push < jobs) push_expect(scoreboard.jobs[next_push++]);
    end
    u_memory.final_hold = 0;
    pusher_state = "done";
    pushing_done = 1;

    // The rest in order
    while (popped < accepted) begin
      u_apb.read(REG_LEVELS, levels);
      repeat (levels[11:8]) begin
        u_apb.pop_completion(entry);
        void'(scoreboard.completion(entry, tb_cycle));
        popped++;
      end
      repeat (16) @(posedge clk);
    end
    tb_info($sformatf("pop_post_sweep: %0d pops placed on a post (queued counts %b), %0d met one",
                      pop_rounds, 8'(pop_levels), pop_post_collisions));
    if (pop_levels != 8'hFE)
      tb_fail($sformatf("pop_post_sweep: pops met posts with %b queued, expected every count from 1 to 7",
                        8'(pop_levels)));
    if (pop_post_collisions != pop_rounds)
      tb_fail($sformatf("pop_post_sweep: %0d of %0d pops met a completion on their edge",
                        pop_post_collisions, pop_rounds));
  endtask

  // irq rises counted for the W1C run
  int irq_rises;
  logic irq_seen_q;

  always @(negedge clk) begin
    if (irq === 1'b1 && !irq_seen_q) irq_rises++;
    irq_seen_q <= irq === 1'b1;
  end

  // W1C of job_aborted written back to back with only that cause enabled, so that an abort may
  // land on a clear. The new event must win, so every aborted job shows on irq.
  task automatic collect_w1c_spam(input int unsigned era_epoch);
    logic [31:0] levels;
    logic [31:0] entry;
    int writes = 0;
    int aborted = 0;

    irq_enable = 3'b010;
    u_apb.write(REG_IRQ_ENABLE, 32'(irq_enable));
    irq_rises = 0;
    while (u_apb.epoch == era_epoch && !(pushing_done && popped == accepted)) begin
      u_apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_ABORTED);
      if (u_apb.epoch != era_epoch) return;
      writes++;
      if (writes % 8 == 0) begin
        u_apb.read(REG_LEVELS, levels);
        if (u_apb.epoch != era_epoch) return;
        repeat (levels[11:8]) begin
          u_apb.pop_completion(entry);
          if (u_apb.epoch != era_epoch) return;
          void'(scoreboard.completion(entry, tb_cycle));
          popped++;
          if (entry[9:8] != STATUS_DONE) aborted++;
          if (irq_rises < aborted)
            tb_fail($sformatf(
                    "irq rose %0d times for %0d aborted jobs with only job_aborted enabled",
                    irq_rises,
                    aborted
                    ));
        end
      end
      if (!pushing_done) repeat (2) @(posedge clk);
    end
    if (irq_rises != aborted)
      tb_fail($sformatf("irq rose %0d times for %0d aborted jobs", irq_rises, aborted));
  endtask

  // Masked causes never raise irq
  always @(negedge clk)
    if (irq_masked_watch && irq !== 1'b0)
      tb_fail($sformatf("irq %b while IRQ_ENABLE is zero", irq));

  task automatic irq_expect(input logic expected, input string what);
    if (irq !== expected) tb_fail($sformatf("irq %b %s, expected %b", irq, what, expected));
  endtask

  task automatic irq_status_expect(input logic [2:0] expected, input string what);
    logic [31:0] status;
    read_irq_status(status);
    if (status !== 32'(expected))
      tb_fail($sformatf("IRQ_STATUS %08h %s, expected %08h", status, what, 32'(expected)));
  endtask

  // irq keeps the old causes and enables in the access cycle and follows the write one cycle later
  task automatic write_irq_checked(input logic [7:0] address, input logic [31:0] data,
                                   input logic [3:0] strobe, input logic [2:0] status_before,
                                   input logic [2:0] status_after, input string what);
    logic [2:0] enable_before = irq_enable;

    if (address == REG_IRQ_ENABLE && strobe[0]) irq_enable = data[2:0];
    u_apb.write(address, data, strobe);
    irq_expect(|(status_before & enable_before), {"in the access cycle of ", what});
    @(negedge clk);
    irq_expect(|(status_after & irq_enable), {"in the cycle after ", what});
    irq_status_expect(status_after, {"after ", what});
    u_apb.read_expect(REG_IRQ_ENABLE, 32'(irq_enable), {"IRQ_ENABLE after ", what});
  endtask

  task automatic check_staging(input string what);
    for (int offset = REG_REF_BASE_LO; offset <= REG_TAG; offset += 4)
      u_apb.read_expect(8'(offset), u_apb.staged[offset], $sformatf(
                        "staging register %02h %s", offset, what));
  endtask

  function automatic bit mapped(input logic [7:0] address);
    return address <= REG_CONFIG || address >= REG_REF_BASE_LO && address <= REG_TAG ||
        address >= REG_PUSH && address <= REG_IRQ_ENABLE;
  endfunction

  // Causes, enables, strobes and clears of the interrupt, with the block idle so that nothing but
  // the accesses changes IRQ_STATUS
  task automatic run_irq_sweep();
    logic [7:0] read_only[6] = '{REG_ID, REG_CONFIG, REG_LEVELS, REG_STATUS, REG_RECORDS,
                                 REG_COMPLETION};
    logic [2:0] status = 3'b000;
    logic [31:0] levels;
    logic [31:0] state;
    logic [31:0] records;
    logic [31:0] entry;
    bit refused;
    bit ok;

    accepted = 0;
    popped = 0;
    pushing_done = 0;
    era_started = 1;
    write_irq_checked(REG_IRQ_ENABLE, '0, 4'hF, status, status, "IRQ_ENABLE of zero");
    irq_masked_watch = 1;

    // Jobs, each push with other strobes
    pusher_state = "pushing";
    foreach (scoreboard.jobs[i]) begin
      push_expect(scoreboard.jobs[i], 4'(i));
      if (scoreboard.jobs[i].status == STATUS_REFUSED) status[IRQ_REFUSED] = 1;
      else if (scoreboard.jobs[i].status != STATUS_DONE) status[IRQ_ABORTED] = 1;
      check_staging("after a push");
    end
    pusher_state = "done";
    pushing_done = 1;
    if (accepted == 0 || accepted > QUEUE_DEPTH || !status[IRQ_REFUSED] || !status[IRQ_ABORTED])
      tb_fail("irq_sweep: the case must have 1 to 8 jobs that run, one aborted, and a refused push");
    wait_for_levels(32'(accepted) << 8, "LEVELS with every job completed");
    status[IRQ_COMPLETION] = 1;
    irq_status_expect(status, "with every job completed");
    u_apb.read(REG_LEVELS, levels);
    u_apb.read(REG_STATUS, state);
    u_apb.read(REG_RECORDS, records);

    // Writes to read-only and unmapped addresses change nothing
    foreach (read_only[i]) begin
      u_apb.write(read_only[i], '1);
      u_apb.write(read_only[i], '0);
    end
    u_apb.read_expect(REG_PUSH, '0, "PUSH");
    for (int address = 0; address < 256; address += 4) begin
      if (mapped(8'(address))) continue;
      u_apb.write(8'(address), '1);
      u_apb.read_expect(8'(address), '0, $sformatf("unmapped %02h", address));
    end
    u_apb.read_expect(REG_LEVELS, levels, "LEVELS after writes to read-only and unmapped addresses");
    u_apb.read_expect(REG_STATUS, state, "STATUS after writes to read-only and unmapped addresses");
    u_apb.read_expect(REG_RECORDS, records, "RECORDS after writes to read-only and unmapped addresses");
    u_apb.read_expect(REG_ID, ID_VALUE, "ID after writes");
    u_apb.read_expect(REG_CONFIG, CONFIG_VALUE, "CONFIG after writes");
    check_staging("after writes to read-only and unmapped addresses");
    irq_status_expect(status, "after writes to read-only and unmapped addresses");
    irq_masked_watch = 0;

    // Each enable alone and together
    for (int enable = 1; enable < 8; enable++)
      write_irq_checked(REG_IRQ_ENABLE, 32'(enable), 4'hF, status, status, $sformatf(
                        "IRQ_ENABLE %03b", enable));
    write_irq_checked(REG_IRQ_ENABLE, '0, 4'h0, status, status, "IRQ_ENABLE of zero with PSTRB 0");

    // Clears that must not clear
    write_irq_checked(REG_IRQ_STATUS, 32'h7, 4'b1110, status, status, "W1C of ones with PSTRB[0] low");
    write_irq_checked(REG_IRQ_STATUS, 32'h1, 4'hF, status, status, "W1C of the completion bit");
    write_irq_checked(REG_IRQ_STATUS, 32'h0, 4'hF, status, status, "IRQ_STATUS write of zero");

    // Each sticky cause with only its own enable, cleared by its own bit
    for (int cause = IRQ_ABORTED; cause <= IRQ_REFUSED; cause++) begin
      write_irq_checked(REG_IRQ_ENABLE, 32'(1) << cause, 4'hF, status, status, $sformatf(
                        "IRQ_ENABLE of cause %0d alone", cause));
      write_irq_checked(REG_IRQ_STATUS, 32'hFFFF_FFF8 | 32'(1) << cause, 4'b0001, status,
                        status & ~(3'(1) << cause), $sformatf("W1C of cause %0d", cause));
      status[cause] = 0;
    end

    // Completion pending holds until the last pop
    write_irq_checked(REG_IRQ_ENABLE, 32'h1, 4'hF, status, status, "IRQ_ENABLE of completions");
    for (int i = 0; i < accepted; i++) begin
      u_apb.pop_completion(entry);
      void'(scoreboard.completion(entry, tb_cycle));
      popped++;
      @(negedge clk);
      irq_expect(popped < accepted, $sformatf("after %0d of %0d completions were popped", popped,
                                              accepted));
    end
    status[IRQ_COMPLETION] = 0;
    irq_status_expect(status, "with the completion queue empty");

    // A refused push while idle leaves the queue alone and raises irq one cycle later
    write_irq_checked(REG_IRQ_ENABLE, 32'h4, 4'hF, status, status, "IRQ_ENABLE of refusals");
    u_apb.write(REG_LINES, '0);
    u_apb.staged[REG_LINES] = '0;
    u_apb.push(refused, ok, 4'h0, '0);
    if (!refused) tb_fail("push with L = 0: accepted, expected refused");
    irq_expect(0, "in the access cycle of a refused push");
    @(negedge clk);
    irq_expect(1, "in the cycle after a refused push");
    u_apb.read_expect(REG_LEVELS, '0, "LEVELS after a refused push while idle");
    status[IRQ_REFUSED] = 1;
    write_irq_checked(REG_IRQ_STATUS, 32'h4, 4'hF, status, 3'b000, "W1C of the refusal");
  endtask

  // Power-on from a random state with the clock running: rst_n high for clocked_start edges, then
  // a reset, the assertions on from the release, and the block idle before the first access
  task automatic clocked_power_on();
    repeat (config_h.clocked_start) @(posedge clk);
    tb_info($sformatf("reset asserted after %0d clock edges from the random start state",
                      config_h.clocked_start));
    pulse_reset(RESET_CYCLES);
    $asserton;
    repeat (START_IDLE_CYCLES) @(posedge clk);
  endtask

  task automatic reset_process();
    while (tb_cycle < config_h.reset_at_cycle || !era_started) @(posedge clk);
    tb_info({"reset asserted. ", u_memory.pending()});
    apply_reset(config_h.reset_cycles);
    register_check();
    reset_done = 1;
  endtask

  // Idle state once every job has completed
  task automatic final_check();
    logic [31:0] status;
    pst_tb_job last;

    repeat (DRAIN_CYCLES) @(posedge clk);
    u_apb.read_expect(REG_LEVELS, '0, "LEVELS at the end");
    u_apb.read_expect(REG_STATUS, '0, "STATUS busy and aborting at the end", 32'h3);
    u_apb.read_expect(REG_COMPLETION, '0, "COMPLETION at the end");
    read_irq_status(status);
    if (status[IRQ_COMPLETION])
      tb_fail("IRQ_STATUS completion pending at the end with the queue empty");
    if (config_h.irq_check && status != 0)
      tb_fail($sformatf("IRQ_STATUS %03b at the end, expected zero", status[2:0]));
    foreach (scoreboard.runs[i]) if (scoreboard.runs[i].completed) last = scoreboard.runs[i];
    if (last != null && last.era == scoreboard.era) begin
      u_apb.read_expect(REG_STATUS, {16'h0, last.tag, 8'h0}, "STATUS active tag at the end",
                        32'h0000_FF00);
      u_apb.read_expect(REG_RECORDS, 32'(last.okay_records), $sformatf(
                        "RECORDS after %s", last.name()));
    end
  endtask

  function automatic longint unsigned default_timeout();
    longint unsigned cycles = 200_000;
    foreach (scoreboard.jobs[i])
    if (scoreboard.jobs[i].status != STATUS_REFUSED)
      cycles += 50_000 + 800 * longint'(scoreboard.jobs[i].records) +
            8 * longint'(config_h.read_latency) * longint'(scoreboard.jobs[i].lines);
    if (config_h.reset_enable) cycles += config_h.reset_at_cycle;
    return cycles;
  endfunction

  initial begin
    config_h = new;
    memory = new;
    scoreboard = new;

    if (!$value$plusargs("dir=%s", dir)) tb_fail("no +dir=DIR given");
    if (!$value$plusargs("case=%s", case_name)) case_name = base_name(dir);
    config_h.load({dir, "/tb.cfg"});
    memory.load({dir, "/memory.hex"});
    scoreboard.load_jobs({dir, "/jobs.txt"});
    scoreboard.load_expected({dir, "/expected.txt"});
    scoreboard.open_actual({dir, "/actual.txt"});
    void'($urandom(config_h.seed));
    timeout_cycles = config_h.timeout_cycles != 0 ? config_h.timeout_cycles : default_timeout();
    idle_limit = 20_000 + 16 * longint'(config_h.read_latency + config_h.write_latency);
    u_memory.attach(config_h, memory, scoreboard);

    // Power-on reset. The usual one has the same first access as after any reset.
    if (config_h.clocked_start != 0) begin
      clocked_power_on();
    end else begin
      @(posedge clk);
      apply_reset(RESET_CYCLES);
    end
    register_check();

    if (config_h.reset_enable) begin
      fork
        reset_process();
      join_none
    end

    if (config_h.irq_sweep) run_irq_sweep();
    else if (config_h.push_at_start) run_push_at_start();
    else if (config_h.push_at_start_room) run_push_at_start_room();
    else if (config_h.pop_post_sweep) run_pop_post_sweep();
    else run_era(0);
    if (config_h.reset_enable) begin
      wait (reset_done);
      @(posedge clk);
      run_era(1);
    end

    final_check();
    u_memory.final_check();
    if ((config_h.werr_after_rerr || config_h.rerr_after_werr) &&
        !(u_memory.rerr_given && u_memory.werr_given))
      tb_fail($sformatf(
              "second error never given: read error %b, write error %b",
              u_memory.rerr_given,
              u_memory.werr_given
              ));
    scoreboard.final_check();
    scoreboard.write_figures({dir, "/figures.txt"});
    $display("PASS %s", case_name);
    $finish;
  end

endmodule
