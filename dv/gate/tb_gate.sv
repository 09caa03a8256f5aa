// Top-level case on the synthesized netlist, with port-level checks only
module tb_gate #(
    parameter int unsigned ARRAY_ROWS     = pst_pkg::ARRAY_ROWS,
    parameter int unsigned ARRAY_COLS     = pst_pkg::ARRAY_COLS,
    parameter int unsigned KERNEL_SAMPLES = pst_pkg::KERNEL_SAMPLES,
    parameter int unsigned KERNEL_LINES   = pst_pkg::KERNEL_LINES,
    parameter int unsigned SEARCH_RAMS    = pst_pkg::SEARCH_RAMS,
    parameter int unsigned REF_RAMS       = pst_pkg::REF_RAMS
);
  import pst_tb_pkg::*;

  localparam int unsigned AXI_ID_W = 4;
  localparam int RESET_CYCLES = 5;
  localparam int POLL_CYCLES = 256;
  localparam int DRAIN_CYCLES = 200;

  logic clk = 0;
  logic rst_n = 1;
  logic irq;

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [7:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [39:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [127:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [39:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_wvalid;
  logic axi_wready;
  logic [127:0] axi_wdata;
  logic [15:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;

  pst_tb_config config_h;
  pst_tb_memory memory;
  pst_tb_scoreboard scoreboard;
  string dir;
  string case_name;
  longint unsigned timeout_cycles;
  int accepted;
  int popped;

  // The netlist starts from X, so assertions wait for one clock edge in reset
  initial begin
    $assertoff;
    #1 rst_n = 0;
    #1 forever #1 clk = ~clk;
  end

  initial begin
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // The RTL build takes the sizes, the netlist has them built in
`ifdef PST_GATE_RTL
  pst_top #(
      .ARRAY_ROWS    (ARRAY_ROWS),
      .ARRAY_COLS    (ARRAY_COLS),
      .KERNEL_SAMPLES(KERNEL_SAMPLES),
      .KERNEL_LINES  (KERNEL_LINES),
      .SEARCH_RAMS   (SEARCH_RAMS),
      .REF_RAMS      (REF_RAMS)
  ) u_dut (
`else
  pst_top u_dut (
`endif
      .clk        (clk),
      .rst_n      (rst_n),
      .irq        (irq),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp)
  );

  pst_tb_apb_driver u_apb (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr)
  );

  pst_tb_axi_memory #(
      .AXI_ID_W(AXI_ID_W)
  ) u_memory (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp)
  );

  // Cycle count and watchdog
  always @(posedge clk) begin
    tb_cycle <= tb_cycle + 1;
    if (timeout_cycles != 0 && tb_cycle >= timeout_cycles)
      tb_fail($sformatf("watchdog: %0d cycles elapsed. %s. %s", tb_cycle, scoreboard.pending(),
                        u_memory.pending()));
  end

  // Pop every completion that LEVELS shows
  task automatic collect();
    logic [31:0] levels;
    logic [31:0] entry;

    u_apb.read(REG_LEVELS, levels);
    repeat (levels[11:8]) begin
      u_apb.pop_completion(entry);
      void'(scoreboard.completion(entry, tb_cycle));
      popped++;
    end
  endtask

  initial begin
    pst_tb_job job;
    bit refused;
    bit ok;
    int waited;

    config_h = new;
    memory = new;
    scoreboard = new;

    if (!$value$plusargs("dir=%s", dir)) tb_fail("no +dir=DIR given");
    if (!$value$plusargs("case=%s", case_name)) case_name = "tb_gate";
    config_h.load({dir, "/tb.cfg"});
    if (config_h.reset_enable || config_h.rerr_enable || config_h.werr_enable || config_h.pop_at_end)
      tb_fail("tb.cfg: resets, bus errors and held completions are left to the RTL testbench");
    memory.load({dir, "/memory.hex"});
    scoreboard.load_jobs({dir, "/jobs.txt"});
    scoreboard.load_expected({dir, "/expected.txt"});
    scoreboard.open_actual({dir, "/actual.txt"});
    void'($urandom(config_h.seed));
    timeout_cycles = config_h.timeout_cycles;
    u_memory.attach(config_h, memory, scoreboard);

    // Power-on reset, then identity. CONFIG reads the specification's full sizes in a reduced build
    // too, because the register takes them from the package.
    @(posedge clk);
    @(negedge clk);
    rst_n = 0;
    @(posedge clk);
    scoreboard.reset_applied();
    repeat (RESET_CYCLES - 1) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    u_apb.read_id_after_reset();
    u_apb.read_expect(REG_CONFIG, CONFIG_VALUE, "CONFIG");
    u_apb.read_expect(REG_STATUS, '0, "STATUS at reset");
    u_apb.write(REG_IRQ_ENABLE, 32'h1);

    // Every job fits the queue, so they are pushed at once
    foreach (scoreboard.jobs[i]) begin
      job = scoreboard.jobs[i];
      if (job.status == STATUS_REFUSED || job.status == STATUS_ABANDONED)
        tb_fail($sformatf("%s: only jobs that run are taken here", job.name()));
      u_apb.push_job(job, refused, ok);
      if (!ok || refused) tb_fail($sformatf("%s: push refused", job.name()));
      scoreboard.job_pushed(job);
      accepted++;
      if (accepted > QUEUE_DEPTH) tb_fail("more jobs than the queue holds");
    end

    while (popped < accepted) begin
      waited = 0;
      while (irq !== 1'b1 && waited < POLL_CYCLES) begin
        @(posedge clk);
        waited++;
      end
      collect();
      u_apb.write(REG_IRQ_STATUS, 32'h1);
    end

    // Idle at the end
    repeat (DRAIN_CYCLES) @(posedge clk);
    u_apb.read_expect(REG_LEVELS, '0, "LEVELS at the end");
    u_apb.read_expect(REG_STATUS, '0, "STATUS busy at the end", 32'h3);
    scoreboard.final_check();
    $display("PASS %s", case_name);
    $finish;
  end

endmodule
