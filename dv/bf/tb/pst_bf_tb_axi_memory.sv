// AXI4 subordinate memory of the beamformer testbench, one ID, reads in order
module pst_bf_tb_axi_memory
  import pst_bf_tb_pkg::*;
#(
    parameter int unsigned AXI_ID_W = 4,
    parameter int unsigned READ_OUTSTANDING_MAX = 64
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                axi_arvalid,
    output logic                axi_arready,
    input  logic [AXI_ID_W-1:0] axi_arid,
    input  logic [        39:0] axi_araddr,
    input  logic [         7:0] axi_arlen,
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

  typedef struct packed {
    logic [39:0] address;
    logic [8:0]  beats;
    logic [8:0]  done;
    logic [63:0] ready_cycle;
  } read_burst_t;

  typedef struct packed {
    logic [39:0] address;
    logic [8:0]  beats;
    logic [8:0]  done;
    logic        error;
  } write_burst_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strobe;
  } write_beat_t;

  typedef struct packed {
    logic [63:0] ready_cycle;
    logic        error;
    logic        hold;
  } response_t;

  // Settings, changed by the script at any time
  int unsigned read_latency = 20;
  int unsigned write_latency = 4;
  int unsigned stall_percent = 0;
  int unsigned seed = 1;

  pst_bf_tb_memory memory_h;

  read_burst_t read_queue[$];
  write_burst_t write_queue[$];
  write_beat_t beat_queue[$];
  response_t response_queue[$];

  // Armed errors, each given once
  longint unsigned read_error_addresses[$];
  longint unsigned write_error_addresses[$];

  longint unsigned cycle = 0;
  longint unsigned beat_address;
  bit beat_error;
  int unsigned random_state = 0;
  bit seeded = 0;
  // Before the first reset the design runs from its random start state, so nothing is taken
  bit reset_seen = 0;
  int read_bursts = 0;
  int write_bursts = 0;
  int read_errors_given = 0;
  int write_errors_given = 0;

  // Cycle up to which each channel is held off: no AR, AW or W ready, no R beat, no B response
  longint unsigned ar_blocked_until = 0;
  longint unsigned r_blocked_until = 0;
  longint unsigned aw_blocked_until = 0;
  longint unsigned w_blocked_until = 0;
  longint unsigned b_blocked_until = 0;

  // One write response can be held back until the testbench releases it, so that its handshake
  // lands in a cycle of the testbench's choosing
  longint unsigned hold_address = 0;
  bit hold_armed = 0;
  bit release_held = 0;
  bit held_ready = 0;
  logic held_presented = 0;

  initial begin
    axi_arready = 0;
    axi_rvalid = 0;
    axi_rid = '0;
    axi_rdata = '0;
    axi_rresp = RESP_OKAY;
    axi_rlast = 0;
    axi_awready = 0;
    axi_wready = 0;
    axi_bvalid = 0;
    axi_bid = '0;
    axi_bresp = RESP_OKAY;
    void'($value$plusargs("memory_seed=%d", seed));
  end

  function automatic int unsigned next_random();
    if (!seeded) begin
      random_state = seed == 0 ? 32'h2545_F491 : seed;
      seeded = 1;
    end
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic bit stall();
    return stall_percent > 0 && next_random() % 100 < stall_percent;
  endfunction

  function automatic void arm_read_error(longint unsigned address);
    read_error_addresses.push_back(address);
  endfunction

  function automatic void arm_write_error(longint unsigned address);
    write_error_addresses.push_back(address);
  endfunction

  // True and disarmed when [address, address + bytes) holds an armed address
  function automatic bit take_error(ref longint unsigned armed[$], input longint unsigned address,
                                    input longint unsigned bytes);
    foreach (armed[i])
    if (armed[i] >= address && armed[i] < address + bytes) begin
      armed.delete(i);
      return 1;
    end
    return 0;
  endfunction

  function automatic void accept_read();
    read_burst_t burst;
    burst.address = axi_araddr;
    burst.beats = 9'(axi_arlen) + 9'd1;
    burst.done = '0;
    burst.ready_cycle = cycle + longint'(read_latency);
    read_queue.push_back(burst);
    read_bursts++;
  endfunction

  function automatic void accept_write_address();
    write_burst_t burst;
    burst.address = axi_awaddr;
    burst.beats = 9'(axi_awlen) + 9'd1;
    burst.done = '0;
    burst.error =
        take_error(write_error_addresses, longint'(axi_awaddr), 16 * longint'(burst.beats));
    if (burst.error) tb_info($sformatf("write error armed for the burst at %h", axi_awaddr));
    write_queue.push_back(burst);
    write_bursts++;
  endfunction

  // W beats may come ahead of their address, so they wait here for it
  function automatic void land_write_beats();
    response_t response;
    while (write_queue.size() > 0 && beat_queue.size() > 0) begin
      write_beat_t beat = beat_queue.pop_front();
      memory_h.write(longint'(write_queue[0].address) + 16 * longint'(write_queue[0].done),
                     beat.data, beat.strobe);
      write_queue[0].done++;
      if (write_queue[0].done == write_queue[0].beats) begin
        response.ready_cycle = cycle + longint'(write_latency);
        response.error = write_queue[0].error;
        response.hold = hold_armed && longint'(write_queue[0].address) == hold_address;
        if (response.hold) hold_armed = 0;
        response_queue.push_back(response);
        void'(write_queue.pop_front());
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arready <= 0;
      axi_rvalid  <= 0;
      axi_rresp   <= RESP_OKAY;
      axi_rlast   <= 0;
      axi_awready <= 0;
      axi_wready  <= 0;
      axi_bvalid  <= 0;
      axi_bresp   <= RESP_OKAY;
      read_queue.delete();
      write_queue.delete();
      beat_queue.delete();
      response_queue.delete();
      hold_armed = 0;
      release_held = 0;
      held_ready = 0;
      held_presented <= 0;
      reset_seen = 1;
    end else if (reset_seen) begin
      cycle++;

      // Handshakes of the cycle that ends here
      if (axi_arvalid && axi_arready) accept_read();
      if (axi_rvalid && axi_rready) begin
        read_queue[0].done++;
        if (read_queue[0].done == read_queue[0].beats) void'(read_queue.pop_front());
      end
      if (axi_awvalid && axi_awready) accept_write_address();
      if (axi_wvalid && axi_wready) beat_queue.push_back('{axi_wdata, axi_wstrb});
      land_write_beats();
      if (axi_bvalid && axi_bready) begin
        void'(response_queue.pop_front());
      end
      if (axi_arvalid && axi_arready || axi_rvalid && axi_rready || axi_awvalid && axi_awready ||
          axi_wvalid && axi_wready || axi_bvalid && axi_bready)
        tb_progress();

      // Address and data readies
      axi_arready <= read_queue.size() < READ_OUTSTANDING_MAX && !stall() &&
          cycle + 1 >= ar_blocked_until;
      axi_awready <= !stall() && cycle + 1 >= aw_blocked_until;
      axi_wready  <= !stall() && cycle + 1 >= w_blocked_until;

      // Read data, held while RREADY is low. An accepted beat has already advanced the head above.
      if (!(axi_rvalid && !axi_rready)) begin
        if (read_queue.size() > 0 && cycle + 1 >= read_queue[0].ready_cycle &&
            cycle + 1 >= r_blocked_until && !stall()) begin
          beat_address = longint'(read_queue[0].address) + 16 * longint'(read_queue[0].done);
          beat_error   = take_error(read_error_addresses, beat_address, 16);
          if (beat_error) begin
            tb_info($sformatf("read error given on the beat at %h", beat_address));
            read_errors_given++;
          end
          axi_rvalid <= 1;
          axi_rdata  <= memory_h.read(beat_address);
          axi_rresp  <= beat_error ? RESP_SLVERR : RESP_OKAY;
          axi_rlast  <= read_queue[0].done + 9'd1 == read_queue[0].beats;
        end else begin
          axi_rvalid <= 0;
          axi_rresp  <= RESP_OKAY;
          axi_rlast  <= 0;
        end
      end

      // Write responses. A held response goes out in the cycle after the release.
      held_ready = response_queue.size() > 0 && response_queue[0].hold &&
          cycle + 1 >= response_queue[0].ready_cycle;
      if (!(axi_bvalid && !axi_bready)) begin
        held_presented <= response_queue.size() > 0 && response_queue[0].hold && release_held;
        if (response_queue.size() > 0 && response_queue[0].hold) begin
          axi_bvalid <= release_held && cycle + 1 >= response_queue[0].ready_cycle;
          axi_bresp  <= response_queue[0].error ? RESP_SLVERR : RESP_OKAY;
          if (release_held && response_queue[0].error) write_errors_given++;
          if (release_held && cycle + 1 < response_queue[0].ready_cycle)
            tb_fail("held write response released before its latency passed");
          release_held = 0;
        end else if (response_queue.size() > 0 && cycle + 1 >= response_queue[0].ready_cycle &&
                     cycle + 1 >= b_blocked_until && !stall()) begin
          axi_bvalid <= 1;
          axi_bresp  <= response_queue[0].error ? RESP_SLVERR : RESP_OKAY;
          if (response_queue[0].error) write_errors_given++;
        end else begin
          axi_bvalid <= 0;
          axi_bresp  <= RESP_OKAY;
        end
      end
    end
  end

  // Hold one channel off for the given cycles from the next one
  function automatic void block_channel(string channel, longint unsigned cycles);
    case (channel)
      "ar": ar_blocked_until = cycle + 1 + cycles;
      "r": r_blocked_until = cycle + 1 + cycles;
      "aw": aw_blocked_until = cycle + 1 + cycles;
      "w": w_blocked_until = cycle + 1 + cycles;
      "b": b_blocked_until = cycle + 1 + cycles;
      default: tb_fail($sformatf("no AXI channel '%s' to block", channel));
    endcase
  endfunction

  // Hold the response of the next write burst to this address
  function automatic void hold_write(longint unsigned address);
    hold_address = address;
    hold_armed   = 1;
  endfunction

  function automatic int unsigned reads_in_flight();
    return read_queue.size();
  endfunction

  function automatic int unsigned writes_in_flight();
    return write_queue.size() + response_queue.size() + beat_queue.size();
  endfunction

  function automatic string pending();
    return $sformatf(
        "AXI memory: %0d read bursts accepted, %0d queued%s, %0d write bursts accepted, %0d awaiting data, %0d W beats awaiting an address, %0d responses queued",
        read_bursts,
        read_queue.size(),
        read_queue.size() > 0 ? $sformatf(
            " (head at %h, beat %0d of %0d)",
            read_queue[0].address,
            read_queue[0].done,
            read_queue[0].beats
        ) : "",
        write_bursts,
        write_queue.size(),
        beat_queue.size(),
        response_queue.size()
    );
  endfunction

endmodule
