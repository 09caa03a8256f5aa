// Script-driven top-level testbench of pst_bf_top
module tb_bf_top
  import pst_bf_tb_pkg::*;
#(
    parameter int unsigned ELEMENTS = 128,
    parameter int unsigned BAND_SAMPLES = 256,
    parameter int unsigned WINDOW_WORDS = 32,
    parameter int unsigned MAX_LINES = 192,
    parameter int unsigned MAX_SAMPLES = 2048
);

  localparam int unsigned AXI_ID_W = 4;
  localparam int HALF_PERIOD = 5;
  localparam int POWER_ON_RESET_CYCLES = 8;
  localparam int FIRST_ACCESS_RESET_CYCLES = 4;
  localparam int START_IDLE_CYCLES = 200;
  localparam longint unsigned WATCHDOG_CYCLES = 200_000;
  localparam logic [9:0] REG_CONTROL = 10'h008;
  localparam longint AIM_LEAD_CYCLES = 4;
  localparam longint unsigned EVENT_LIMIT_CYCLES = 4000;
  localparam int AR_HISTORY = 16;

  logic clk = 0;
  logic rst_n = 1;
  logic irq;

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [9:0] apb_paddr;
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

  pst_bf_tb_memory memory_h;
  string dir;
  string case_name;
  string script_lines[$];
  int script_numbers[$];
  int completions_fd;
  int timing_fd;
  int traffic_fd = 0;
  longint unsigned watchdog_cycles = WATCHDOG_CYCLES;
  longint unsigned command_limit = WATCHDOG_CYCLES;
  string command_text = "none";
  int command_number = 0;
  longint unsigned last_token_cycles = 0;
  longint unsigned clocked_start = 0;
  bit reset_seen = 0;

  // Port events for aimed accesses
  logic arvalid_q = 0;
  logic irq_q = 0;
  longint unsigned ar_rise_cycles[$];
  longint unsigned irq_rise_cycle = 0;
  longint unsigned irq_fall_cycle = 0;
  longint unsigned held_cycle = 0;
  longint unsigned ar_handshakes = 0;
  longint unsigned aw_handshakes = 0;
  longint unsigned r_handshakes = 0;
  longint unsigned w_handshakes = 0;
  longint unsigned b_handshakes = 0;
  longint unsigned completions_logged = 0;

  // The R beat of a job's first read error, after which no new read burst may be presented from
  // its second cycle on until the completion is posted, and the source an aim releases: the held
  // write response (b), the read data channel held off since (r), or both in one cycle (rb)
  longint unsigned read_error_cycle = 0;
  bit read_error_seen = 0;
  logic ar_fired_q = 0;
  longint unsigned completions_seen = 0;
  string aim_release = "b";
  longint unsigned aimed_read_error_cycle = 0;

  // Handshakes counted from a point the script sets, and the cycle of the one it waited for last
  longint unsigned handshake_base[string];
  longint unsigned handshake_last_cycle[string];
  longint unsigned event_cycle = 0;
  bit event_known = 0;

  // The aimed write response's cycle, the completion's posting after it and the first AR after a
  // job's start condition, the latter two measured by the calibrate commands
  longint unsigned aim_cycle = 0;
  longint post_latency = 0;
  longint start_latency = 0;
  bit post_known = 0;
  bit start_known = 0;

  // Random start: rst_n falls at time 1, so every asynchronous reset sees an edge, and the
  // assertions wait for one rising clock edge in reset. A script that begins with clocked_start
  // runs the clock with rst_n high first, and the assertions wait for the release. The script is
  // read at time 0, before either block looks at it.
  initial begin
    $assertoff;
    #1;
    if (clocked_start == 0) rst_n = 0;
    forever #HALF_PERIOD clk = ~clk;
  end

  initial begin
    #1;
    if (clocked_start == 0) begin
      @(posedge clk);
      @(negedge clk);
      $asserton;
    end
  end

  pst_bf_top #(
      .ELEMENTS    (ELEMENTS),
      .BAND_SAMPLES(BAND_SAMPLES),
      .WINDOW_WORDS(WINDOW_WORDS),
      .MAX_LINES   (MAX_LINES),
      .MAX_SAMPLES (MAX_SAMPLES)
  ) u_dut (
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

  pst_bf_tb_apb_driver u_apb (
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

  pst_bf_tb_axi_memory #(
      .AXI_ID_W(AXI_ID_W)
  ) u_memory (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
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

  pst_bf_tb_cover u_cover (
      .clk        (clk),
      .rst_n      (rst_n),
      .irq        (irq),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .axi_bresp  (axi_bresp)
  );

  // Cycle count, port events and watchdog. Events are labelled with the cycle they were sampled
  // in, which is also the label of an APB setup phase sampled at the same edge.
  always @(posedge clk) begin
    tb_cycle++;
    if (axi_arvalid === 1'b1 && arvalid_q !== 1'b1) begin
      ar_rise_cycles.push_back(tb_cycle);
      if (ar_rise_cycles.size() > AR_HISTORY) void'(ar_rise_cycles.pop_front());
    end
    if (irq === 1'b1 && irq_q !== 1'b1) irq_rise_cycle = tb_cycle;
    if (irq === 1'b0 && irq_q === 1'b1) irq_fall_cycle = tb_cycle;
    if (axi_bvalid === 1'b1 && axi_bready === 1'b1 && u_memory.held_presented) held_cycle = tb_cycle;
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1) begin
      ar_handshakes++;
      handshake_last_cycle["ar"] = tb_cycle;
    end
    if (axi_awvalid === 1'b1 && axi_awready === 1'b1) begin
      aw_handshakes++;
      handshake_last_cycle["aw"] = tb_cycle;
    end
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1) begin
      r_handshakes++;
      handshake_last_cycle["r"] = tb_cycle;
    end
    if (axi_wvalid === 1'b1 && axi_wready === 1'b1) begin
      w_handshakes++;
      handshake_last_cycle["w"] = tb_cycle;
    end
    if (axi_bvalid === 1'b1 && axi_bready === 1'b1) begin
      b_handshakes++;
      handshake_last_cycle["b"] = tb_cycle;
    end
    log_traffic();
    check_read_stop();
    arvalid_q = axi_arvalid;
    irq_q = irq;
    if (pst_bf_probe_pkg::token_cycles != last_token_cycles) begin
      last_token_cycles = pst_bf_probe_pkg::token_cycles;
      tb_progress();
    end
    if (tb_cycle > tb_progress_cycle + command_limit)
      tb_fail($sformatf(
              "watchdog: no APB transfer, AXI handshake or token for %0d cycles, in '%s' (script line %0d). %s. %s",
              command_limit,
              command_text,
              command_number,
              u_apb.pending(),
              u_memory.pending()
              ));
  end

  // Every read and write address in handshake order, with each posted completion and each reset,
  // for the checker's traffic rules
  function automatic void log_traffic();
    if (traffic_fd == 0 || !reset_seen) return;
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1)
      $fdisplay(traffic_fd, "ar %h %0d %0d", axi_araddr, axi_arlen, tb_cycle);
    if (axi_awvalid === 1'b1 && axi_awready === 1'b1)
      $fdisplay(traffic_fd, "aw %h %0d %0d", axi_awaddr, axi_awlen, tb_cycle);
    if (pst_bf_probe_pkg::completions != completions_logged) begin
      completions_logged = pst_bf_probe_pkg::completions;
      $fdisplay(traffic_fd, "done %0d", tb_cycle);
    end
  endfunction

  // The probe counts from the first reset on, so what it saw of the random start state is dropped
  always @(negedge rst_n) begin
    if (traffic_fd != 0) $fdisplay(traffic_fd, "reset %0d", tb_cycle);
    read_error_seen = 0;
    if (!reset_seen) begin
      pst_bf_probe_pkg::restart();
      last_token_cycles = 0;
      completions_logged = 0;
      completions_seen = 0;
    end
    reset_seen = 1;
  end

  // A new read burst is one presented after a cycle with ARVALID low or with an AR handshake
  function automatic void check_read_stop();
    bit new_burst = axi_arvalid === 1'b1 && (arvalid_q !== 1'b1 || ar_fired_q);
    if (pst_bf_probe_pkg::completions != completions_seen) begin
      completions_seen = pst_bf_probe_pkg::completions;
      read_error_seen = 0;
    end
    if (new_burst && read_error_seen && tb_cycle >= read_error_cycle + 2)
      tb_fail($sformatf("read burst at %h presented in cycle %0d after the read error in cycle %0d",
                        axi_araddr, tb_cycle, read_error_cycle));
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rresp !== 2'b00) begin
      if (!read_error_seen) read_error_cycle = tb_cycle;
      read_error_seen = 1;
      if (aimed_read_error_cycle == 0) aimed_read_error_cycle = tb_cycle;
    end
    ar_fired_q = axi_arvalid === 1'b1 && axi_arready === 1'b1;
  endfunction

  function automatic string base_name(string path);
    int last = path.len() - 1;
    while (last > 0 && path[last] == "/") last--;
    for (int i = last; i >= 0; i--) if (path[i] == "/") return path.substr(i + 1, last);
    return path.substr(0, last);
  endfunction

  function automatic void script_fail(string message);
    tb_fail($sformatf("script line %0d '%s': %s", command_number, command_text, message));
  endfunction

  function automatic logic [63:0] hex_argument(token_list_t tokens, int index);
    logic [63:0] value;
    if (index >= tokens.size() || !parse_hex(tokens[index], value))
      script_fail($sformatf("argument %0d must be a hex number", index));
    return value;
  endfunction

  function automatic longint unsigned decimal_argument(token_list_t tokens, int index);
    longint unsigned value;
    if (index >= tokens.size() || !parse_decimal(tokens[index], value))
      script_fail($sformatf("argument %0d must be a decimal number", index));
    return value;
  endfunction

  function automatic void expect_arguments(token_list_t tokens, int count);
    if (tokens.size() != count + 1)
      script_fail($sformatf("expected %0d arguments, seen %0d", count, tokens.size() - 1));
  endfunction

  function automatic void load_script(string path);
    int fd;
    string line;
    int number = 0;
    fd = $fopen(path, "r");
    if (fd == 0) tb_fail($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    ) != 0) begin
      number++;
      if (split(line).size() == 0) continue;
      script_lines.push_back(line);
      script_numbers.push_back(number);
    end
    $fclose(fd);
  endfunction

  // Reset asserted and released away from both clock edges, at a random point of the cycle
  task automatic random_phase();
    int offset = 1 + int'($urandom % (2 * HALF_PERIOD - 1));
    if (offset == HALF_PERIOD) offset++;
    @(posedge clk);
    #(offset);
  endtask

  task automatic apply_reset(input longint unsigned cycles);
    random_phase();
    rst_n = 0;
    for (longint unsigned i = 0; i < cycles; i++) @(posedge clk);
    random_phase();
    rst_n = 1;
  endtask

  // Power-on from a random state with the clock running: rst_n high for clocked_start edges, then
  // a reset, the assertions on from the release, and the block idle before the script's first
  // step
  task automatic clocked_power_on();
    for (longint unsigned i = 0; i < clocked_start; i++) @(posedge clk);
    tb_info($sformatf("reset asserted after %0d clock edges from the random start state",
                      clocked_start));
    @(negedge clk);
    rst_n = 0;
    for (int i = 0; i < POWER_ON_RESET_CYCLES; i++) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    $asserton;
    for (int i = 0; i < START_IDLE_CYCLES; i++) @(posedge clk);
  endtask

  task automatic reset_then_first_access();
    @(negedge clk);
    rst_n = 0;
    repeat (FIRST_ACCESS_RESET_CYCLES) @(posedge clk);
    release_then_access(0, REG_ID, '0);
  endtask

  // rst_n rises at a falling edge and an access starts in the first cycle after it: an ID read,
  // or a write that the script's later steps depend on
  task automatic release_then_access(input bit write, input logic [9:0] address,
                                     input logic [31:0] value);
    logic [31:0] data;
    logic error;
    int waits;

    @(negedge clk);
    rst_n = 1;
    u_apb.first_after_reset(write, address, value, data, error, waits);
    if (!write && (data !== ID_VALUE || error !== 1'b0))
      script_fail($sformatf("ID read %08h with PSLVERR %b, expected %08h", data, error, ID_VALUE));
    if (write && error !== 1'b0) script_fail("the first write after reset ended with PSLVERR");
    if (waits != 2)
      script_fail($sformatf(
                  "the access that starts in the first cycle after reset completed in access cycle %0d, expected 3",
                  waits + 1
                  ));
  endtask

  // Reset as soon as the count-th AR or AW handshake from now has happened, while that traffic
  // is still in flight, then release it with an access in the first cycle after
  task automatic reset_on_traffic(input string kind, input longint unsigned count,
                                  input longint unsigned cycles, input bit write,
                                  input logic [9:0] address, input logic [31:0] value);
    longint unsigned target;
    longint unsigned start = tb_cycle;
    case (kind)
      "ar": target = ar_handshakes + count;
      "aw": target = aw_handshakes + count;
      "now": target = 0;
      default: script_fail("the traffic must be ar, aw or now");
    endcase
    if (kind == "ar") while (ar_handshakes < target) wait_event_cycle(start, "AR handshakes");
    if (kind == "aw") while (aw_handshakes < target) wait_event_cycle(start, "AW handshakes");
    @(negedge clk);
    if (kind == "ar" && u_memory.reads_in_flight() == 0)
      script_fail("no read burst in flight when the reset asserts");
    if (kind == "aw" && u_memory.writes_in_flight() == 0)
      script_fail("no write burst in flight when the reset asserts");
    tb_info($sformatf("reset with %0d read and %0d write bursts in flight",
                      u_memory.reads_in_flight(), u_memory.writes_in_flight()));
    rst_n = 0;
    for (longint unsigned i = 0; i < cycles; i++) @(posedge clk);
    release_then_access(write, address, value);
  endtask

  task automatic wait_event_cycle(input longint unsigned start, input string what);
    @(negedge clk);
    if (tb_cycle - start > command_limit)
      script_fail($sformatf("%s did not come within %0d cycles", what, command_limit));
  endtask

  // Aimed accesses. The held write response goes out in cycle Y, chosen a few cycles ahead, and
  // the access's setup phase lies at Y plus the offset, where "post" stands for the measured
  // cycles from the last write response to the completion's posting.
  function automatic longint aim_offset(string text);
    longint unsigned value;
    bit negative = 0;
    longint offset = 0;
    string rest = text;
    if (rest.len() >= 4 && rest.substr(0, 3) == "post") begin
      if (!post_known) script_fail("post offset used before calibrate_post");
      offset = post_latency;
      rest = rest.len() > 4 ? rest.substr(4, rest.len() - 1) : "";
    end
    if (rest.len() == 0) return offset;
    if (rest[0] == "-" || rest[0] == "+") begin
      negative = rest[0] == "-";
      rest = rest.substr(1, rest.len() - 1);
    end
    if (!parse_decimal(rest, value)) script_fail($sformatf("bad aim offset '%s'", text));
    return negative ? offset - longint'(value) : offset + longint'(value);
  endfunction

  function automatic bit releases_b();
    return aim_release == "b" || aim_release == "rb";
  endfunction

  function automatic bit releases_r();
    return aim_release == "r" || aim_release == "rb";
  endfunction

  task automatic aim_response(output longint unsigned target);
    longint unsigned start = tb_cycle;
    if (releases_b())
      while (!u_memory.held_ready) wait_event_cycle(start, "the held write response");
    @(negedge clk);
    target = tb_cycle + AIM_LEAD_CYCLES;
    release_at(target);
  endtask

  // Called at a falling edge at least three cycles ahead of the target
  task automatic release_at(input longint unsigned target);
    held_cycle = 0;
    aim_cycle = target;
    // The memory presents the first R beat after the hold ends, labelled by its handshake cycle
    if (releases_r()) begin
      aimed_read_error_cycle = 0;
      u_memory.r_blocked_until = target + u_memory.cycle - tb_cycle;
    end
    if (releases_b())
      fork
        begin
          while (tb_cycle + 2 < target) @(negedge clk);
          u_memory.release_held = 1;
        end
      join_none
  endtask

  task automatic check_aim(input longint unsigned target);
    longint unsigned start = tb_cycle;
    if (releases_b()) begin
      while (held_cycle == 0) wait_event_cycle(start, "the released write response");
      if (held_cycle != target)
        script_fail($sformatf("the held write response went out in cycle %0d, aimed at %0d",
                              held_cycle, target));
    end
    if (releases_r()) begin
      while (aimed_read_error_cycle == 0) wait_event_cycle(start, "the released read error");
      if (aimed_read_error_cycle != target)
        script_fail($sformatf("the read error beat came in cycle %0d, aimed at %0d",
                              aimed_read_error_cycle, target));
    end
    aim_release = "b";
    $fdisplay(timing_fd, "aim %0d %0d", target, u_apb.setup_cycle);
    $fflush(timing_fd);
  endtask

  task automatic aimed_access(input token_list_t tokens);
    longint unsigned target;
    longint offset = aim_offset(tokens[1]);
    string kind = tokens[2];
    logic [31:0] data;
    logic [31:0] overflow;
    logic [31:0] saturated;
    logic error;
    int waits;

    if (offset < -(AIM_LEAD_CYCLES - 3)) script_fail("aim offsets below -1 are not supported");
    if (kind == "pop") begin
      expect_arguments(tokens, 2);
      u_apb.read(REG_COMPLETION_OVERFLOW, overflow);
      u_apb.read(REG_COMPLETION_SATURATED, saturated);
    end
    aim_response(target);
    if (kind != "none") begin
      u_apb.setup_at = longint'(target) + offset;
      case (kind)
        "write", "write_refused": begin
          expect_arguments(tokens, 4);
          apb_write(10'(hex_argument(tokens, 3)), 32'(hex_argument(tokens, 4)), 4'hF,
                    kind == "write_refused");
        end
        "read": begin
          expect_arguments(tokens, 5);
          apb_read_expect(10'(hex_argument(tokens, 3)), 32'(hex_argument(tokens, 4)),
                          32'(hex_argument(tokens, 5)));
        end
        "pop": begin
          u_apb.read(REG_COMPLETION, data);
          log_completion(data, overflow, saturated);
        end
        default: script_fail("aimed access must be write, write_refused, read, pop or none");
      endcase
      if (u_apb.setup_cycle != longint'(target) + offset)
        script_fail($sformatf("setup phase in cycle %0d, aimed at %0d", u_apb.setup_cycle,
                              longint'(target) + offset));
    end else begin
      expect_arguments(tokens, 2);
    end
    check_aim(target);
  endtask

  // Handshake counts from here on, for wait_handshakes
  function automatic void count_from();
    string channels[5] = '{"ar", "r", "aw", "w", "b"};
    foreach (channels[i]) handshake_base[channels[i]] = channel_handshakes(channels[i]);
  endfunction

  // Wait for the count-th handshake of a channel since count_from and keep its cycle for the
  // accesses placed after it. Only the latest handshake is remembered, so the wanted one may have
  // passed only if no other came after it. A gap fails the wait unless the handshake came exactly
  // that many cycles after the one waited for before.
  task automatic wait_handshakes(input string channel, input longint unsigned count,
                                 input longint gap);
    longint unsigned start = tb_cycle;
    longint unsigned target;
    longint unsigned previous = event_cycle;
    if (!handshake_base.exists(channel)) script_fail("wait_handshakes needs count_from");
    target = handshake_base[channel] + count;
    if (channel_handshakes(channel) > target)
      script_fail($sformatf("%s handshake %0d since count_from has already passed", channel, count));
    while (channel_handshakes(channel) < target)
      wait_event_cycle(start, $sformatf("%s handshake %0d since count_from", channel, count));
    event_cycle = handshake_last_cycle[channel];
    if (gap >= 0 && event_known && event_cycle != previous + longint'(gap))
      script_fail($sformatf("%s handshake in cycle %0d, %0d cycles after the one before, expected %0d",
                            channel, event_cycle, event_cycle - previous, gap));
    event_known = 1;
    tb_info($sformatf("%s handshake %0d since count_from in cycle %0d", channel, count, event_cycle));
    $fdisplay(timing_fd, "event %s %0d %0d", channel, count, event_cycle);
    $fflush(timing_fd);
  endtask

  // at OFFSET RELEASE ACCESS: release the held write response (b), the held read data channel (r),
  // both (rb) or nothing (none) so that the handshake falls in the waited-for cycle plus the offset,
  // and set the access up in that cycle. The access is none, write ADDR DATA or read ADDR EXPECT
  // MASK.
  task automatic event_access(input token_list_t tokens);
    longint unsigned target;
    longint offset;
    string kind;
    if (tokens.size() < 4) script_fail("at needs an offset, a release and an access");
    if (!event_known) script_fail("at needs wait_handshakes before it");
    offset = aim_offset(tokens[1]);
    if (tokens[2] != "none" && tokens[2] != "b" && tokens[2] != "r" && tokens[2] != "rb")
      script_fail("at releases none, b, r or rb");
    kind = tokens[3];
    target = longint'(event_cycle) + offset;
    aim_release = tokens[2];
    if (aim_release != "none") begin
      @(negedge clk);
      while (releases_b() && !u_memory.held_ready && tb_cycle + 3 <= target) @(negedge clk);
      if (releases_b() && !u_memory.held_ready)
        script_fail($sformatf("no held write response ready in time for cycle %0d", target));
      if (tb_cycle + 3 > target)
        script_fail($sformatf("release aimed at cycle %0d, too close to cycle %0d", target,
                              tb_cycle));
      release_at(target);
    end
    case (kind)
      "none": expect_arguments(tokens, 3);
      "write": begin
        expect_arguments(tokens, 5);
        u_apb.setup_at = target;
        apb_write(10'(hex_argument(tokens, 4)), 32'(hex_argument(tokens, 5)), 4'hF, 0);
      end
      "read": begin
        expect_arguments(tokens, 6);
        u_apb.setup_at = target;
        apb_read_expect(10'(hex_argument(tokens, 4)), 32'(hex_argument(tokens, 5)),
                        32'(hex_argument(tokens, 6)));
      end
      default: script_fail("the access must be none, write or read");
    endcase
    if (kind != "none" && u_apb.setup_cycle != target)
      script_fail($sformatf("setup phase in cycle %0d, aimed at %0d", u_apb.setup_cycle, target));
    if (aim_release != "none") check_aim(target);
    aim_release = "b";
    $fdisplay(timing_fd, "at %0d %0d", event_cycle, target);
    $fflush(timing_fd);
  endtask

  // The completion is posted in cycle X when irq rises in X + 2, with the completion cause enabled
  // and the completion queue empty before
  task automatic wait_irq_rise(input longint unsigned after, output longint unsigned rise);
    longint unsigned start = tb_cycle;
    while (!(irq_rise_cycle > after)) begin
      @(negedge clk);
      if (tb_cycle - start > EVENT_LIMIT_CYCLES)
        script_fail($sformatf("irq did not rise within %0d cycles of cycle %0d",
                              EVENT_LIMIT_CYCLES, after));
    end
    rise = irq_rise_cycle;
  endtask

  task automatic calibrate_post();
    longint unsigned rise;
    if (irq !== 1'b0) script_fail("irq must be low before the calibrated completion");
    aim_response(aim_cycle);
    check_aim(aim_cycle);
    wait_irq_rise(aim_cycle, rise);
    post_latency = longint'(rise - aim_cycle) - 2;
    post_known = 1;
    tb_info($sformatf("completion posted %0d cycles after the last write response",
                      post_latency));
    $fdisplay(timing_fd, "post_latency %0d", post_latency);
  endtask

  task automatic expect_post();
    longint unsigned rise;
    longint unsigned posted = aim_cycle + longint'(post_latency);
    wait_irq_rise(aim_cycle, rise);
    if (rise != posted + 2)
      script_fail($sformatf(
                  "irq rose in cycle %0d, so the completion was posted in %0d, not in the aimed cycle %0d",
                  rise,
                  rise - 2,
                  posted
                  ));
  endtask

  // First AR of a job against the cycle its start condition held
  task automatic first_ar_after(input longint unsigned condition, output longint unsigned first);
    longint unsigned start = tb_cycle;
    forever begin
      foreach (ar_rise_cycles[i])
      if (ar_rise_cycles[i] > condition) begin
        first = ar_rise_cycles[i];
        return;
      end
      @(negedge clk);
      if (tb_cycle - start > EVENT_LIMIT_CYCLES)
        script_fail($sformatf("no AR within %0d cycles of cycle %0d", EVENT_LIMIT_CYCLES,
                              condition));
    end
  endtask

  task automatic calibrate_start();
    longint unsigned first;
    longint unsigned condition = u_apb.setup_cycle + 1;
    first_ar_after(condition, first);
    start_latency = longint'(first - condition);
    start_known = 1;
    tb_info($sformatf("first AR %0d cycles after the start condition", start_latency));
    $fdisplay(timing_fd, "start_latency %0d", start_latency);
  endtask

  // The start condition of a job queued before the completion holds in the posting cycle, that
  // of a job pushed in the posting cycle one cycle later
  task automatic expect_start(input longint offset);
    longint unsigned first;
    longint unsigned condition;
    if (!start_known) script_fail("expect_start needs calibrate_start");
    condition = longint'(aim_cycle) + offset;
    first_ar_after(aim_cycle, first);
    if (first != condition + longint'(start_latency))
      script_fail($sformatf(
                  "first AR in cycle %0d, so the job's start condition held in %0d, not in the aimed %0d",
                  first,
                  first - start_latency,
                  condition
                  ));
  endtask

  // Push, then a write whose setup phase follows the push's access phase directly
  task automatic push_then_write(input logic [9:0] address, input logic [31:0] value);
    longint unsigned pushed;
    u_apb.chain_next = 1;
    apb_write(REG_CONTROL, 32'h1, 4'hF, 0);
    pushed = u_apb.setup_cycle;
    apb_write(address, value, 4'hF, 0);
    if (u_apb.setup_cycle != pushed + 2)
      script_fail($sformatf("write set up in cycle %0d, the push in %0d", u_apb.setup_cycle,
                            pushed));
  endtask

  task automatic apb_write(input logic [9:0] address, input logic [31:0] data,
                           input logic [3:0] strobe, input bit refused);
    logic error;
    u_apb.write(address, data, strobe, error);
    if (error !== refused) script_fail($sformatf("PSLVERR %b, expected %b", error, refused));
  endtask

  task automatic apb_read_expect(input logic [9:0] address, input logic [31:0] expected,
                                 input logic [31:0] mask);
    logic [31:0] data;
    u_apb.read(address, data);
    if ((data & mask) !== (expected & mask))
      script_fail($sformatf("read %08h, expected %08h under mask %08h", data, expected, mask));
  endtask

  task automatic poll(input logic [9:0] address, input logic [31:0] expected,
                      input logic [31:0] mask, input longint unsigned timeout);
    logic [31:0] data;
    longint unsigned start = tb_cycle;
    forever begin
      u_apb.read(address, data);
      if ((data & mask) === (expected & mask)) break;
      if (tb_cycle - start >= timeout)
        script_fail($sformatf(
                    "last read %08h after %0d cycles, expected %08h under mask %08h",
                    data,
                    tb_cycle - start,
                    expected,
                    mask
                    ));
    end
  endtask

  // irq two cycles after the last access took effect, when it shows that access's outcome
  task automatic expect_irq(input logic level);
    @(posedge clk);
    @(posedge clk);
    @(negedge clk);
    if (irq !== level) script_fail($sformatf("irq %b, expected %b", irq, level));
  endtask

  function automatic longint unsigned channel_handshakes(string channel);
    case (channel)
      "ar": return ar_handshakes;
      "r": return r_handshakes;
      "aw": return aw_handshakes;
      "w": return w_handshakes;
      "b": return b_handshakes;
      default: script_fail("the channel must be ar, r, aw, w or b");
    endcase
    return 0;
  endfunction

  // irq is registered from IRQ_STATUS and IRQ_ENABLE, so a change that an access makes at the edge
  // ending its setup cycle X shows at irq from the edge ending X + 1, sampled in X + 2
  task automatic expect_irq_edge(input bit rise);
    longint unsigned edge_cycle;
    expect_irq(rise);
    edge_cycle = rise ? irq_rise_cycle : irq_fall_cycle;
    if (edge_cycle != u_apb.setup_cycle + 2)
      script_fail($sformatf("irq %s in cycle %0d after an access set up in cycle %0d, expected %0d",
                            rise ? "rose" : "fell", edge_cycle, u_apb.setup_cycle,
                            u_apb.setup_cycle + 2));
  endtask

  // Hold an AXI channel off once count more of its handshakes have happened
  task automatic block_channel(input string channel, input longint unsigned count,
                               input longint unsigned cycles);
    longint unsigned start = tb_cycle;
    longint unsigned target = channel_handshakes(channel) + count;
    while (channel_handshakes(channel) < target)
      wait_event_cycle(start, $sformatf("%0d %s handshakes", count, channel));
    u_memory.block_channel(channel, cycles);
    tb_info($sformatf("%s channel held off for %0d cycles", channel, cycles));
  endtask

  task automatic wait_irq(input longint unsigned timeout);
    longint unsigned start = tb_cycle;
    forever begin
      @(posedge clk);
      if (irq === 1'b1) break;
      if (tb_cycle - start >= timeout) script_fail($sformatf("irq low for %0d cycles", timeout));
    end
  endtask

  // Overflow and saturated counts show the head entry, so they are read before the pop
  task automatic pop_completion();
    logic [31:0] overflow;
    logic [31:0] saturated;
    logic [31:0] entry;
    u_apb.read(REG_COMPLETION_OVERFLOW, overflow);
    u_apb.read(REG_COMPLETION_SATURATED, saturated);
    u_apb.read(REG_COMPLETION, entry);
    log_completion(entry, overflow, saturated);
  endtask

  task automatic log_completion(input logic [31:0] entry, input logic [31:0] overflow,
                                input logic [31:0] saturated);
    if (overflow[31:24] != 0 || saturated[31:24] != 0 || entry[30:11] != 0)
      script_fail($sformatf("COMPLETION %08h, COMPLETION_OVERFLOW %08h, COMPLETION_SATURATED %08h: bits outside their fields set",
                            entry, overflow, saturated));
    if (!entry[31]) begin
      if (entry != 0) script_fail($sformatf("COMPLETION of an empty queue read %08h", entry));
      $fdisplay(completions_fd, "empty");
    end else begin
      $fdisplay(completions_fd, "%0d %0d %0d %0d %0d", entry[7:0], entry[9:8], entry[10],
                overflow[23:0], saturated[23:0]);
    end
    $fflush(completions_fd);
  endtask

  // Returns 1 at the end of the script
  task automatic run_command(input token_list_t tokens, output bit finished);
    string name = tokens[0];
    finished = 0;
    command_limit = watchdog_cycles;
    case (name)
      "write": begin
        expect_arguments(tokens, 2);
        apb_write(10'(hex_argument(tokens, 1)), 32'(hex_argument(tokens, 2)), 4'hF, 0);
      end
      "write_refused": begin
        expect_arguments(tokens, 2);
        apb_write(10'(hex_argument(tokens, 1)), 32'(hex_argument(tokens, 2)), 4'hF, 1);
      end
      "write_strobe": begin
        expect_arguments(tokens, 3);
        apb_write(10'(hex_argument(tokens, 1)), 32'(hex_argument(tokens, 2)), 4'(hex_argument(
                  tokens, 3)), 0);
      end
      "read": begin
        expect_arguments(tokens, 3);
        apb_read_expect(10'(hex_argument(tokens, 1)), 32'(hex_argument(tokens, 2)),
                        32'(hex_argument(tokens, 3)));
      end
      "poll": begin
        expect_arguments(tokens, 4);
        poll(10'(hex_argument(tokens, 1)), 32'(hex_argument(tokens, 2)), 32'(hex_argument(tokens, 3
             )), decimal_argument(tokens, 4));
      end
      "wait_irq": begin
        expect_arguments(tokens, 1);
        wait_irq(decimal_argument(tokens, 1));
      end
      "expect_irq": begin
        expect_arguments(tokens, 1);
        expect_irq(logic'(decimal_argument(tokens, 1) != 0));
      end
      "expect_irq_edge": begin
        expect_arguments(tokens, 1);
        if (tokens[1] != "rise" && tokens[1] != "fall") script_fail("the edge must be rise or fall");
        expect_irq_edge(tokens[1] == "rise");
      end
      "aim_release": begin
        expect_arguments(tokens, 1);
        if (tokens[1] != "b" && tokens[1] != "r" && tokens[1] != "rb")
          script_fail("an aim releases b, r or rb");
        aim_release = tokens[1];
      end
      "block": begin
        expect_arguments(tokens, 3);
        block_channel(tokens[1], decimal_argument(tokens, 2), decimal_argument(tokens, 3));
      end
      "pop_completion": begin
        expect_arguments(tokens, 0);
        pop_completion();
      end
      "delay": begin
        longint unsigned cycles;
        expect_arguments(tokens, 1);
        cycles = decimal_argument(tokens, 1);
        if (cycles > watchdog_cycles) command_limit = cycles + watchdog_cycles;
        for (longint unsigned i = 0; i < cycles; i++) @(posedge clk);
      end
      "reset": begin
        expect_arguments(tokens, 1);
        apply_reset(decimal_argument(tokens, 1));
      end
      "reset_apb_first": begin
        expect_arguments(tokens, 0);
        reset_then_first_access();
      end
      "latency": begin
        expect_arguments(tokens, 1);
        u_memory.read_latency = int'(decimal_argument(tokens, 1));
        if (u_memory.read_latency < 1) u_memory.read_latency = 1;
      end
      "write_latency": begin
        expect_arguments(tokens, 1);
        u_memory.write_latency = int'(decimal_argument(tokens, 1));
        if (u_memory.write_latency < 1) u_memory.write_latency = 1;
      end
      "stall": begin
        expect_arguments(tokens, 1);
        u_memory.stall_percent = int'(decimal_argument(tokens, 1));
        if (u_memory.stall_percent > 95)
          script_fail("stall percentages above 95 are not supported");
      end
      "read_error": begin
        expect_arguments(tokens, 1);
        u_memory.arm_read_error(longint'(hex_argument(tokens, 1)));
      end
      "write_error": begin
        expect_arguments(tokens, 1);
        u_memory.arm_write_error(longint'(hex_argument(tokens, 1)));
      end
      "watchdog": begin
        expect_arguments(tokens, 1);
        watchdog_cycles = decimal_argument(tokens, 1);
      end
      "mark": begin
        expect_arguments(tokens, 1);
        $fdisplay(timing_fd, "%s %0d", tokens[1], tb_cycle);
        $fflush(timing_fd);
      end
      "dump": begin
        expect_arguments(tokens, 3);
        memory_h.dump({dir, "/", tokens[3]}, longint'(hex_argument(tokens, 1)), decimal_argument(
                      tokens, 2));
      end
      "hold_write": begin
        expect_arguments(tokens, 1);
        u_memory.hold_write(longint'(hex_argument(tokens, 1)));
      end
      "aim": begin
        if (tokens.size() < 3) script_fail("aim needs an offset and an access");
        aimed_access(tokens);
      end
      "count_from": begin
        expect_arguments(tokens, 0);
        count_from();
      end
      "wait_handshakes": begin
        // wait_handshakes CHANNEL COUNT [GAP]
        if (tokens.size() != 3) expect_arguments(tokens, 3);
        wait_handshakes(tokens[1], decimal_argument(tokens, 2),
                        tokens.size() > 3 ? longint'(decimal_argument(tokens, 3)) : -1);
      end
      "at": event_access(tokens);
      "calibrate_post": begin
        expect_arguments(tokens, 0);
        calibrate_post();
      end
      "calibrate_start": begin
        expect_arguments(tokens, 0);
        calibrate_start();
      end
      "expect_post": begin
        expect_arguments(tokens, 0);
        expect_post();
      end
      "expect_start": begin
        expect_arguments(tokens, 1);
        expect_start(aim_offset(tokens[1]));
      end
      "push_then_write": begin
        expect_arguments(tokens, 2);
        push_then_write(10'(hex_argument(tokens, 1)), 32'(hex_argument(tokens, 2)));
      end
      "apb_back_to_back": begin
        expect_arguments(tokens, 1);
        u_apb.set_back_to_back(decimal_argument(tokens, 1) != 0);
      end
      "expect_waits": begin
        expect_arguments(tokens, 1);
        if (longint'(u_apb.last_waits) != longint'(decimal_argument(tokens, 1)))
          script_fail($sformatf("the access set up in cycle %0d had %0d wait states",
                                u_apb.setup_cycle, u_apb.last_waits));
      end
      "reset_on": begin
        // reset_on ar|aw|now COUNT CYCLES, then the first access: "id" or ADDR DATA
        if (tokens.size() == 5 && tokens[4] == "id")
          reset_on_traffic(tokens[1], decimal_argument(tokens, 2), decimal_argument(tokens, 3), 0,
                           REG_ID, '0);
        else begin
          expect_arguments(tokens, 5);
          reset_on_traffic(tokens[1], decimal_argument(tokens, 2), decimal_argument(tokens, 3), 1,
                           10'(hex_argument(tokens, 4)), 32'(hex_argument(tokens, 5)));
        end
      end
      "end": begin
        expect_arguments(tokens, 0);
        finished = 1;
      end
      "clocked_start": script_fail("clocked_start must be the first line of the script");
      default: script_fail("unknown command");
    endcase
    tb_progress();
  endtask

  task automatic write_utilization();
    int fd = $fopen({dir, "/utilization.txt"}, "w");
    if (fd == 0) tb_fail({"cannot write ", dir, "/utilization.txt"});
    $fdisplay(fd, "%0d %0d", pst_bf_probe_pkg::token_cycles, tb_cycle);
    $fclose(fd);
  endtask

  initial begin
    token_list_t tokens;
    bit finished;

    if (!$value$plusargs("dir=%s", dir)) tb_fail("no +dir=DIR given");
    if (!$value$plusargs("case=%s", case_name)) case_name = base_name(dir);
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    memory_h = new;
    memory_h.load({dir, "/memory.hex"});
    u_memory.memory_h = memory_h;
    load_script({dir, "/script.txt"});
    if (script_lines.size() != 0) begin
      tokens = split(script_lines[0]);
      if (tokens[0] == "clocked_start") begin
        command_text   = "clocked_start";
        command_number = script_numbers[0];
        expect_arguments(tokens, 1);
        clocked_start = decimal_argument(tokens, 1);
        if (clocked_start == 0) script_fail("clocked_start needs at least one edge");
        void'(script_lines.pop_front());
        void'(script_numbers.pop_front());
      end
    end
    completions_fd = $fopen({dir, "/completions.txt"}, "w");
    timing_fd = $fopen({dir, "/timing.txt"}, "w");
    traffic_fd = $fopen({dir, "/traffic.txt"}, "w");
    if (completions_fd == 0 || timing_fd == 0 || traffic_fd == 0)
      tb_fail({"cannot write the results into ", dir});

    // Power-on reset
    if (clocked_start != 0) begin
      clocked_power_on();
    end else begin
      repeat (POWER_ON_RESET_CYCLES) @(posedge clk);
      @(negedge clk);
      rst_n = 1;
    end
    tb_progress();

    finished = 0;
    foreach (script_lines[i]) begin
      command_text = script_lines[i].substr(0, script_lines[i].len() - 1);
      while (command_text.len() > 0 && is_space(
          command_text[command_text.len()-1]
      ))
      command_text = command_text.substr(0, command_text.len() - 2);
      command_number = script_numbers[i];
      tokens = split(script_lines[i]);
      run_command(tokens, finished);
      if (finished) break;
    end
    if (!finished) tb_info("script ended without 'end'");

    // A failed assertion of a bound checker may not stop every simulator
    @(posedge clk);
    if (pst_bf_probe_pkg::assertion_failures != 0)
      tb_fail($sformatf(
              "%0d assertion failures in the bound checkers", pst_bf_probe_pkg::assertion_failures
              ));
    write_utilization();
    $fclose(completions_fd);
    $fclose(timing_fd);
    $fclose(traffic_fd);
    traffic_fd = 0;
    $display("PASS %s", case_name);
    $finish;
  end

endmodule
