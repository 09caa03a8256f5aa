// Reset of the beamformer's netlist from an unknown start: every control output known after reset
module tb_bf_reset;

  localparam int UNRESET_CYCLES = 4;
  localparam int RESET_CYCLES = 5;
  localparam int WATCH_CYCLES = 200;

  logic clk = 0;
  logic rst_n = 1;
  logic irq;

  logic apb_psel = 0;
  logic apb_penable = 0;
  logic apb_pwrite = 0;
  logic [9:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  logic axi_arvalid;
  logic axi_arready = 1;
  logic [3:0] axi_arid;
  logic [39:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_rvalid = 0;
  logic axi_rready;
  logic [3:0] axi_rid = '0;
  logic [127:0] axi_rdata = '0;
  logic [1:0] axi_rresp = '0;
  logic axi_rlast = 0;
  logic axi_awvalid;
  logic axi_awready = 1;
  logic [3:0] axi_awid;
  logic [39:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_wvalid;
  logic axi_wready = 1;
  logic [127:0] axi_wdata;
  logic [15:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid = 0;
  logic axi_bready;
  logic [3:0] axi_bid = '0;
  logic [1:0] axi_bresp = '0;

  pst_bf_top u_dut (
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

  // Control outputs, and with +watch_data also the write data and read address, which reset need
  // not set, to show that the check does see an unknown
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
        $display(
            "FAIL unknown output after reset: irq %b pready %b pslverr %b arvalid %b rready %b awvalid %b wvalid %b bready %b%s",
            irq,
            apb_pready,
            apb_pslverr,
            axi_arvalid,
            axi_rready,
            axi_awvalid,
            axi_wvalid,
            axi_bready,
            watch_data ? $sformatf(
                " araddr %h wdata %h", axi_araddr, axi_wdata
            ) : ""
        );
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
      $fatal(
          1, "%0d of %0d cycles after reset had an unknown output", unknown_cycles, WATCH_CYCLES
      );
    $display("PASS tb_bf_reset");
    $finish;
  end

endmodule
