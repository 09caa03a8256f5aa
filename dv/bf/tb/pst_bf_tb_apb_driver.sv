// APB4 requester of the beamformer testbench
module pst_bf_tb_apb_driver
  import pst_bf_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic        apb_psel,
    output logic        apb_penable,
    output logic        apb_pwrite,
    output logic [ 9:0] apb_paddr,
    output logic [31:0] apb_pwdata,
    output logic [ 3:0] apb_pstrb,
    output logic [ 2:0] apb_pprot,
    input  logic [31:0] apb_prdata,
    input  logic        apb_pready,
    input  logic        apb_pslverr
);

  // Access cycles before a missing PREADY fails the test
  localparam int WAIT_LIMIT = 64;

  bit busy = 0;
  logic [9:0] access_address;
  longint unsigned access_start_cycle;

  // Cycle of the last setup phase, and the setup cycle wanted for the next access (0 for the
  // next free one). An access chained to the one before starts its setup right after that
  // one's access phase, with PSEL kept high.
  longint unsigned setup_cycle = 0;
  longint unsigned setup_at = 0;
  bit chain_next = 0;
  bit chained = 0;

  initial begin
    apb_psel = 0;
    apb_penable = 0;
    apb_pwrite = 0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
  end

  always @(negedge rst_n) begin
    apb_psel = 0;
    apb_penable = 0;
  end

  // Setup on a falling edge, access from the next one, done at the edge with PREADY. The ignored
  // address bits, PPROT and a read's PWDATA carry random values.
  task automatic access (input bit write, input logic [9:0] address, input logic [31:0] data,
                         input logic [3:0] strobe, output logic [31:0] read_data,
                         output logic error, output int waits);
    bit keep = chain_next;
    busy = 1;
    access_address = address;
    access_start_cycle = tb_cycle;
    waits = 0;
    chain_next = 0;

    if (!chained) @(negedge clk);
    if (setup_at != 0) begin
      if (tb_cycle + 1 > setup_at)
        tb_fail($sformatf("APB access aimed at cycle %0d, which had passed at cycle %0d",
                          setup_at, tb_cycle + 1));
      while (tb_cycle + 1 < setup_at) @(negedge clk);
      setup_at = 0;
    end
    setup_cycle = tb_cycle + 1;
    apb_psel = 1;
    apb_penable = 0;
    apb_pwrite = write;
    apb_paddr = {address[9:2], 2'($urandom)};
    apb_pwdata = write ? data : $urandom;
    apb_pstrb = write ? strobe : 4'h0;
    apb_pprot = 3'($urandom);

    @(negedge clk);
    apb_penable = 1;

    @(posedge clk);
    while (apb_pready !== 1'b1) begin
      waits++;
      if (waits > WAIT_LIMIT)
        tb_fail($sformatf(
                "APB %s of %03h: PREADY low for %0d access cycles",
                write ? "write" : "read",
                address,
                waits
                ));
      @(posedge clk);
    end
    read_data = apb_prdata;
    error = apb_pslverr;

    @(negedge clk);
    if (!keep) apb_psel = 0;
    apb_penable = 0;
    chained = keep;
    busy = 0;
    tb_progress();
  endtask

  task automatic write(input logic [9:0] address, input logic [31:0] data, input logic [3:0] strobe,
                       output logic error);
    logic [31:0] read_data;
    int waits;
    access (1, address, data, strobe, read_data, error, waits);
  endtask

  task automatic read(input logic [9:0] address, output logic [31:0] data);
    logic error;
    int   waits;
    access (0, address, '0, '0, data, error, waits);
    if (error !== 1'b0) tb_fail($sformatf("APB read of %03h: PSLVERR %b", address, error));
  endtask

  // Called just after the falling edge where rst_n rose, so the setup phase is the first cycle
  // after the release
  task automatic first_after_reset(input bit write, input logic [9:0] address,
                                   input logic [31:0] value, output logic [31:0] data,
                                   output logic error, output int waits);
    busy = 1;
    access_address = address;
    access_start_cycle = tb_cycle;
    waits = 0;
    chained = 0;
    setup_cycle = tb_cycle + 1;
    apb_psel = 1;
    apb_penable = 0;
    apb_pwrite = write;
    apb_paddr = address;
    apb_pwdata = write ? value : $urandom;
    apb_pstrb = write ? 4'hF : 4'h0;
    apb_pprot = 3'h0;

    @(negedge clk);
    apb_penable = 1;

    @(posedge clk);
    while (apb_pready !== 1'b1) begin
      waits++;
      if (waits > WAIT_LIMIT)
        tb_fail($sformatf(
                "APB access to %03h after reset: PREADY low for %0d access cycles", address, waits));
      @(posedge clk);
    end
    data  = apb_prdata;
    error = apb_pslverr;

    @(negedge clk);
    apb_psel = 0;
    apb_penable = 0;
    busy = 0;
    tb_progress();
  endtask

  function automatic string pending();
    if (!busy) return "APB idle";
    return $sformatf(
        "APB access to %03h waiting since cycle %0d", access_address, access_start_cycle
    );
  endfunction

endmodule
