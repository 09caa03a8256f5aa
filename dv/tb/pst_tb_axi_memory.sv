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
    bit error_rest;
    bit first_error;
    logic [1:0] error_resp = 2'b10;
    bit error;
    int records;
    longint unsigned ready_cycle;
    longint unsigned order;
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
  pst_tb_job ar_owner;
  bit ar_owner_valid;
  int last_rid;

  // Error injection, each listed error once
  bit rerr_pending[$];
  bit werr_pending[$];
  bit rerr_armed;
  bit rerr_given;
  bit rerr_first_given;
  longint unsigned rerr_first_cycle;
  bit rerr_due_valid;
  longint unsigned rerr_due;
  longint unsigned rerr_given_cycle;
  bit werr_armed;
  bit werr_given;
  longint unsigned werr_given_cycle;

  int reads_accepted;
  int writes_accepted;

  // Read bursts finished while an older burst of the other ID has not given a beat
  longint unsigned read_order;
  int read_overtakes;

  // Long stalls per channel: 0 AR, 1 R within a burst, 2 AW, 3 W within a burst, 4 B
  localparam int LONG_STALL_CHANNELS = 5;
  longint unsigned stall_until[LONG_STALL_CHANNELS];
  longint unsigned stall_next[LONG_STALL_CHANNELS];
  int stalls_started[LONG_STALL_CHANNELS];
  longint unsigned stall_hits[LONG_STALL_CHANNELS];
  bit w_mid_burst;
  bit r_long;
  bit b_long;

  // One hold of ARREADY, or of AWREADY and WREADY together, and the longest run of each READY
  // low against its VALID (AR, AW, W)
  longint unsigned read_hold_end;
  longint unsigned write_hold_end;
  bit write_held;
  longint unsigned ready_wait[3];
  longint unsigned ready_wait_max[3];

  // With final_hold the last response of a clean job waits until final_release, which the
  // collector sets, so that it can place a pop on the clock edge of the job's completion
  bit final_hold;
  bit final_waiting;
  longint unsigned final_release;
  int final_responses;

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
    foreach (cfg.rerr_addrs[i]) rerr_pending.push_back(1);
    foreach (cfg.werr_addrs[i]) werr_pending.push_back(1);
    for (int c = 0; c < LONG_STALL_CHANNELS; c++)
      stall_next[c] = longint'(c) * longint'(cfg.long_stall_period) / LONG_STALL_CHANNELS;
    attached = 1;
  endtask

  // A long stall starts on a channel with a transfer pending once its period has passed. An address
  // channel is held from the end of the period, because its VALID may rise only for the cycle of
  // its handshake, and the stall runs its length from the first address that waits.
  function automatic bit long_stall(int channel, bit pending, bit armed = 0);
    if ((config_h.long_stall_channels & (1 << channel)) == 0) return 0;
    if (tb_cycle < stall_until[channel]) return 1;
    if (tb_cycle < stall_next[channel]) return 0;
    if (!pending) return armed;
    stall_until[channel] = tb_cycle + longint'(config_h.long_stall_cycles);
    stall_next[channel] = tb_cycle + longint'(config_h.long_stall_period);
    stalls_started[channel]++;
    return 1;
  endfunction

  // The hold is armed once read_hold_burst read bursts have been taken (writes: from the start).
  // READY is low from then on, because an address may rise for the cycle of its handshake only, and
  // the hold runs its length from the first address that waits. The address taken in the cycle
  // that armed the hold does not start it.
  function automatic bit read_hold();
    if (config_h.read_hold_cycles == 0 || reads_accepted < config_h.read_hold_burst) return 0;
    if (read_hold_end == 0) begin
      if (!(axi_arvalid && !axi_arready)) return 1;
      read_hold_end = tb_cycle + longint'(config_h.read_hold_cycles);
    end
    return tb_cycle + 1 < read_hold_end;
  endfunction

  function automatic bit write_hold();
    if (config_h.write_hold_cycles == 0) return 0;
    if (write_hold_end == 0) begin
      if (!(axi_awvalid && !axi_awready)) return 1;
      write_hold_end = tb_cycle + longint'(config_h.write_hold_cycles);
    end
    return tb_cycle + 1 < write_hold_end;
  endfunction

  function automatic bit read_mid_burst();
    for (int i = 0; i < 2; i++) begin
      pst_tb_burst burst = read_head(i);
      if (burst != null && burst.done > 0 && read_ready(i)) return 1;
    end
    return 0;
  endfunction

  // Each channel of the long stall list must have been held while it had a transfer to make
  function automatic void final_check();
    string names[LONG_STALL_CHANNELS] = '{"AR", "R", "AW", "W", "B"};
    for (int c = 0; c < LONG_STALL_CHANNELS; c++)
      if ((config_h.long_stall_channels & (1 << c)) != 0 && stall_hits[c] == 0)
        tb_fail($sformatf("no long stall of %s met a pending transfer (%0d started)", names[c],
                          stalls_started[c]));
    if (config_h.read_hold_cycles > 0 && ready_wait_max[0] < longint'(config_h.read_hold_cycles))
      tb_fail($sformatf("ARREADY held against an address for %0d cycles, not %0d", ready_wait_max[0],
                        config_h.read_hold_cycles));
    if (config_h.write_hold_cycles > 0 && ready_wait_max[1] < longint'(config_h.write_hold_cycles))
      tb_fail($sformatf("AWREADY held against an address for %0d cycles, not %0d", ready_wait_max[1],
                        config_h.write_hold_cycles));
    if (config_h.id_read_latency(0) != config_h.id_read_latency(1) && read_overtakes == 0)
      tb_fail("read latencies differ per ID, but no read burst overtook an older burst of the other ID");
    foreach (rerr_pending[i])
      if (rerr_pending[i])
        tb_fail($sformatf("read error at %h never given", config_h.rerr_addrs[i]));
    foreach (werr_pending[i])
      if (werr_pending[i])
        tb_fail($sformatf("write error at %h never given", config_h.werr_addrs[i]));
    $display("AXI memory: %0d read bursts overtook an older burst of the other ID; long stalls started %0d %0d %0d %0d %0d, cycles held against a transfer %0d %0d %0d %0d %0d",
             read_overtakes, stalls_started[0], stalls_started[1], stalls_started[2],
             stalls_started[3], stalls_started[4], stall_hits[0], stall_hits[1], stall_hits[2],
             stall_hits[3], stall_hits[4]);
    $display("AXI memory: longest runs of ARREADY, AWREADY and WREADY low against a valid %0d %0d %0d",
             ready_wait_max[0], ready_wait_max[1], ready_wait_max[2]);
  endfunction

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

  function automatic bit final_response(pst_tb_burst burst);
    return !burst.error && !burst.owner.error_seen &&
        burst.owner.bursts_answered + 1 == burst.owner.blocks;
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
    burst.owner = ar_owner;
    ar_owner_valid = 0;
    burst.address = axi_araddr;
    burst.id = id;
    burst.beats = int'(axi_arlen) + 1;
    burst.ready_cycle = tb_cycle + longint'(config_h.id_read_latency(id));
    burst.order = read_order++;
    scoreboard.read_burst(burst.owner, id, burst.address, burst.beats);

    foreach (config_h.rerr_addrs[i])
    if (rerr_pending[i] && burst.error_beat < 0 && config_h.rerr_addrs[i] >= burst.address &&
        config_h.rerr_addrs[i] < burst.address + 16 * burst.beats) begin
      burst.error_beat = int'((config_h.rerr_addrs[i] - burst.address) / 16);
      burst.error_resp = config_h.rerr_resps[i];
      burst.error_rest = config_h.rerr_rests[i];
      rerr_pending[i] = 0;
      if (i == 0) begin
        burst.first_error = 1;
        rerr_armed = 0;
        rerr_due_valid = 1;
        rerr_due = burst.ready_cycle + longint'(burst.error_beat);
      end
    end

    if (id == 0) read_queue_0.push_back(burst);
    else read_queue_1.push_back(burst);
    reads_accepted++;
  endfunction

  function automatic void retire_read_beat();
    int id = int'(axi_rid);
    pst_tb_burst burst = read_head(id);
    pst_tb_burst other = read_head(1 - id);

    if (other != null && other.order < burst.order && other.done == 0 && burst.done + 1 == burst.beats)
      read_overtakes++;
    if (axi_rresp != RESP_OKAY) begin
      tb_info($sformatf("read error %b given on ID %0d at %h", axi_rresp, id,
                        burst.address + 16 * burst.done));
      if (!rerr_given) rerr_given_cycle = tb_cycle;
      rerr_given = 1;
      if (burst.first_error && !rerr_first_given) begin
        rerr_first_given = 1;
        rerr_first_cycle = tb_cycle;
      end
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
    foreach (config_h.werr_addrs[i])
    if (werr_pending[i] && config_h.werr_addrs[i] == burst.address) begin
      burst.error = 1;
      burst.error_resp = config_h.werr_resps[i];
      werr_pending[i] = 0;
      if (i == 0) werr_armed = 0;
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
      tb_info($sformatf("write error %b given for the burst at %h", burst.error_resp, burst.address));
      if (burst.address == burst.owner.out_base + BLOCK_BYTES * longint'(burst.owner.blocks - 1))
        write_error_last = 1;
      if (!werr_given) werr_given_cycle = tb_cycle;
      werr_given = 1;
      scoreboard.error_given(burst.owner);
    end
    if (final_response(burst)) begin
      final_responses++;
      final_release = 0;
    end
    scoreboard.write_response(burst.owner, !burst.error, burst.records);
  endfunction

  function automatic bit awready_held();
    if (config_h.awready_low_at_werr) begin
      if (werr_given) return tb_cycle + 1 < werr_given_cycle + AWREADY_HOLD_CYCLES;
      return response_ready() && response_queue[0].error;
    end
    if (!config_h.awready_low_at_rerr) return 0;
    if (rerr_given) return tb_cycle + 1 < rerr_given_cycle + AWREADY_HOLD_CYCLES;
    return rerr_due_valid && tb_cycle + 1 + AWREADY_HOLD_CYCLES >= rerr_due;
  endfunction

  // With arready_low_at_rerr ARREADY is held low around the read error as AWREADY is above
  function automatic bit arready_held();
    if (!config_h.arready_low_at_rerr) return 0;
    if (rerr_first_given) return tb_cycle + 1 < rerr_first_cycle + AWREADY_HOLD_CYCLES;
    return rerr_due_valid && tb_cycle + 1 + AWREADY_HOLD_CYCLES >= rerr_due;
  endfunction

  // With awready_low_at_werr the write error waits until a write address is stuck behind it
  function automatic bit write_error_waits_for_aw();
    return config_h.awready_low_at_werr && !werr_given && response_ready() &&
        response_queue[0].error && !(axi_awvalid && !axi_awready) &&
        tb_cycle < response_queue[0].ready_cycle + RERR_WAIT_LIMIT;
  endfunction

  // With AWREADY held low the read error waits until a write address is stuck behind it. A block
  // of records completes about every 2,000 cycles, and the limit keeps a job that has no more
  // blocks to write alive.
  function automatic bit read_error_waits();
    if (config_h.werr_after_rerr)
      return response_queue.size() == 0 && tb_cycle < rerr_due + RERR_WAIT_LIMIT;
    if (config_h.arready_low_at_rerr)
      return !(axi_arvalid && !axi_arready) && tb_cycle < rerr_due + RERR_WAIT_LIMIT;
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

    for (int i = 0; i < 2; i++)
      if (read_error_next(i) && read_head(i).first_error && read_error_waits()) candidate[i] = 0;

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
      end else if (!stall() && !r_long) begin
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
        r_resp_next = burst.error_beat >= 0 && (burst.error_beat == burst.done ||
                                                burst.error_rest && burst.done > burst.error_beat)
            ? burst.error_resp : RESP_OKAY;
        r_last_next = burst.done == burst.beats - 1;
        last_rid = id;
      end
    end

    b_update = b_free;
    if (b_free) begin
      final_waiting = final_hold && response_ready() && final_response(response_queue[0]) &&
          (final_release == 0 || tb_cycle < final_release);
      b_valid_next = !final_waiting && response_ready() && (pair_now || (!(same_cycle && response_queue[0].error) && !stall()
          && !b_long)) && !write_error_waits() && !write_error_waits_for_aw() && !responses_held();
      if (b_valid_next && config_h.werr_after_rerr && rerr_given && !werr_given)
        response_queue[0].error = 1;
      b_id_next = b_valid_next ? AXI_ID_W'(response_queue[0].id) : '0;
      if (b_valid_next && config_h.bid_random) b_id_next = AXI_ID_W'($urandom);
      b_resp_next = b_valid_next && response_queue[0].error ? response_queue[0].error_resp : RESP_OKAY;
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
      ar_owner_valid = 0;
      w_mid_burst = 0;
      reset_seen = 1;
    end else if (attached && reset_seen) begin
      if (!seeded) begin
        void'($urandom(config_h.seed));
        seeded = 1;
      end

      write_error_last = 0;

      // Handshakes of the cycle just ended. An address belongs to the job that offered it, which may
      // have seen an error by the time of the handshake.
      if (axi_arvalid && !ar_owner_valid) begin
        if (int'(axi_arid) > 1)
          tb_fail($sformatf("AR at %h with ID %0d, expected 0 or 1", axi_araddr, axi_arid));
        ar_owner = scoreboard.read_owner(int'(axi_arid), axi_araddr);
        if (ar_owner == null)
          tb_fail($sformatf(
                  "AR ID %0d at %h lies in no frame of a running or queued job", axi_arid, axi_araddr));
        ar_owner_valid = 1;
      end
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
      if (axi_wvalid && axi_wready) begin
        beat_queue.push_back('{axi_wdata, axi_wstrb, axi_wlast});
        w_mid_burst = !axi_wlast;
      end
      match_write_beats();
      if (axi_bvalid && axi_bready) retire_response();

      // Cycles in which a long stall holds back a transfer
      if (axi_arvalid && !axi_arready && tb_cycle < stall_until[0]) stall_hits[0]++;
      if (!axi_rvalid && tb_cycle < stall_until[1] && read_mid_burst()) stall_hits[1]++;
      if (axi_awvalid && !axi_awready && tb_cycle < stall_until[2]) stall_hits[2]++;
      if (axi_wvalid && !axi_wready && tb_cycle < stall_until[3]) stall_hits[3]++;
      if (!axi_bvalid && tb_cycle < stall_until[4] && response_ready()) stall_hits[4]++;

      // Runs of READY low against VALID
      ready_wait[0] = axi_arvalid && !axi_arready ? ready_wait[0] + 1 : 0;
      ready_wait[1] = axi_awvalid && !axi_awready ? ready_wait[1] + 1 : 0;
      ready_wait[2] = axi_wvalid && !axi_wready ? ready_wait[2] + 1 : 0;
      for (int c = 0; c < 3; c++) if (ready_wait[c] > ready_wait_max[c]) ready_wait_max[c] = ready_wait[c];

      // Next cycle
      write_held = write_hold();
      axi_arready <= !stall() && !arready_held() && !long_stall(0, axi_arvalid, 1) && !read_hold();
      axi_awready <= !stall() && !awready_held() && !long_stall(2, axi_awvalid, 1) && !write_held;
      axi_wready  <= !stall() && !long_stall(3, axi_wvalid && w_mid_burst) && !write_held;
      r_long = long_stall(1, read_mid_burst());
      b_long = long_stall(4, response_ready());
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
