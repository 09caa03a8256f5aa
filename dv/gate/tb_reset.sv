// Reset from an unknown start: every control output must be known once reset ends
module tb_reset #(
    parameter int unsigned ARRAY_ROWS     = pst_pkg::ARRAY_ROWS,
    parameter int unsigned ARRAY_COLS     = pst_pkg::ARRAY_COLS,
    parameter int unsigned KERNEL_SAMPLES = pst_pkg::KERNEL_SAMPLES,
    parameter int unsigned KERNEL_LINES   = pst_pkg::KERNEL_LINES,
    parameter int unsigned SEARCH_RAMS    = pst_pkg::SEARCH_RAMS,
    parameter int unsigned REF_RAMS       = pst_pkg::REF_RAMS
);

  localparam int UNRESET_CYCLES = 4;
  localparam int RESET_CYCLES = 5;
  localparam int WATCH_CYCLES = 200;

  logic clk = 0;
  logic rst_n = 1;

  `include "pst_tb_harness.svh"

  // Control outputs, and with +watch_data also outputs that reset need not set, to show that the
  // check does report an unknown
  logic [7:0] controls;
  logic [167:0] data;
  bit watch_data;
  bit watching;
  int unknown_cycles;

  assign controls = {
    irq, apb_pready, apb_pslverr, axi_arvalid, axi_rready, axi_awvalid, axi_wvalid, axi_bready
  };
  assign data = {axi_araddr, axi_wdata};

  always @(posedge clk) begin
    if (watching && ($isunknown(controls) || watch_data && $isunknown(data))) begin
      unknown_cycles++;
      if (unknown_cycles <= 10)
        $display("FAIL unknown output after reset: irq %b pready %b pslverr %b arvalid %b rready %b awvalid %b wvalid %b bready %b%s",
                 irq, apb_pready, apb_pslverr, axi_arvalid, axi_rready, axi_awvalid, axi_wvalid,
                 axi_bready, watch_data ? $sformatf(" araddr %h wdata %h", axi_araddr, axi_wdata) : "");
    end
  end

  // Clock edges with the reset high first, so the flops hold X when reset arrives
  initial begin
    watch_data = $test$plusargs("watch_data");
    forever #1 clk = ~clk;
  end

  initial begin
    repeat (UNRESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    watching = 1;
    repeat (WATCH_CYCLES) @(posedge clk);
    @(negedge clk);
    if (unknown_cycles != 0)
      $fatal(1, "%0d of %0d cycles after reset had an unknown output", unknown_cycles, WATCH_CYCLES);
    $display("PASS tb_reset");
    $finish;
  end

endmodule
