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

  localparam int RESET_CYCLES = 5;
  localparam int POLL_CYCLES = 256;
  localparam int DRAIN_CYCLES = 200;

  logic clk = 0;
  logic rst_n = 1;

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

  `include "pst_tb_harness.svh"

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
