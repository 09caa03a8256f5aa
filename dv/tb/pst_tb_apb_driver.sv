// APB4 requester with register-level tasks
module pst_tb_apb_driver
  import pst_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic        apb_psel,
    output logic        apb_penable,
    output logic        apb_pwrite,
    output logic [ 7:0] apb_paddr,
    output logic [31:0] apb_pwdata,
    output logic [ 3:0] apb_pstrb,
    output logic [ 2:0] apb_pprot,
    input  logic [31:0] apb_prdata,
    input  logic        apb_pready,
    input  logic        apb_pslverr
);

  // Bumped by every reset so that tasks caught by it give up
  int unsigned epoch;
  bit busy;
  longint unsigned access_start_cycle;
  logic [7:0] access_addr;

  // Wait states of an access set up in the first cycle after rst_n rises
  localparam int RELEASE_WAITS = 2;

  // Setup cycle and wait states of the last access, and the bus use
  longint unsigned setup_cycle;
  int last_waits;
  bit previous_known;
  longint unsigned previous_end;
  longint unsigned release_cycle;
  bit release_known;
  longint unsigned access_count;
  longint unsigned chained_count;
  int largest_waits;

  // Staging registers as last written, for partial restaging
  logic [31:0] staged[8'h10:8'h38];
  bit staged_known;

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
    epoch++;
    busy = 0;
    apb_psel = 0;
    apb_penable = 0;
    foreach (staged[i]) staged[i] = '0;
    staged_known = 1;
    previous_known = 0;
  end

  always @(posedge rst_n) begin
    release_cycle = tb_cycle + 1;
    release_known = 1;
  end

  // Requests change on the falling edge, so they never race the design's sampling edge
  always @(negedge clk) begin
    if (!busy) begin
      apb_psel = 0;
      apb_penable = 0;
    end
  end

  // PREADY may be low only while rst_n is low and in the first two access cycles after its release,
  // so an access set up in the first cycle after the release has two wait states and every later
  // one none. An access cycle is labelled with the cycle that its rising edge ends.
  function automatic bit wait_allowed(input longint unsigned cycle);
    if (rst_n !== 1'b1) return 1;
    return release_known && cycle >= release_cycle && cycle <= release_cycle + longint'(RELEASE_WAITS);
  endfunction

  // Wait states are counted at each rising edge of the access phase, and one that is not allowed
  // fails at once
  task automatic count_waits(input int unsigned caller_epoch, input longint unsigned setup,
                             input string what, output int waits);
    waits = 0;
    while (!apb_pready && epoch == caller_epoch) begin
      waits++;
      if (!wait_allowed(setup + longint'(waits)))
        tb_fail($sformatf(
                "%s set up in cycle %0d: PREADY low in access cycle %0d, which the specification allows only in reset and two cycles after it",
                what,
                setup,
                waits
                ));
      @(posedge clk);
    end
    if (epoch != caller_epoch) return;
    if (previous_known && setup == previous_end + 1) chained_count++;
    access_count++;
    if (waits > largest_waits) largest_waits = waits;
    setup_cycle = setup;
    last_waits = waits;
    previous_known = 1;
    previous_end = setup + 1 + longint'(waits);
  endtask

  task automatic acquire(input int unsigned caller_epoch, output bit ok);
    while (busy && epoch == caller_epoch) @(posedge clk);
    ok = epoch == caller_epoch;
    if (ok) busy = 1;
  endtask

  // One transfer, returning just after the rising edge that completes it
  task automatic access (input bit write, input logic [7:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output logic slverr,
                         output bit ok);
    int unsigned caller_epoch = epoch;
    longint unsigned setup;
    int waits;

    acquire(caller_epoch, ok);
    if (!ok) return;
    access_start_cycle = tb_cycle;
    access_addr = addr;

    @(negedge clk);
    ok = epoch == caller_epoch;
    if (!ok) return;
    setup = tb_cycle + 1;
    apb_psel = 1;
    apb_penable = 0;
    apb_pwrite = write;
    apb_paddr = {addr[7:2], 2'($urandom)};
    apb_pwdata = write ? wdata : 32'($urandom);
    apb_pstrb = write ? strb : 4'h0;
    apb_pprot = 3'($urandom);

    @(negedge clk);
    ok = epoch == caller_epoch;
    if (!ok) return;
    apb_penable = 1;

    @(posedge clk);
    count_waits(caller_epoch, setup, $sformatf("APB %s of %02h", write ? "write" : "read", addr),
                waits);
    ok = epoch == caller_epoch;
    rdata = apb_prdata;
    slverr = apb_pslverr;
    if (ok) busy = 0;
  endtask

  task automatic write(input logic [7:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic slverr;
    bit ok;
    access (1, addr, data, strb, rdata, slverr, ok);
    if (ok && slverr !== 1'b0)
      tb_fail($sformatf("APB write %08h to %02h: PSLVERR seen", data, addr));
  endtask

  task automatic read(input logic [7:0] addr, output logic [31:0] data);
    logic slverr;
    bit   ok;
    access (0, addr, '0, '0, data, slverr, ok);
    if (ok && slverr !== 1'b0) tb_fail($sformatf("APB read of %02h: PSLVERR seen", addr));
  endtask

  task automatic read_expect(input logic [7:0] addr, input logic [31:0] expected, input string what,
                             input logic [31:0] mask = '1);
    logic [31:0] data;
    logic slverr;
    bit ok;
    access (0, addr, '0, '0, data, slverr, ok);
    if (!ok) return;
    if (slverr !== 1'b0) tb_fail($sformatf("APB read of %s (%02h): PSLVERR seen", what, addr));
    if ((data & mask) !== (expected & mask))
      tb_fail($sformatf(
              "APB read of %s (%02h): expected %08h, seen %08h (mask %08h)",
              what,
              addr,
              expected,
              data,
              mask
              ));
  endtask

  // Stage the job, writing only fields that differ
  task automatic stage_job(input pst_tb_job job, output bit ok);
    logic [31:0] value[8'h10:8'h38];
    logic [31:0] rdata;
    logic slverr;
    int unsigned caller_epoch = epoch;

    foreach (value[i]) value[i] = '0;
    value[REG_REF_BASE_LO] = job.ref_base[31:0];
    value[REG_REF_BASE_HI] = {24'h0, job.ref_base[39:32]};
    value[REG_SEARCH_BASE_LO] = job.search_base[31:0];
    value[REG_SEARCH_BASE_HI] = {24'h0, job.search_base[39:32]};
    value[REG_OUT_BASE_LO] = job.out_base[31:0];
    value[REG_OUT_BASE_HI] = {24'h0, job.out_base[39:32]};
    value[REG_PITCH] = job.pitch[31:0];
    value[REG_LINES] = 32'(job.lines);
    value[REG_SAMPLES] = 32'(job.samples);
    value[REG_THRESHOLD] = {16'h0, job.threshold};
    value[REG_TAG] = {24'h0, job.tag};

    for (int offset = REG_REF_BASE_LO; offset <= REG_TAG; offset += 4) begin
      if (staged_known && staged[offset] === value[offset]) continue;
      write(8'(offset), value[offset]);
      if (epoch != caller_epoch) break;
      staged[offset] = value[offset];
    end
    ok = epoch == caller_epoch;
  endtask

  // A push takes any data and strobes
  task automatic push(output bit refused, output bit ok, input logic [3:0] strobe = 4'hF,
                      input logic [31:0] data = 32'h1);
    logic [31:0] rdata;
    logic slverr;
    access (1, REG_PUSH, data, strobe, rdata, slverr, ok);
    refused = slverr;
  endtask

  task automatic push_job(input pst_tb_job job, output bit refused, output bit ok,
                          input logic [3:0] strobe = 4'hF);
    stage_job(job, ok);
    if (!ok) return;
    push(refused, ok, strobe);
  endtask

  task automatic pop_completion(output logic [31:0] entry);
    read(REG_COMPLETION, entry);
  endtask

  // First access after a reset. It starts on the edge where rst_n rises and must see exactly two
  // wait states.
  task automatic read_id_after_reset();
    longint unsigned setup = tb_cycle + 1;
    int waits;

    busy = 1;
    access_start_cycle = tb_cycle;
    access_addr = REG_ID;
    apb_psel = 1;
    apb_penable = 0;
    apb_pwrite = 0;
    apb_paddr = REG_ID;
    apb_pstrb = 4'h0;
    apb_pprot = 3'h0;

    @(negedge clk);
    apb_penable = 1;
    @(posedge clk);
    count_waits(epoch, setup, "APB read of ID after reset", waits);
    if (apb_prdata !== ID_VALUE || apb_pslverr !== 1'b0)
      tb_fail($sformatf(
              "APB read of ID after reset: expected %08h, seen %08h with PSLVERR %b",
              ID_VALUE,
              apb_prdata,
              apb_pslverr
              ));
    if (waits != 2)
      tb_fail($sformatf(
              "APB read of ID after reset: expected completion in the third access cycle, seen in cycle %0d",
              waits + 1
              ));
    busy = 0;
  endtask

  // A write as the first access after a reset, started on the edge where rst_n rises. It must see
  // two wait states like the read above and then complete normally.
  task automatic write_after_reset(input logic [7:0] addr, input logic [31:0] data);
    longint unsigned setup = tb_cycle + 1;
    int waits;

    busy = 1;
    access_start_cycle = tb_cycle;
    access_addr = addr;
    apb_psel = 1;
    apb_penable = 0;
    apb_pwrite = 1;
    apb_paddr = addr;
    apb_pwdata = data;
    apb_pstrb = 4'hF;
    apb_pprot = 3'h0;

    @(negedge clk);
    apb_penable = 1;
    @(posedge clk);
    count_waits(epoch, setup, $sformatf("APB write of %02h after reset", addr), waits);
    if (apb_pslverr !== 1'b0)
      tb_fail($sformatf("APB write of %02h after reset: PSLVERR seen", addr));
    if (waits != 2)
      tb_fail($sformatf(
              "APB write of %02h after reset: expected completion in the third access cycle, seen in cycle %0d",
              addr,
              waits + 1
              ));
    busy = 0;
  endtask

  final
    $display("APB: %0d accesses, %0d set up right after the access before, at most %0d wait states",
             access_count, chained_count, largest_waits);

  function string pending();
    if (!busy) return "APB idle";
    return $sformatf("APB access to %02h waiting since cycle %0d", access_addr, access_start_cycle);
  endfunction

endmodule
