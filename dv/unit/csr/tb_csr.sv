// Unit testbench for pst_csr
module tb_csr;
  import pst_pkg::*;

  // Register offsets
  localparam logic [7:0] ADDR_ID = 8'h00;
  localparam logic [7:0] ADDR_CONFIG = 8'h04;
  localparam logic [7:0] ADDR_REF_BASE_LO = 8'h10;
  localparam logic [7:0] ADDR_REF_BASE_HI = 8'h14;
  localparam logic [7:0] ADDR_SEARCH_BASE_LO = 8'h18;
  localparam logic [7:0] ADDR_SEARCH_BASE_HI = 8'h1C;
  localparam logic [7:0] ADDR_OUT_BASE_LO = 8'h20;
  localparam logic [7:0] ADDR_OUT_BASE_HI = 8'h24;
  localparam logic [7:0] ADDR_PITCH = 8'h28;
  localparam logic [7:0] ADDR_LINES = 8'h2C;
  localparam logic [7:0] ADDR_SAMPLES = 8'h30;
  localparam logic [7:0] ADDR_THRESHOLD = 8'h34;
  localparam logic [7:0] ADDR_TAG = 8'h38;
  localparam logic [7:0] ADDR_PUSH = 8'h40;
  localparam logic [7:0] ADDR_COMPLETION = 8'h44;
  localparam logic [7:0] ADDR_LEVELS = 8'h48;
  localparam logic [7:0] ADDR_STATUS = 8'h4C;
  localparam logic [7:0] ADDR_RECORDS = 8'h50;
  localparam logic [7:0] ADDR_IRQ_STATUS = 8'h54;
  localparam logic [7:0] ADDR_IRQ_ENABLE = 8'h58;

  localparam logic [31:0] ID_VALUE = 32'h5053_0100;
  localparam logic [31:0] CONFIG_VALUE = 32'h0518_1F07;

  localparam logic [1:0] STATUS_DONE = 2'd0;
  localparam logic [1:0] STATUS_READ_ERROR = 2'd1;
  localparam logic [1:0] STATUS_WRITE_ERROR = 2'd2;

  localparam int unsigned TIMEOUT = 64;

  // Clock and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT signals
  logic                         apb_psel = 1'b0;
  logic                         apb_penable = 1'b0;
  logic                         apb_pwrite = 1'b0;
  logic     [   APB_ADDR_W-1:0] apb_paddr = '0;
  logic     [   APB_DATA_W-1:0] apb_pwdata = '0;
  logic     [              3:0] apb_pstrb = '0;
  logic     [              2:0] apb_pprot = '0;
  logic     [   APB_DATA_W-1:0] apb_prdata;
  logic                         apb_pready;
  logic                         apb_pslverr;
  pst_job_t                     csr_unit_job;
  logic                         csr_unit_start;
  logic                         csr_unit_abort;
  logic                         rdma_csr_error = 1'b0;
  logic                         wdma_csr_error = 1'b0;
  logic                         wdma_csr_done = 1'b0;
  logic     [POINT_COUNT_W-1:0] wdma_csr_records = '0;
  logic                         irq;

  // Idle inputs: rdma, band, wdma, corr 0/1, norm 0/1, peak 0/1
  localparam int unsigned IDLES = 9;
  logic [IDLES-1:0] idle_vec = '1;

  pst_csr u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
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
      .rdma_csr_idle   (idle_vec[0]),
      .band_csr_idle   (idle_vec[1]),
      .wdma_csr_error  (wdma_csr_error),
      .wdma_csr_done   (wdma_csr_done),
      .wdma_csr_idle   (idle_vec[2]),
      .wdma_csr_records(wdma_csr_records),
      .corr_csr_idle   (idle_vec[4:3]),
      .norm_csr_idle   (idle_vec[6:5]),
      .peak_csr_idle   (idle_vec[8:7]),
      .irq             (irq)
  );

  // Failure
  task automatic fail(input string message);
    $display("FAIL tb_csr cycle %0d: %s", cycle, message);
    $fatal(1, "tb_csr failed");
  endtask

  task automatic expect_equal(input string what, input logic [63:0] actual,
                              input logic [63:0] expected);
    if (actual !== expected) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, actual, expected));
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_until(input int target);
    while (cycle < target) @(negedge clk);
  endtask

  // Job model and start monitor
  pst_job_t       model_jobs          [$];
  logic     [9:0] model_done          [$];
  int             started = 0;
  int             start_cycle = 0;
  bit             auto_busy = 1'b1;
  bit             start_seen_q = 1'b0;

  always @(negedge clk) begin
    if (rst_n && start_seen_q && auto_busy) begin
      idle_vec = '0;
    end
    start_seen_q = rst_n && csr_unit_start;
    if (rst_n && csr_unit_start) begin
      if (model_jobs.size() == 0) begin
        fail("start without a queued job in the model");
      end
      if (csr_unit_job !== model_jobs[0]) begin
        fail($sformatf("started job %h, expected %h", csr_unit_job, model_jobs[0]));
      end
      void'(model_jobs.pop_front());
      started++;
      start_cycle = cycle;
    end
  end

  // Interrupt history
  logic irq_log[int];

  always @(negedge clk) irq_log[cycle] = irq;

  // APB requester
  int last_setup = 0;
  int last_access_cycles = 0;

  task automatic apb(input bit write, input logic [7:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic error);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = write ? wdata : $urandom;
    apb_pstrb   = write ? strb : 4'h0;
    apb_pprot   = 3'($urandom);
    last_setup  = cycle;
    @(negedge clk);
    apb_penable = 1'b1;
    last_access_cycles = 1;
    while (apb_pready !== 1'b1) begin
      if (apb_pslverr !== 1'b0) fail("PSLVERR while PREADY is low");
      @(negedge clk);
      last_access_cycles++;
      if (last_access_cycles > 8) fail("APB access does not complete");
    end
    rdata = apb_prdata;
    error = apb_pslverr;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = 8'($urandom);
    apb_pwdata  = $urandom;
    apb_pstrb   = 4'($urandom);
  endtask

  task automatic write_strobe(input logic [7:0] addr, input logic [31:0] data,
                              input logic [3:0] strb);
    logic [31:0] rdata;
    logic        error;
    apb(1'b1, addr, data, strb, rdata, error);
    if (error !== 1'b0) fail($sformatf("PSLVERR on write to 0x%02h", addr));
    if (last_access_cycles != 1) fail("write with wait states");
  endtask

  task automatic write_reg(input logic [7:0] addr, input logic [31:0] data);
    write_strobe(addr, data, 4'hF);
  endtask

  task automatic read_reg(input logic [7:0] addr, output logic [31:0] data);
    logic error;
    apb(1'b0, addr, '0, '0, data, error);
    if (error !== 1'b0) fail($sformatf("PSLVERR on read of 0x%02h", addr));
    if (last_access_cycles != 1) fail("read with wait states");
  endtask

  task automatic check_reg(input logic [7:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    read_reg(addr, data);
    expect_equal($sformatf("register 0x%02h", addr), 64'(data), 64'(expected));
  endtask

  task automatic check_levels(input int jobs, input int done);
    check_reg(ADDR_LEVELS, {20'h0, 4'(done), 4'h0, 4'(jobs)});
  endtask

  // Staging and push
  task automatic stage(input pst_job_t job);
    write_reg(ADDR_REF_BASE_LO, job.ref_base[31:0]);
    write_reg(ADDR_REF_BASE_HI, 32'(job.ref_base[39:32]));
    write_reg(ADDR_SEARCH_BASE_LO, job.search_base[31:0]);
    write_reg(ADDR_SEARCH_BASE_HI, 32'(job.search_base[39:32]));
    write_reg(ADDR_OUT_BASE_LO, job.out_base[31:0]);
    write_reg(ADDR_OUT_BASE_HI, 32'(job.out_base[39:32]));
    write_reg(ADDR_PITCH, job.pitch);
    write_reg(ADDR_LINES, 32'(job.lines));
    write_reg(ADDR_SAMPLES, 32'(job.samples));
    write_reg(ADDR_THRESHOLD, {16'h0, job.threshold});
    write_reg(ADDR_TAG, 32'(job.tag));
  endtask

  task automatic check_staged(input pst_job_t job);
    check_reg(ADDR_REF_BASE_LO, job.ref_base[31:0]);
    check_reg(ADDR_REF_BASE_HI, 32'(job.ref_base[39:32]));
    check_reg(ADDR_SEARCH_BASE_LO, job.search_base[31:0]);
    check_reg(ADDR_SEARCH_BASE_HI, 32'(job.search_base[39:32]));
    check_reg(ADDR_OUT_BASE_LO, job.out_base[31:0]);
    check_reg(ADDR_OUT_BASE_HI, 32'(job.out_base[39:32]));
    check_reg(ADDR_PITCH, job.pitch);
    check_reg(ADDR_LINES, 32'(job.lines));
    check_reg(ADDR_SAMPLES, 32'(job.samples));
    check_reg(ADDR_THRESHOLD, {16'h0, job.threshold});
    check_reg(ADDR_TAG, 32'(job.tag));
  endtask

  // Parameter rules of the specification
  function automatic bit job_valid(input pst_job_t job);
    bit valid;
    valid = job.ref_base % 256 == 0 && job.search_base % 256 == 0 && job.out_base % 256 == 0;
    valid = valid && job.pitch % 256 == 0 && 64'(job.pitch) >= 64'(2 * 32'(job.samples));
    valid = valid && job.lines >= 1 && job.lines <= 192;
    valid = valid && job.samples >= 16 && job.samples <= 2048 && job.samples % 16 == 0;
    return valid;
  endfunction

  task automatic push(input pst_job_t job, input bit expect_accept);
    logic [31:0] rdata;
    logic        error;
    apb(1'b1, ADDR_PUSH, $urandom, 4'($urandom), rdata, error);
    if (error !== !expect_accept) begin
      fail($sformatf("push of tag 0x%02h: PSLVERR %b, expected %b", job.tag, error, !expect_accept
           ));
    end
    if (expect_accept) model_jobs.push_back(job);
  endtask

  function automatic pst_job_t make_job(input int seed);
    pst_job_t job;
    job.ref_base    = {8'(seed * 3 + 1), 16'($urandom), 8'(seed), 8'h00};
    job.search_base = {8'(seed * 5 + 2), 16'($urandom), 8'(seed + 1), 8'h00};
    job.out_base    = {8'(seed * 7 + 3), 16'($urandom), 8'(seed + 2), 8'h00};
    job.samples     = 12'(16 * (1 + $urandom_range(0, 127)));
    job.pitch       = {20'($urandom_range(0, 255)), 12'h0} + {19'h0, job.samples, 1'b0} + 32'h100;
    job.pitch[7:0]  = 8'h00;
    job.lines       = 8'($urandom_range(1, 192));
    job.threshold   = 16'($urandom);
    job.tag         = 8'(seed);
    return job;
  endfunction

  // Fake units
  task automatic wait_start(input int count);
    int waited = 0;
    while (started < count) begin
      @(negedge clk);
      waited++;
      if (waited > TIMEOUT) fail($sformatf("job %0d did not start", count));
    end
    while (cycle <= start_cycle) @(negedge clk);
  endtask

  task automatic pulse_done();
    wdma_csr_done = 1'b1;
    @(negedge clk);
    wdma_csr_done = 1'b0;
  endtask

  task automatic pulse_error(input bit read_error, input bit write_error);
    rdma_csr_error = read_error;
    wdma_csr_error = write_error;
    @(negedge clk);
    rdma_csr_error = 1'b0;
    wdma_csr_error = 1'b0;
  endtask

  // Wait for the completion level to reach a value
  task automatic wait_done_level(input int level);
    logic [31:0] data;
    int          polls = 0;
    forever begin
      read_reg(ADDR_LEVELS, data);
      if (int'(data[11:8]) == level) break;
      polls++;
      if (polls > TIMEOUT) fail($sformatf("completion level did not reach %0d", level));
    end
  endtask

  task automatic pop_check();
    logic [31:0] data;
    if (model_done.size() == 0) fail("model completion queue empty");
    read_reg(ADDR_COMPLETION, data);
    expect_equal("COMPLETION", 64'(data), 64'({1'b1, 21'h0, model_done.pop_front()}));
  endtask

  // Run a started job to the end with a done pulse
  task automatic finish_done(input logic [7:0] tag, input int done_level_after);
    wait_cycles(2);
    pulse_done();
    wait_cycles(1);
    idle_vec = '1;
    model_done.push_back({STATUS_DONE, tag});
    wait_done_level(done_level_after);
  endtask

  // Push one job that runs at once and completes
  task automatic push_and_run(input pst_job_t job);
    bit accept;
    int count;
    accept = job_valid(job);
    count  = started;
    stage(job);
    push(job, accept);
    if (accept) begin
      wait_start(count + 1);
      finish_done(job.tag, 1);
      pop_check();
      check_levels(0, 0);
      check_reg(ADDR_IRQ_STATUS, 32'h0);
    end else begin
      check_reg(ADDR_IRQ_STATUS, 32'h4);
      check_levels(0, 0);
      write_reg(ADDR_IRQ_STATUS, 32'h4);
      check_reg(ADDR_IRQ_STATUS, 32'h0);
      wait_cycles(4);
      if (started != count) fail("refused job started");
    end
    check_staged(job);
  endtask

  // Boundary cases
  typedef struct {
    logic [11:0] samples;
    logic [31:0] pitch;
  } pitch_case_t;

  pitch_case_t pitch_cases[] = '{
      '{12'd2048, 32'h1000},
      '{12'd2048, 32'h0F00},
      '{12'd2048, 32'h1100},
      '{12'd2048, 32'h1001},
      '{12'd2048, 32'h1080},
      '{12'd2048, 32'hFFFF_FF00},
      '{12'd16, 32'h0100},
      '{12'd16, 32'h0000},
      '{12'd128, 32'h0100},
      '{12'd144, 32'h0100},
      '{12'd144, 32'h0200},
      '{12'd1024, 32'h0800},
      '{12'd1024, 32'h0700},
      '{12'd1040, 32'h0800},
      '{12'd1040, 32'h0900}
  };

  logic [7:0] line_cases[] = '{8'd0, 8'd1, 8'd2, 8'd191, 8'd192, 8'd193, 8'd255};

  logic [11:0] sample_cases[] = '{
      12'd0,
      12'd8,
      12'd15,
      12'd16,
      12'd17,
      12'd24,
      12'd32,
      12'd2032,
      12'd2040,
      12'd2047,
      12'd2048,
      12'd2049,
      12'd2064,
      12'd4080,
      12'd4095
  };

  // Phases
  pst_job_t base_job;

  task automatic reset_phase();
    logic [31:0] data;
    logic        error;
    int          access_cycles;

    // Quiet in reset
    #2;
    rst_n = 1'b0;
    wait_cycles(3);
    apb_psel   = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr  = ADDR_PUSH;
    @(negedge clk);
    apb_penable = 1'b1;
    wait_cycles(2);
    if (apb_pready !== 1'b0 || apb_pslverr !== 1'b0 || irq !== 1'b0) fail("ports active in reset");
    if (csr_unit_start !== 1'b0 || csr_unit_abort !== 1'b0) fail("job control active in reset");
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    wait_cycles(2);

    // Access from the first cycle after the top-level reset rises, released two cycles later
    fork
      begin
        wait_cycles(1);
        @(posedge clk);
        #1;
        rst_n = 1'b1;
      end
      begin
        apb(1'b0, ADDR_ID, '0, '0, data, error);
        access_cycles = last_access_cycles;
      end
    join
    expect_equal("access cycles across the reset release", 64'(access_cycles), 64'd3);
    expect_equal("ID across the reset release", 64'(data), 64'(ID_VALUE));
    if (error !== 1'b0) fail("PSLVERR across the reset release");
  endtask

  task automatic reset_values_phase();
    logic [31:0] expected;
    for (int addr = 0; addr < 256; addr += 4) begin
      expected = 32'h0;
      if (addr == int'(ADDR_ID)) expected = ID_VALUE;
      if (addr == int'(ADDR_CONFIG)) expected = CONFIG_VALUE;
      check_reg(8'(addr), expected);
    end
  endtask

  // Read-write registers and their field masks
  logic [ 7:0] rw_addr [12];
  logic [31:0] rw_mask [12];
  logic [31:0] rw_model[12];

  task automatic register_phase();
    logic [ 7:0] ro_addr     [6];
    logic [ 7:0] unmapped_low[3];
    logic [31:0] data;
    logic [31:0] value;
    logic [ 3:0] strb;
    logic [31:0] lane_mask;
    int          pick;

    rw_addr = '{
        ADDR_REF_BASE_LO,
        ADDR_REF_BASE_HI,
        ADDR_SEARCH_BASE_LO,
        ADDR_SEARCH_BASE_HI,
        ADDR_OUT_BASE_LO,
        ADDR_OUT_BASE_HI,
        ADDR_PITCH,
        ADDR_LINES,
        ADDR_SAMPLES,
        ADDR_THRESHOLD,
        ADDR_TAG,
        ADDR_IRQ_ENABLE
    };
    rw_mask = '{
        32'hFFFF_FFFF,
        32'hFF,
        32'hFFFF_FFFF,
        32'hFF,
        32'hFFFF_FFFF,
        32'hFF,
        32'hFFFF_FFFF,
        32'hFF,
        32'hFFF,
        32'hFFFF,
        32'hFF,
        32'h7
    };
    unmapped_low = '{8'h08, 8'h0C, 8'h3C};
    ro_addr = '{ADDR_ID, ADDR_CONFIG, ADDR_COMPLETION, ADDR_LEVELS, ADDR_STATUS, ADDR_RECORDS};

    // Field widths
    for (int r = 0; r < 12; r++) begin
      write_reg(rw_addr[r], 32'hFFFF_FFFF);
      check_reg(rw_addr[r], rw_mask[r]);
      write_reg(rw_addr[r], 32'h0);
      check_reg(rw_addr[r], 32'h0);
      rw_model[r] = 32'h0;
    end

    // Byte strobes, address bits 1:0 and unmapped writes
    for (int iteration = 0; iteration < 300; iteration++) begin
      pick  = $urandom_range(0, 11);
      value = $urandom;
      strb  = 4'($urandom);
      for (int lane = 0; lane < 4; lane++) lane_mask[8*lane+:8] = {8{strb[lane]}};
      write_strobe(rw_addr[pick] | 8'($urandom_range(0, 3)), value, strb);
      rw_model[pick] = ((rw_model[pick] & ~lane_mask) | (value & lane_mask)) & rw_mask[pick];
      case ($urandom_range(
          0, 3
      ))
        0: write_reg(ro_addr[$urandom_range(0, 5)], $urandom);
        1: write_reg(8'h5C + 8'(4 * $urandom_range(0, 40)), $urandom);
        2: write_reg(unmapped_low[$urandom_range(0, 2)], $urandom);
        default: ;
      endcase
      pick = $urandom_range(0, 11);
      check_reg(rw_addr[pick] | 8'($urandom_range(0, 3)), rw_model[pick]);
    end
    for (int r = 0; r < 12; r++) check_reg(rw_addr[r], rw_model[r]);

    // Read-only registers ignore writes
    write_reg(ADDR_ID, 32'h0);
    write_reg(ADDR_CONFIG, 32'h0);
    write_reg(ADDR_LEVELS, 32'hFFFF_FFFF);
    write_reg(ADDR_STATUS, 32'hFFFF_FFFF);
    write_reg(ADDR_RECORDS, 32'hFFFF_FFFF);
    write_reg(ADDR_COMPLETION, 32'hFFFF_FFFF);
    check_reg(ADDR_ID, ID_VALUE);
    check_reg(ADDR_CONFIG, CONFIG_VALUE);
    check_levels(0, 0);
    check_reg(ADDR_STATUS, 32'h0);
    check_reg(ADDR_RECORDS, 32'h0);
    check_reg(ADDR_COMPLETION, 32'h0);
    write_reg(ADDR_IRQ_ENABLE, 32'h0);
    if (started != 0) fail("a job started without a push");
    read_reg(ADDR_IRQ_STATUS, data);
    expect_equal("IRQ_STATUS after register writes", 64'(data), 64'h0);
  endtask

  // Parameter boundaries on both sides
  task automatic parameter_phase();
    pst_job_t job;

    base_job = '{
        ref_base: 40'h12_3456_7800,
        search_base: 40'hAB_CDEF_0100,
        out_base: 40'h01_0000_0000,
        pitch: 32'h1000,
        lines: 8'd192,
        samples: 12'd2048,
        threshold: 16'sh8001,
        tag: 8'h5A
    };
    push_and_run(base_job);

    // Base alignment
    for (int bit_index = 0; bit_index <= 8; bit_index++) begin
      job = base_job;
      job.ref_base[bit_index] = 1'b1;
      job.tag = 8'(8'h10 + bit_index);
      push_and_run(job);
      job = base_job;
      job.search_base[bit_index] = 1'b1;
      job.tag = 8'(8'h20 + bit_index);
      push_and_run(job);
      job = base_job;
      job.out_base[bit_index] = 1'b1;
      job.tag = 8'(8'h30 + bit_index);
      push_and_run(job);
    end
    job = base_job;
    job.ref_base = 40'hFF_FFFF_FF00;
    job.search_base = 40'hFF_0000_0000;
    job.out_base = 40'h80_0000_0F00;
    push_and_run(job);

    // Pitch
    foreach (pitch_cases[i]) begin
      job = base_job;
      job.samples = pitch_cases[i].samples;
      job.pitch = pitch_cases[i].pitch;
      job.tag = 8'(8'h40 + i);
      push_and_run(job);
    end

    // Lines
    foreach (line_cases[i]) begin
      job = base_job;
      job.lines = line_cases[i];
      job.tag = 8'(8'h60 + i);
      push_and_run(job);
    end

    // Samples, with a pitch that never decides
    foreach (sample_cases[i]) begin
      job = base_job;
      job.samples = sample_cases[i];
      job.pitch = 32'h2000;
      job.tag = 8'(8'h70 + i);
      push_and_run(job);
    end
  endtask

  // Queue full, shadow copies and push against start
  task automatic queue_phase();
    pst_job_t        jobs   [10];
    pst_job_t        staged;
    logic     [31:0] rdata;
    logic            error;
    int              count;

    for (int i = 0; i < 10; i++) jobs[i] = make_job(8'h80 + i);

    // One job runs while eight wait
    count = started;
    stage(jobs[0]);
    push(jobs[0], 1'b1);
    wait_start(count + 1);
    check_reg(ADDR_STATUS, {16'h0, jobs[0].tag, 8'h01});
    for (int i = 1; i <= 8; i++) begin
      stage(jobs[i]);
      push(jobs[i], 1'b1);
      check_levels(i, 0);
    end
    check_staged(jobs[8]);

    // Ninth waiting job is refused
    push(jobs[8], 1'b0);
    check_levels(8, 0);
    check_reg(ADDR_IRQ_STATUS, 32'h4);

    // Staging changes do not reach queued jobs
    staged = jobs[9];
    stage(staged);

    // Push in the start cycle of the next job sees a full queue
    wait_cycles(2);
    pulse_done();
    idle_vec = '1;
    model_done.push_back({STATUS_DONE, jobs[0].tag});
    fork
      wait_start(count + 2);
      begin
        while (csr_unit_start !== 1'b1) @(negedge clk);
        apb(1'b1, ADDR_PUSH, 32'h0, 4'hF, rdata, error);
        if (error !== 1'b1) fail("push in the start cycle of a full queue accepted");
      end
    join
    check_levels(7, 1);
    push(staged, 1'b1);
    check_levels(8, 1);
    pop_check();

    // Push in the start cycle of a queue with room is accepted
    finish_done(jobs[1].tag, 1);
    pop_check();
    wait_start(count + 3);
    check_levels(7, 0);
    wait_cycles(2);
    pulse_done();
    idle_vec = '1;
    model_done.push_back({STATUS_DONE, jobs[2].tag});
    fork
      wait_start(count + 4);
      begin
        while (csr_unit_start !== 1'b1) @(negedge clk);
        apb(1'b1, ADDR_PUSH, 32'h0, 4'hF, rdata, error);
        if (error !== 1'b0) fail("push in the start cycle of a queue with room refused");
        model_jobs.push_back(staged);
      end
    join
    check_levels(7, 1);
    pop_check();

    // Drain in order
    for (int i = 3; i <= 8; i++) begin
      finish_done(jobs[i].tag, 1);
      pop_check();
      wait_start(count + i + 2);
    end
    finish_done(staged.tag, 1);
    pop_check();
    wait_start(count + 11);
    finish_done(staged.tag, 1);
    pop_check();
    check_levels(0, 0);
    check_reg(ADDR_STATUS, {16'h0, staged.tag, 8'h00});
    write_reg(ADDR_IRQ_STATUS, 32'h4);
    check_reg(ADDR_IRQ_STATUS, 32'h0);
  endtask

  // Completion queue full holds the next start
  task automatic completion_full_phase();
    pst_job_t job;
    int       count;
    count = started;
    for (int i = 0; i < 8; i++) begin
      job = make_job(8'hA0 + i);
      stage(job);
      push(job, 1'b1);
      wait_start(count + i + 1);
      finish_done(job.tag, i + 1);
    end
    check_levels(0, 8);
    job = make_job(8'hA8);
    stage(job);
    push(job, 1'b1);
    wait_cycles(20);
    if (started != count + 8) fail("start with a full completion queue");
    check_levels(1, 8);
    check_reg(ADDR_STATUS, {16'h0, 8'hA7, 8'h00});
    check_reg(ADDR_IRQ_STATUS, 32'h1);
    pop_check();
    wait_start(count + 9);
    check_levels(0, 7);
    for (int i = 1; i < 8; i++) pop_check();
    check_reg(ADDR_COMPLETION, 32'h0);
    check_levels(0, 0);
    finish_done(job.tag, 1);
    pop_check();
    check_reg(ADDR_COMPLETION, 32'h0);
    check_reg(ADDR_IRQ_STATUS, 32'h0);
  endtask

  // Errors and abort
  task automatic abort_job(input logic [7:0] tag, input bit read_first, input bit write_first,
                           input int gap, input bit read_second, input bit write_second,
                           input bit done_with_first, input logic [1:0] expected_status);
    pst_job_t job;
    int       count;
    job   = make_job(tag);
    count = started;
    stage(job);
    push(job, 1'b1);
    wait_start(count + 1);
    wait_cycles(3);
    if (csr_unit_abort !== 1'b0) fail("abort before an error");
    wdma_csr_done = done_with_first;
    pulse_error(read_first, write_first);
    wdma_csr_done = 1'b0;
    if (csr_unit_abort !== 1'b1) fail("abort not raised in the cycle after the error");
    if (gap > 1) wait_cycles(gap - 1);
    if (gap > 0) pulse_error(read_second, write_second);
    check_reg(ADDR_STATUS, {16'h0, tag, 8'h03});

    // Each idle input alone holds the post back
    for (int unit = 0; unit < IDLES; unit++) begin
      idle_vec = '1;
      idle_vec[unit] = 1'b0;
      wait_cycles(4);
      if (csr_unit_abort !== 1'b1) fail($sformatf("abort dropped with idle %0d low", unit));
    end
    check_levels(0, 0);
    idle_vec = '1;
    model_done.push_back({expected_status, tag});
    wait_done_level(1);
    if (csr_unit_abort !== 1'b0) fail("abort held after the post");
    check_reg(ADDR_STATUS, {16'h0, tag, 8'h00});
    check_reg(ADDR_IRQ_STATUS, 32'h3);
    pop_check();
    write_reg(ADDR_IRQ_STATUS, 32'h2);
    check_reg(ADDR_IRQ_STATUS, 32'h0);
  endtask

  task automatic error_phase();
    pst_job_t job;
    int       count;

    abort_job(8'hB0, 1'b1, 1'b0, 0, 1'b0, 1'b0, 1'b0, STATUS_READ_ERROR);
    abort_job(8'hB1, 1'b0, 1'b1, 0, 1'b0, 1'b0, 1'b0, STATUS_WRITE_ERROR);
    abort_job(8'hB2, 1'b1, 1'b1, 0, 1'b0, 1'b0, 1'b0, STATUS_READ_ERROR);
    abort_job(8'hB3, 1'b0, 1'b1, 3, 1'b1, 1'b0, 1'b0, STATUS_WRITE_ERROR);
    abort_job(8'hB4, 1'b1, 1'b0, 1, 1'b0, 1'b1, 1'b0, STATUS_READ_ERROR);
    abort_job(8'hB5, 1'b0, 1'b1, 0, 1'b0, 1'b0, 1'b1, STATUS_WRITE_ERROR);
    abort_job(8'hB6, 1'b1, 1'b0, 2, 1'b1, 1'b1, 1'b1, STATUS_READ_ERROR);

    // Errors and done without a job change nothing
    pulse_error(1'b1, 1'b0);
    pulse_error(1'b0, 1'b1);
    pulse_done();
    wait_cycles(2);
    if (csr_unit_abort !== 1'b0) fail("abort without a job");
    check_levels(0, 0);
    check_reg(ADDR_IRQ_STATUS, 32'h0);

    // A done pulse before the start does not end the next job
    job   = make_job(8'hB7);
    count = started;
    stage(job);
    push(job, 1'b1);
    wait_start(count + 1);
    wait_cycles(2);
    idle_vec = '1;
    wait_cycles(30);
    check_levels(0, 0);
    check_reg(ADDR_STATUS, {16'h0, 8'hB7, 8'h01});
    pulse_done();
    model_done.push_back({STATUS_DONE, 8'hB7});
    wait_done_level(1);
    pop_check();
  endtask

  // Run one job with a fixed shape relative to its start and return the post cycle
  int idle_offset = 8;
  int done_offset = 4;

  int abort_rise = -1;

  task automatic shaped_job(input logic [7:0] tag, input int error_offset, input bit read_error,
                            output int post_cycle);
    pst_job_t job;
    int       count;
    int       irq_rise;
    job   = make_job(tag);
    count = started;
    stage(job);
    push(job, 1'b1);
    wait_start(count + 1);
    irq_rise   = -1;
    abort_rise = -1;
    fork
      begin
        wait_until(start_cycle + done_offset);
        wdma_csr_done = 1'b1;
        @(negedge clk);
        wdma_csr_done = 1'b0;
      end
      begin
        wait_until(start_cycle + idle_offset);
        idle_vec = '1;
      end
      begin
        if (error_offset >= 0) begin
          wait_until(start_cycle + error_offset);
          rdma_csr_error = read_error;
          wdma_csr_error = !read_error;
          @(negedge clk);
          rdma_csr_error = 1'b0;
          wdma_csr_error = 1'b0;
        end
      end
      begin
        while (irq !== 1'b1) begin
          if (csr_unit_abort === 1'b1 && abort_rise < 0) abort_rise = cycle;
          @(negedge clk);
          if (cycle > start_cycle + 100) fail("no post for a shaped job");
        end
        irq_rise = cycle;
      end
    join
    post_cycle = irq_rise - 2;
  endtask

  // Error against the end of a job
  task automatic end_collision_phase();
    int baseline;
    int post_cycle;
    bit hit;
    logic [1:0] expected;

    write_reg(ADDR_IRQ_ENABLE, 32'h1);
    shaped_job(8'hC0, -1, 1'b0, baseline);
    baseline -= start_cycle;
    model_done.push_back({STATUS_DONE, 8'hC0});
    pop_check();
    hit = 1'b0;
    for (int offset = done_offset + 1; offset <= baseline + 2; offset++) begin
      for (int kind = 0; kind < 2; kind++) begin
        shaped_job(8'(8'hC1 + 2 * offset + kind), offset, kind == 0, post_cycle);
        if (offset <= baseline) begin
          expected = (kind == 0) ? STATUS_READ_ERROR : STATUS_WRITE_ERROR;
          if (abort_rise != start_cycle + offset + 1) fail("abort not raised after the error");
          if (post_cycle < abort_rise) fail("aborted job posted before its abort");
          if (offset == baseline && post_cycle - start_cycle <= baseline) begin
            fail("error in the end cycle did not hold the post");
          end
        end else begin
          expected = STATUS_DONE;
          if (abort_rise >= 0) fail("abort after the post");
        end
        if (offset == baseline) hit = 1'b1;
        model_done.push_back({expected, 8'(8'hC1 + 2 * offset + kind)});
        pop_check();
        write_reg(ADDR_IRQ_STATUS, 32'h2);
      end
    end
    if (!hit) fail("error never met the end of a job");
    write_reg(ADDR_IRQ_ENABLE, 32'h0);
    check_reg(ADDR_IRQ_STATUS, 32'h0);
  endtask

  // COMPLETION read against a post
  task automatic read_collision_phase();
    int              baseline;
    int              read_cycle;
    logic     [31:0] data;
    logic     [ 9:0] old_entry;
    logic     [ 9:0] new_entry;
    pst_job_t        job;
    int              count;
    bit              hit;

    write_reg(ADDR_IRQ_ENABLE, 32'h1);
    shaped_job(8'hD0, -1, 1'b0, baseline);
    baseline -= start_cycle;
    model_done.push_back({STATUS_DONE, 8'hD0});
    pop_check();
    write_reg(ADDR_IRQ_ENABLE, 32'h0);
    hit = 1'b0;

    for (int with_entry = 0; with_entry < 2; with_entry++) begin
      for (int offset = baseline - 3; offset <= baseline + 3; offset++) begin
        if (with_entry == 1) begin
          job   = make_job(8'hD1);
          count = started;
          stage(job);
          push(job, 1'b1);
          wait_start(count + 1);
          finish_done(8'hD1, 1);
        end
        old_entry = (with_entry == 1) ? model_done[0] : 10'h0;
        new_entry = {STATUS_DONE, 8'(8'hE0 + offset - baseline)};
        job = make_job(8'(8'hE0 + offset - baseline));
        count = started;
        stage(job);
        push(job, 1'b1);
        wait_start(count + 1);
        fork
          begin
            wait_until(start_cycle + done_offset);
            wdma_csr_done = 1'b1;
            @(negedge clk);
            wdma_csr_done = 1'b0;
          end
          begin
            wait_until(start_cycle + idle_offset);
            idle_vec = '1;
          end
          begin
            wait_until(start_cycle + offset);
            read_reg(ADDR_COMPLETION, data);
            read_cycle = last_setup - start_cycle;
          end
        join
        if (read_cycle != offset) fail("read not placed");
        if (offset == baseline) hit = 1'b1;
        if (with_entry == 1) begin
          expect_equal("COMPLETION against a post", 64'(data), 64'({1'b1, 21'h0, old_entry}));
          void'(model_done.pop_front());
          model_done.push_back(new_entry);
        end else if (offset <= baseline) begin
          expect_equal("empty COMPLETION against a post", 64'(data), 64'h0);
          model_done.push_back(new_entry);
        end else begin
          expect_equal("COMPLETION after a post", 64'(data), 64'({1'b1, 21'h0, new_entry}));
        end
        wait_done_level(model_done.size());
        while (model_done.size() > 0) pop_check();
        check_reg(ADDR_COMPLETION, 32'h0);
      end
    end
    if (!hit) fail("COMPLETION read never met a post");
  endtask

  // W1C of job aborted against an aborted post
  task automatic w1c_collision_phase();
    int              post_cycle;
    int              abort_last;
    int              write_cycle;
    logic     [31:0] data;
    pst_job_t        job;
    int              count;
    bit              hit;

    hit = 1'b0;
    for (int offset = idle_offset - 2; offset <= idle_offset + 8; offset++) begin
      job   = make_job(8'(8'hF0 + offset));
      count = started;
      stage(job);
      push(job, 1'b1);
      wait_start(count + 1);
      abort_last = -1;
      fork
        begin
          wait_until(start_cycle + 3);
          rdma_csr_error = 1'b1;
          @(negedge clk);
          rdma_csr_error = 1'b0;
        end
        begin
          wait_until(start_cycle + idle_offset);
          idle_vec = '1;
        end
        begin
          wait_until(start_cycle + offset);
          write_reg(ADDR_IRQ_STATUS, 32'h2);
          write_cycle = last_setup;
        end
        begin
          wait_until(start_cycle + 5);
          while (csr_unit_abort === 1'b1) begin
            abort_last = cycle;
            @(negedge clk);
          end
        end
      join
      wait_cycles(2);
      if (abort_last < 0) fail("abort not seen");
      post_cycle = abort_last;
      if (write_cycle == post_cycle) hit = 1'b1;
      read_reg(ADDR_IRQ_STATUS, data);
      expect_equal($sformatf("job aborted after W1C at %0d, post at %0d", write_cycle, post_cycle),
                   64'(data[1]), (write_cycle <= post_cycle) ? 64'd1 : 64'd0);
      model_done.push_back({STATUS_READ_ERROR, 8'(8'hF0 + offset)});
      pop_check();
    end
    if (!hit) fail("W1C never met an aborted post");
    write_reg(ADDR_IRQ_STATUS, 32'h6);
    check_reg(ADDR_IRQ_STATUS, 32'h0);
  endtask

  // Interrupt line
  task automatic expect_irq_at(input int target, input logic value);
    wait_until(target + 1);
    if (irq_log[target-1] !== !value) fail($sformatf("irq changed before cycle %0d", target));
    if (irq_log[target] !== value) fail($sformatf("irq not %b in cycle %0d", value, target));
  endtask

  task automatic irq_phase();
    pst_job_t        job;
    int              count;
    int              setup;
    logic     [31:0] rdata;
    logic            error;

    // Refused push, cause 2
    write_reg(ADDR_IRQ_ENABLE, 32'h4);
    job = base_job;
    job.lines = 8'd0;
    stage(job);
    apb(1'b1, ADDR_PUSH, 32'h0, 4'hF, rdata, error);
    setup = last_setup;
    if (error !== 1'b1) fail("invalid push accepted");
    expect_irq_at(setup + 2, 1'b1);

    // Disabled cause and strobes
    write_strobe(ADDR_IRQ_ENABLE, 32'h0, 4'h0);
    check_reg(ADDR_IRQ_ENABLE, 32'h4);
    write_reg(ADDR_IRQ_ENABLE, 32'h3);
    setup = last_setup;
    expect_irq_at(setup + 2, 1'b0);
    write_reg(ADDR_IRQ_ENABLE, 32'h4);
    setup = last_setup;
    expect_irq_at(setup + 2, 1'b1);
    write_strobe(ADDR_IRQ_STATUS, 32'h4, 4'hE);
    check_reg(ADDR_IRQ_STATUS, 32'h4);
    write_reg(ADDR_IRQ_STATUS, 32'h3);
    check_reg(ADDR_IRQ_STATUS, 32'h4);
    write_reg(ADDR_IRQ_STATUS, 32'h4);
    setup = last_setup;
    expect_irq_at(setup + 2, 1'b0);
    check_reg(ADDR_IRQ_STATUS, 32'h0);

    // Completion pending, cause 0
    write_reg(ADDR_IRQ_ENABLE, 32'h1);
    job   = make_job(8'hC7);
    count = started;
    stage(job);
    push(job, 1'b1);
    wait_start(count + 1);
    wait_cycles(2);
    pulse_done();
    idle_vec = '1;
    while (irq !== 1'b1) @(negedge clk);
    check_reg(ADDR_IRQ_STATUS, 32'h1);
    write_reg(ADDR_IRQ_STATUS, 32'h7);
    check_reg(ADDR_IRQ_STATUS, 32'h1);
    if (irq !== 1'b1) fail("irq dropped by a W1C of the pending bit");
    model_done.push_back({STATUS_DONE, 8'hC7});
    pop_check();
    setup = last_setup;
    expect_irq_at(setup + 2, 1'b0);

    // Job aborted, cause 1
    write_reg(ADDR_IRQ_ENABLE, 32'h2);
    job   = make_job(8'hC8);
    count = started;
    stage(job);
    push(job, 1'b1);
    wait_start(count + 1);
    wait_cycles(2);
    pulse_error(1'b0, 1'b1);
    idle_vec = '1;
    while (irq !== 1'b1) @(negedge clk);
    check_reg(ADDR_IRQ_STATUS, 32'h3);
    model_done.push_back({STATUS_WRITE_ERROR, 8'hC8});
    pop_check();
    if (irq !== 1'b1) fail("irq dropped by a pop with job aborted set");
    write_strobe(ADDR_IRQ_STATUS, 32'h2, 4'hE);
    check_reg(ADDR_IRQ_STATUS, 32'h2);
    write_reg(ADDR_IRQ_STATUS, 32'h2);
    setup = last_setup;
    expect_irq_at(setup + 2, 1'b0);
    write_reg(ADDR_IRQ_ENABLE, 32'h0);
  endtask

  // Records and status
  task automatic records_phase();
    logic [13:0] value;
    for (int i = 0; i < 20; i++) begin
      value = (i == 0) ? 14'h3FFF : 14'($urandom);
      wdma_csr_records = value;
      wait_cycles(1);
      check_reg(ADDR_RECORDS, 32'(value));
    end
    wdma_csr_records = '0;
  endtask

  // Reset with work in flight
  task automatic midreset_phase();
    pst_job_t        job;
    int              count;
    logic     [31:0] data;
    logic            error;

    write_reg(ADDR_IRQ_ENABLE, 32'h7);
    job   = make_job(8'hD7);
    count = started;
    stage(job);
    push(job, 1'b1);
    wait_start(count + 1);
    for (int i = 0; i < 3; i++) begin
      job = make_job(8'hD8 + i);
      stage(job);
      push(job, 1'b1);
    end
    job.lines = 8'd0;
    stage(job);
    push(job, 1'b0);
    pulse_error(1'b1, 1'b0);
    if (irq !== 1'b1 || csr_unit_abort !== 1'b1) fail("no irq or abort before the reset");

    // Asynchronous assertion between edges
    #2;
    rst_n = 1'b0;
    #1;
    if (apb_pready !== 1'b0 || irq !== 1'b0 || csr_unit_abort !== 1'b0) begin
      fail("outputs not cleared at once by reset");
    end
    model_jobs.delete();
    model_done.delete();
    wait_cycles(3);

    // Release, then an access in the first cycle after it
    rst_n = 1'b1;
    apb(1'b0, ADDR_ID, '0, '0, data, error);
    expect_equal("access cycles after release", 64'(last_access_cycles), 64'd1);
    expect_equal("ID after release", 64'(data), 64'(ID_VALUE));
    reset_values_phase();
    if (csr_unit_start !== 1'b0) fail("start after reset");
  endtask

  initial begin
    reset_phase();
    reset_values_phase();
    register_phase();
    parameter_phase();
    queue_phase();
    completion_full_phase();
    error_phase();
    end_collision_phase();
    read_collision_phase();
    w1c_collision_phase();
    irq_phase();
    records_phase();
    midreset_phase();
    wait_cycles(4);
    $display("PASS csr");
    $finish;
  end

  initial begin
    #20000000;
    fail("watchdog");
  end

endmodule
