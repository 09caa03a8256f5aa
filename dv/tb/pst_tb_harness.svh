// Ports of pst_top with the design and its bus partners, included by the RTL and netlist testbenches

  localparam int unsigned AXI_ID_W = pst_pkg::AXI_ID_W;

  logic                irq;

  logic                apb_psel;
  logic                apb_penable;
  logic                apb_pwrite;
  logic [         7:0] apb_paddr;
  logic [        31:0] apb_pwdata;
  logic [         3:0] apb_pstrb;
  logic [         2:0] apb_pprot;
  logic [        31:0] apb_prdata;
  logic                apb_pready;
  logic                apb_pslverr;

  logic                axi_arvalid;
  logic                axi_arready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [        39:0] axi_araddr;
  logic [         7:0] axi_arlen;
  logic [         2:0] axi_arsize;
  logic [         1:0] axi_arburst;
  logic [         3:0] axi_arcache;
  logic [         2:0] axi_arprot;
  logic                axi_rvalid;
  logic                axi_rready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [       127:0] axi_rdata;
  logic [         1:0] axi_rresp;
  logic                axi_rlast;
  logic                axi_awvalid;
  logic                axi_awready;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [        39:0] axi_awaddr;
  logic [         7:0] axi_awlen;
  logic [         2:0] axi_awsize;
  logic [         1:0] axi_awburst;
  logic [         3:0] axi_awcache;
  logic [         2:0] axi_awprot;
  logic                axi_wvalid;
  logic                axi_wready;
  logic [       127:0] axi_wdata;
  logic [        15:0] axi_wstrb;
  logic                axi_wlast;
  logic                axi_bvalid;
  logic                axi_bready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [         1:0] axi_bresp;

  // The RTL at a reduced size takes the sizes of the testbench, a netlist has them built in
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

  // Bus partners, idle until a test attaches the memory and starts accesses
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
