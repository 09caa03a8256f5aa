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

  localparam logic [9:0] REG_CONTROL = 10'h008;
  localparam logic [9:0] STAGING_FIRST = 10'h040;

  // Wait states of an access set up in the first cycle after rst_n rises
  localparam int RELEASE_WAITS = 2;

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

  // In back-to-back mode every access keeps PSEL for the next one
  bit back_to_back = 0;

  // Wait states of the last access, and what the push rule needs of the access before it
  int last_waits = 0;
  bit previous_known = 0;
  bit previous_write = 0;
  logic [9:0] previous_address;
  longint unsigned previous_setup = 0;
  longint unsigned previous_end = 0;
  bit release_known = 0;
  longint unsigned release_cycle = 0;

  // Bus use
  longint unsigned access_count = 0;
  longint unsigned chained_count = 0;
  int largest_waits = 0;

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
    chained = 0;
    previous_known = 0;
  end

  always @(posedge rst_n) begin
    release_cycle = tb_cycle + 1;
    release_known = 1;
  end

  // A PSEL kept for a next access that did not start in the same time step drops one time unit
  // after the falling edge, well before the rising edge, so no setup phase goes out without an
  // access behind it. The clock's half period is longer than that unit.
  always @(negedge clk) begin
    #1;
    if (chained && !busy) begin
      apb_psel = 0;
      chained  = 0;
    end
  end

  always @(posedge clk)
    if (apb_psel === 1'b1 && !busy)
      tb_fail($sformatf("PSEL high at a rising edge with no APB access, last access to %03h",
                        access_address));

  function automatic void set_back_to_back(input bit on);
    back_to_back = on;
    if (!on && chained && !busy) begin
      apb_psel = 0;
      chained  = 0;
    end
  endfunction

  // The specification's wait states for an access set up in setup_cycle: two in the first cycle
  // after rst_n rises, counting down to none from its third cycle, and one for a push set up
  // directly after the access phase of a write at 0x040 or above
  function automatic int allowed_waits(input bit write, input logic [9:0] address,
                                       input logic [31:0] data);
    int allowed = 0;
    longint unsigned since_release;
    if (release_known && setup_cycle >= release_cycle) begin
      since_release = setup_cycle - release_cycle;
      if (since_release < longint'(RELEASE_WAITS)) allowed = RELEASE_WAITS - int'(since_release);
    end
    if (write && address[9:2] == REG_CONTROL[9:2] && data[0] && previous_known &&
        previous_write && previous_address >= STAGING_FIRST && setup_cycle == previous_setup + 2 &&
        allowed < 1)
      allowed = 1;
    return allowed;
  endfunction

  // Access phase from the falling edge after the setup, done at the rising edge with PREADY. The
  // allowance is taken after that falling edge, by which a release of rst_n in the setup's time
  // step has been seen.
  task automatic access_phase(input bit write, input logic [9:0] address, input logic [31:0] data,
                              output logic [31:0] read_data, output logic error,
                              output int waits);
    int allowed;
    waits = 0;
    @(negedge clk);
    apb_penable = 1;
    allowed = allowed_waits(write, address, data);

    @(posedge clk);
    while (apb_pready !== 1'b1) begin
      waits++;
      if (waits > allowed)
        tb_fail($sformatf(
                "APB %s of %03h set up in cycle %0d: PREADY low in access cycle %0d, the specification allows %0d wait states",
                write ? "write" : "read",
                address,
                setup_cycle,
                waits,
                allowed
                ));
      @(posedge clk);
    end
    read_data = apb_prdata;
    error = apb_pslverr;

    if (previous_known && setup_cycle == previous_end + 1) chained_count++;
    access_count++;
    if (waits > largest_waits) largest_waits = waits;
    last_waits = waits;
    previous_known = 1;
    previous_write = write;
    previous_address = address;
    previous_setup = setup_cycle;
    previous_end = setup_cycle + 1 + longint'(waits);
  endtask

  // Setup on a falling edge, access from the next one. The ignored address bits, PPROT and a
  // read's PWDATA carry random values.
  task automatic access (input bit write, input logic [9:0] address, input logic [31:0] data,
                         input logic [3:0] strobe, output logic [31:0] read_data,
                         output logic error, output int waits);
    bit keep = chain_next || back_to_back;
    busy = 1;
    access_address = address;
    access_start_cycle = tb_cycle;
    chain_next = 0;

    // An aimed access further ahead than the next cycle leaves the bus idle until then
    if (chained && setup_at > tb_cycle + 1) apb_psel = 0;
    if (!chained || setup_at > tb_cycle + 1) @(negedge clk);
    chained = 0;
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

    access_phase(write, address, data, read_data, error, waits);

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
    chained = 0;
    setup_cycle = tb_cycle + 1;
    apb_psel = 1;
    apb_penable = 0;
    apb_pwrite = write;
    apb_paddr = address;
    apb_pwdata = write ? value : $urandom;
    apb_pstrb = write ? 4'hF : 4'h0;
    apb_pprot = 3'h0;

    access_phase(write, address, value, data, error, waits);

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

  final
    $display("APB: %0d accesses, %0d set up right after the access before, at most %0d wait states",
             access_count, chained_count, largest_waits);

endmodule
