// Behavioural AXI4 memory with latency, stalls and error injection
module pst_tb_axi_memory
  import pst_tb_pkg::*;
#(
    parameter int unsigned AXI_ID_W = 4
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                axi_arvalid,
    output logic                axi_arready,
    input  logic [AXI_ID_W-1:0] axi_arid,
    input  logic [        39:0] axi_araddr,
    input  logic [         7:0] axi_arlen,
    input  logic [         2:0] axi_arsize,
    input  logic [         1:0] axi_arburst,
    output logic                axi_rvalid,
    input  logic                axi_rready,
    output logic [AXI_ID_W-1:0] axi_rid,
    output logic [       127:0] axi_rdata,
    output logic [         1:0] axi_rresp,
    output logic                axi_rlast,
    input  logic                axi_awvalid,
    output logic                axi_awready,
    input  logic [AXI_ID_W-1:0] axi_awid,
    input  logic [        39:0] axi_awaddr,
    input  logic [         7:0] axi_awlen,
    input  logic [         2:0] axi_awsize,
    input  logic [         1:0] axi_awburst,
    input  logic                axi_wvalid,
    output logic                axi_wready,
    input  logic [       127:0] axi_wdata,
    input  logic [        15:0] axi_wstrb,
    input  logic                axi_wlast,
    output logic                axi_bvalid,
    input  logic                axi_bready,
    output logic [AXI_ID_W-1:0] axi_bid,
    output logic [         1:0] axi_bresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int AWREADY_HOLD_CYCLES = 16;
  localparam longint unsigned RERR_WAIT_LIMIT = 8000;

  class pst_tb_burst;
    pst_tb_job owner;
    longint unsigned address;
    int id;
    int beats;
    int done;
    int error_beat = -1;
    bit error;
    int records;
    longint unsigned ready_cycle;
  endclass

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strobe;
    logic         last;
  } write_beat_t;

  pst_tb_config config_h;
  pst_tb_memory memory;
  pst_tb_scoreboard scoreboard;
  bit attached;
  bit seeded;
  bit reset_seen;

  pst_tb_burst read_queue_0[$];
  pst_tb_burst read_queue_1[$];
  pst_tb_burst write_queue[$];
  pst_tb_burst response_queue[$];
  write_beat_t beat_queue[$];

  pst_tb_job aw_owner;
  bit aw_owner_valid;
  int last_rid;

  // Error injection, once per test
  bit rerr_armed;
  bit rerr_given;
  bit rerr_due_valid;
  longint unsigned rerr_due;
  longint unsigned rerr_given_cycle;
  bit werr_armed;
  bit werr_given;

  int reads_accepted;
  int writes_accepted;

  // Error response on the last block of a job, for its cover point
  logic write_error_last;

  // Next values of the response channels, chosen by drive_responses()
  bit r_update;
  logic r_valid_next;
  logic [AXI_ID_W-1:0] r_id_next;
  logic [127:0] r_data_next;
  logic [1:0] r_resp_next;
  logic r_last_next;
  bit b_update;
  logic b_valid_next;
  logic [AXI_ID_W-1:0] b_id_next;
  logic [1:0] b_resp_next;

  initial begin
    write_error_last = 0;
    axi_arready = 0;
    axi_rvalid  = 0;
    axi_awready = 0;
    axi_wready  = 0;
    axi_bvalid  = 0;
  end

  task automatic attach(input pst_tb_config cfg, input pst_tb_memory mem,
                        input pst_tb_scoreboard sb);
    config_h = cfg;
    memory = mem;
    scoreboard = sb;
    rerr_armed = cfg.rerr_enable;
    werr_armed = cfg.werr_enable;
    attached = 1;
  endtask

  function automatic bit stall();
    return config_h.stall_percent > 0 && ($urandom % 100) < config_h.stall_percent;
  endfunction

  function automatic pst_tb_burst read_head(int id);
    if (id == 0) return read_queue_0.size() > 0 ? read_queue_0[0] : null;
    return read_queue_1.size() > 0 ? read_queue_1[0] : null;
  endfunction

  function automatic bit read_ready(int id);
    pst_tb_burst burst = read_head(id);
    return burst != null && tb_cycle + 1 >= burst.ready_cycle;
  endfunction

  function automatic bit read_error_next(int id);
    pst_tb_burst burst = read_head(id);
    return burst != null && burst.error_beat == burst.done;
  endfunction

  function automatic bit response_ready();
    return response_queue.size() > 0 && tb_cycle + 1 >= response_queue[0].ready_cycle;
  endfunction

  // Address channel rules common to both directions
  function automatic void check_address(string channel, logic [39:0] address, logic [7:0] length,
                                        logic [2:0] size, logic [1:0] burst);
    if (length > 15 || size != 3'd4 || burst != 2'b01 || address[3:0] != 0)
      tb_fail($sformatf(
              "%s at %h: len %0d size %0d burst %0d, expected len <= 15, size 4, INCR, 16-byte aligned",
              channel,
              address,
              length,
              size,
              burst
              ));
    if ({1'b0, address[11:0]} + ({5'b0, length} + 13'd1) * 13'd16 > 13'h1000)
      tb_fail($sformatf(
              "%s at %h with %0d beats crosses a 4 KB boundary", channel, address, length + 1));
  endfunction

  function automatic void accept_read();
    pst_tb_burst burst = new;
    int id = int'(axi_arid);

    check_address("AR", axi_araddr, axi_arlen, axi_arsize, axi_arburst);
    if (id > 1) tb_fail($sformatf("AR at %h with ID %0d, expected 0 or 1", axi_araddr, id));
    burst.owner = scoreboard.read_owner(id, axi_araddr);
    if (burst.owner == null)
      tb_fail($sformatf(
              "AR ID %0d at %h lies in no frame of a running or queued job", id, axi_araddr));
    burst.address = axi_araddr;
    burst.id = id;
    burst.beats = int'(axi_arlen) + 1;
    burst.ready_cycle = tb_cycle + longint'(config_h.read_latency);
    scoreboard.read_burst(burst.owner, id, burst.address, burst.beats);

    if (rerr_armed && config_h.rerr_addr >= burst.address &&
        config_h.rerr_addr < burst.address + 16 * burst.beats) begin
      burst.error_beat = int'((config_h.rerr_addr - burst.address) / 16);
      rerr_armed = 0;
      rerr_due_valid = 1;
      rerr_due = burst.ready_cycle + longint'(burst.error_beat);
    end

    if (id == 0) read_queue_0.push_back(burst);
    else read_queue_1.push_back(burst);
    reads_accepted++;
  endfunction

  function automatic void retire_read_beat();
    int id = int'(axi_rid);
    pst_tb_burst burst = read_head(id);

    if (burst.error_beat == burst.done) begin
      tb_info($sformatf("read error given on ID %0d at %h", id, burst.address + 16 * burst.done));
      rerr_given = 1;
      rerr_given_cycle = tb_cycle;
      scoreboard.error_given(burst.owner);
    end
    burst.done++;
    if (burst.done == burst.beats) begin
      if (id == 0) void'(read_queue_0.pop_front());
      else void'(read_queue_1.pop_front());
      scoreboard.read_done(burst.owner);
    end
  endfunction

  function automatic void accept_write_address();
    pst_tb_burst burst = new;

    check_address("AW", axi_awaddr, axi_awlen, axi_awsize, axi_awburst);
    if (axi_awid != 0) tb_fail($sformatf("AW at %h with ID %0d, expected 0", axi_awaddr, axi_awid));
    burst.owner = aw_owner;
    burst.address = axi_awaddr;
    burst.id = int'(axi_awid);
    burst.beats = int'(axi_awlen) + 1;
    scoreboard.write_burst(burst.owner, burst.address, burst.beats);
    if (werr_armed && config_h.werr_addr == burst.address) begin
      burst.error = 1;
      werr_armed  = 0;
    end
    write_queue.push_back(burst);
    aw_owner_valid = 0;
    writes_accepted++;
  endfunction

  // Pair buffered W beats with accepted addresses, in order
  function automatic void match_write_beats();
    pst_tb_burst burst;
    write_beat_t beat;
    longint unsigned address;

    while (write_queue.size() > 0 && beat_queue.size() > 0) begin
      burst = write_queue[0];
      beat = beat_queue.pop_front();
      address = burst.address + 16 * longint'(burst.done);

      if (beat.last != (burst.done == burst.beats - 1))
        tb_fail($sformatf(
                "W beat %0d of the %0d-beat burst at %h has WLAST %b",
                burst.done,
                burst.beats,
                burst.address,
                beat.last
                ));
      if (beat.strobe != 16'hFFFF && !(beat.strobe == 16'h00FF && beat.last))
        tb_fail($sformatf(
                "W beat %0d of the burst at %h has WSTRB %h, expected FFFF or 00FF on the last beat",
                burst.done,
                burst.address,
                beat.strobe
                ));

      memory.write(address, beat.data, beat.strobe);
      scoreboard.write_record(burst.owner, address, beat.data[63:0]);
      burst.records++;
      if (beat.strobe[15:8] != 0) begin
        scoreboard.write_record(burst.owner, address + 8, beat.data[127:64]);
        burst.records++;
      end else if (address + 8 < burst.owner.out_base + 8 * longint'(burst.owner.records)) begin
        tb_fail($sformatf(
                "%s: W beat at %h leaves record %0d out with WSTRB 00FF",
                burst.owner.name(),
                address,
                (address + 8 - burst.owner.out_base) / 8
                ));
      end

      burst.done++;
      if (burst.done == burst.beats) begin
        void'(write_queue.pop_front());
        burst.ready_cycle = tb_cycle + longint'(config_h.write_latency);
        response_queue.push_back(burst);
      end
    end
  endfunction

  function automatic void retire_response();
    pst_tb_burst burst = response_queue.pop_front();
    if (burst.error) begin
      tb_info($sformatf("write error given for the burst at %h", burst.address));
      if (burst.address == burst.owner.out_base + BLOCK_BYTES * longint'(burst.owner.blocks - 1))
        write_error_last = 1;
      werr_given = 1;
      scoreboard.error_given(burst.owner);
    end
    scoreboard.write_response(burst.owner, !burst.error, burst.records);
  endfunction

  function automatic bit awready_held();
    if (!config_h.awready_low_at_rerr) return 0;
    if (rerr_given) return tb_cycle + 1 < rerr_given_cycle + AWREADY_HOLD_CYCLES;
    return rerr_due_valid && tb_cycle + 1 + AWREADY_HOLD_CYCLES >= rerr_due;
  endfunction

  // With AWREADY held low the read error waits until a write address is stuck behind it. A block
  // of records completes about every 2,000 cycles, and the limit keeps a job that has no more
  // blocks to write alive.
  function automatic bit read_error_waits();
    if (config_h.werr_after_rerr)
      return response_queue.size() == 0 && tb_cycle < rerr_due + RERR_WAIT_LIMIT;
    return config_h.awready_low_at_rerr && !(axi_awvalid && !axi_awready) &&
        tb_cycle < rerr_due + RERR_WAIT_LIMIT;
  endfunction

  // The write error waits until a read burst has beats left to give, so that the read error can
  // follow it in a later cycle
  function automatic bit write_error_waits();
    return config_h.rerr_after_werr && response_ready() && response_queue[0].error &&
        read_queue_0.size() + read_queue_1.size() == 0 &&
        tb_cycle < response_queue[0].ready_cycle + RERR_WAIT_LIMIT;
  endfunction

  // Responses wait while the read error is due, so that the write error can follow it
  function automatic bit responses_held();
    return config_h.werr_after_rerr && rerr_due_valid && !rerr_given;
  endfunction

  // Choose the outputs of both response channels for the next cycle
  function automatic void drive_responses();
    bit r_free = !(axi_rvalid && !axi_rready);
    bit b_free = !(axi_bvalid && !axi_bready);
    bit candidate[2];
    bit same_cycle = config_h.rerr_werr_same_cycle && config_h.rerr_enable && config_h.werr_enable &&
        !rerr_given && !werr_given;
    bit r_error_ready = 0;
    bit b_error_ready = response_ready() && response_queue[0].error;
    bit pair_now;
    int id = -1;
    pst_tb_burst burst;

    for (int i = 0; i < 2; i++) begin
      candidate[i] = read_ready(i);
      if (candidate[i] && read_error_next(i)) r_error_ready = 1;
    end

    for (int i = 0; i < 2; i++) if (read_error_next(i) && read_error_waits()) candidate[i] = 0;

    // Without interleave a started burst keeps the channel
    if (!config_h.interleave)
      for (int i = 0; i < 2; i++) begin
        burst = read_head(i);
        if (burst != null && burst.done > 0) candidate[1-i] = 0;
      end

    // Hold the first error until both can be given together
    pair_now = same_cycle && r_error_ready && b_error_ready && r_free && b_free;
    if (same_cycle && !pair_now)
      for (int i = 0; i < 2; i++) if (read_error_next(i)) candidate[i] = 0;

    r_update = r_free;
    if (r_free) begin
      if (pair_now) begin
        for (int i = 0; i < 2; i++) if (candidate[i] && read_error_next(i)) id = i;
      end else if (!stall()) begin
        if (candidate[0] && candidate[1]) id = config_h.interleave ? 1 - last_rid : last_rid;
        else if (candidate[0]) id = 0;
        else if (candidate[1]) id = 1;
      end

      r_valid_next = id >= 0;
      r_id_next = '0;
      r_data_next = '0;
      r_resp_next = RESP_OKAY;
      r_last_next = 0;
      if (id >= 0) begin
        burst = read_head(id);
        if (config_h.rerr_after_werr && werr_given && !rerr_given && burst.error_beat < 0)
          burst.error_beat = burst.done;
        r_id_next = AXI_ID_W'(id);
        r_data_next = memory.read(burst.address + 16 * longint'(burst.done));
        r_resp_next = burst.error_beat == burst.done ? RESP_SLVERR : RESP_OKAY;
        r_last_next = burst.done == burst.beats - 1;
        last_rid = id;
      end
    end

    b_update = b_free;
    if (b_free) begin
      b_valid_next = response_ready() && (pair_now || (!(same_cycle && response_queue[0].error) && !stall()))
          && !write_error_waits() && !responses_held();
      if (b_valid_next && config_h.werr_after_rerr && rerr_given && !werr_given)
        response_queue[0].error = 1;
      b_id_next = b_valid_next ? AXI_ID_W'(response_queue[0].id) : '0;
      b_resp_next = b_valid_next && response_queue[0].error ? RESP_SLVERR : RESP_OKAY;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arready <= 0;
      axi_rvalid <= 0;
      axi_rid <= '0;
      axi_rdata <= '0;
      axi_rresp <= RESP_OKAY;
      axi_rlast <= 0;
      axi_awready <= 0;
      axi_wready <= 0;
      axi_bvalid <= 0;
      axi_bid <= '0;
      axi_bresp <= RESP_OKAY;
      read_queue_0.delete();
      read_queue_1.delete();
      write_queue.delete();
      response_queue.delete();
      beat_queue.delete();
      aw_owner_valid = 0;
      reset_seen = 1;
    end else if (attached && reset_seen) begin
      if (!seeded) begin
        void'($urandom(config_h.seed));
        seeded = 1;
      end

      write_error_last = 0;

      // Handshakes of the cycle just ended
      if (axi_arvalid && axi_arready) accept_read();
      if (axi_rvalid && axi_rready) retire_read_beat();
      if (axi_awvalid && !aw_owner_valid) begin
        aw_owner = scoreboard.write_owner(axi_awaddr);
        if (aw_owner == null)
          tb_fail($sformatf(
                  "AW at %h lies in no output range of a running or queued job", axi_awaddr));
        aw_owner_valid = 1;
      end
      if (axi_awvalid && axi_awready) accept_write_address();
      if (axi_wvalid && axi_wready) beat_queue.push_back('{axi_wdata, axi_wstrb, axi_wlast});
      match_write_beats();
      if (axi_bvalid && axi_bready) retire_response();

      // Next cycle
      axi_arready <= !stall();
      axi_awready <= !stall() && !awready_held();
      axi_wready  <= !stall();
      drive_responses();
      if (r_update) begin
        axi_rvalid <= r_valid_next;
        axi_rid <= r_id_next;
        axi_rdata <= r_data_next;
        axi_rresp <= r_resp_next;
        axi_rlast <= r_last_next;
      end
      if (b_update) begin
        axi_bvalid <= b_valid_next;
        axi_bid <= b_id_next;
        axi_bresp <= b_resp_next;
      end
    end
  end

  function string pending();
    string text;
    pst_tb_burst burst;
    text = $sformatf(
        "AXI: %0d read bursts queued on ID 0, %0d on ID 1, %0d write bursts awaiting data, %0d W beats awaiting an address, %0d write responses queued",
        read_queue_0.size(),
        read_queue_1.size(),
        write_queue.size(),
        beat_queue.size(),
        response_queue.size()
    );
    for (int i = 0; i < 2; i++) begin
      burst = read_head(i);
      if (burst != null)
        text = {
          text,
          $sformatf(
              ", ID %0d head at %h beat %0d of %0d", i, burst.address, burst.done, burst.beats
          )
        };
    end
    if ((config_h.rerr_werr_same_cycle || config_h.werr_after_rerr || config_h.rerr_after_werr) &&
        !(rerr_given && werr_given))
      text = {
        text, $sformatf(", read error given %b, write error given %b", rerr_given, werr_given)
      };
    if (axi_awvalid && !axi_awready) text = {text, $sformatf(", AW at %h waiting", axi_awaddr)};
    return text;
  endfunction

endmodule
