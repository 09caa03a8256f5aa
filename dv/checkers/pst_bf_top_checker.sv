// Port rules of pst_bf_top and the sequencer probe

// Counts shared between the bound modules and the testbench. The files import no design package,
// so they also compile where the beamformer is absent. The testbench clears the counts at the first
// reset, so the design's random start state adds nothing to them.
package pst_bf_probe_pkg;
  longint unsigned token_cycles;
  longint unsigned completions;
  int unsigned assertion_failures;

  function automatic void restart();
    token_cycles = 0;
    completions = 0;
    assertion_failures = 0;
  endfunction

  function automatic void failed(string message);
    assertion_failures++;
    $error("pst_bf_top_checker: %s", message);
  endfunction
endpackage

// Reset is sampled by the clocked assertions as well as used by the model flops
/* verilator lint_off SYNCASYNCNET */
module pst_bf_top_checker #(
    parameter int unsigned AXI_ID_W = 4,
    parameter int unsigned READ_OUTSTANDING_MAX = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic                irq,
    input logic                apb_psel,
    input logic                apb_penable,
    input logic                apb_pwrite,
    input logic [         9:0] apb_paddr,
    input logic [        31:0] apb_pwdata,
    input logic [        31:0] apb_prdata,
    input logic                apb_pready,
    input logic                apb_pslverr,
    input logic                axi_arvalid,
    input logic                axi_arready,
    input logic [AXI_ID_W-1:0] axi_arid,
    input logic [        39:0] axi_araddr,
    input logic [         7:0] axi_arlen,
    input logic [         2:0] axi_arsize,
    input logic [         1:0] axi_arburst,
    input logic [         3:0] axi_arcache,
    input logic [         2:0] axi_arprot,
    input logic                axi_rvalid,
    input logic                axi_rready,
    input logic [AXI_ID_W-1:0] axi_rid,
    input logic [       127:0] axi_rdata,
    input logic [         1:0] axi_rresp,
    input logic                axi_rlast,
    input logic                axi_awvalid,
    input logic                axi_awready,
    input logic [AXI_ID_W-1:0] axi_awid,
    input logic [        39:0] axi_awaddr,
    input logic [         7:0] axi_awlen,
    input logic [         2:0] axi_awsize,
    input logic [         1:0] axi_awburst,
    input logic [         3:0] axi_awcache,
    input logic [         2:0] axi_awprot,
    input logic                axi_wvalid,
    input logic                axi_wready,
    input logic [       127:0] axi_wdata,
    input logic [        15:0] axi_wstrb,
    input logic                axi_wlast,
    input logic                axi_bvalid,
    input logic                axi_bready,
    input logic [AXI_ID_W-1:0] axi_bid,
    input logic [         1:0] axi_bresp
);

  localparam logic [9:0] CONTROL_ADDRESS = 10'h008;
  localparam int BURST_SLOTS = 64;
  localparam int SLOT_W = $clog2(BURST_SLOTS);

  // Model of the block's reset synchronizer
  logic [1:0] sync_q;
  logic released;
  logic released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_q <= '0;
    else sync_q <= {sync_q[0], 1'b1};
  end

  assign released = sync_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) released_q <= 0;
    else released_q <= released;
  end

  // Handshakes
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign ar_fire = axi_arvalid && axi_arready;
  assign r_fire  = axi_rvalid && axi_rready;
  assign aw_fire = axi_awvalid && axi_awready;
  assign w_fire  = axi_wvalid && axi_wready;
  assign b_fire  = axi_bvalid && axi_bready;

  // Read bursts in flight and the beat count of the oldest
  logic [7:0] ar_length_q[BURST_SLOTS];
  logic [SLOT_W-1:0] ar_tail_q;
  logic [SLOT_W-1:0] r_head_q;
  logic [8:0] r_beat_q;
  int unsigned reads_outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_tail_q <= '0;
      r_head_q <= '0;
      r_beat_q <= '0;
      reads_outstanding_q <= 0;
    end else begin
      if (ar_fire) begin
        ar_length_q[ar_tail_q] <= axi_arlen;
        ar_tail_q <= ar_tail_q + 1'b1;
      end
      if (r_fire) begin
        r_beat_q <= axi_rlast ? '0 : r_beat_q + 1'b1;
        if (axi_rlast) r_head_q <= r_head_q + 1'b1;
      end
      reads_outstanding_q <= reads_outstanding_q + (ar_fire ? 1 : 0) - (r_fire && axi_rlast ? 1 : 0);
    end
  end

  // Write bursts: lengths by address order, and W bursts that ran ahead of their address
  logic [7:0] aw_length_q[BURST_SLOTS];
  logic [8:0] w_length_q[BURST_SLOTS];
  int unsigned aw_count_q;
  int unsigned w_count_q;
  int unsigned compared_q;
  logic [8:0] w_beat_q;
  int unsigned writes_awaiting_response_q;
  logic w_address_known;
  logic w_last_expected;
  logic w_compare_ready;
  logic w_length_mismatch;

  assign w_address_known = aw_count_q > w_count_q;
  assign w_last_expected = w_beat_q == {1'b0, aw_length_q[SLOT_W'(w_count_q)]};
  assign w_compare_ready = compared_q < w_count_q && compared_q < aw_count_q;
  assign w_length_mismatch = w_compare_ready &&
      w_length_q[SLOT_W'(compared_q)] != {1'b0, aw_length_q[SLOT_W'(compared_q)]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= 0;
      w_count_q <= 0;
      compared_q <= 0;
      w_beat_q <= '0;
      writes_awaiting_response_q <= 0;
    end else begin
      if (aw_fire) begin
        aw_length_q[SLOT_W'(aw_count_q)] <= axi_awlen;
        aw_count_q <= aw_count_q + 1;
      end
      if (w_fire) begin
        w_beat_q <= axi_wlast ? '0 : w_beat_q + 1'b1;
        if (axi_wlast) begin
          w_length_q[SLOT_W'(w_count_q)] <= w_beat_q;
          w_count_q <= w_count_q + 1;
        end
      end
      if (w_compare_ready) compared_q <= compared_q + 1;
      writes_awaiting_response_q <= writes_awaiting_response_q + (aw_fire ? 1 : 0) -
          (b_fire ? 1 : 0);
    end
  end

  // 32-byte units written since the last completion posted. A reduced build places several line
  // segments in one 256-byte block, so the units are finer than the block. A completion and the
  // next job's first write address are hundreds of cycles apart, so the probe's count may lag by
  // one cycle.
  bit written_units[longint unsigned];
  longint unsigned completions_seen;
  longint unsigned aw_first_unit;
  int aw_units;
  logic aw_unit_written;

  assign aw_first_unit = longint'(axi_awaddr[39:5]);
  assign aw_units = (int'(axi_awlen) + 1) / 2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_units.delete();
      completions_seen = pst_bf_probe_pkg::completions;
    end else begin
      if (pst_bf_probe_pkg::completions != completions_seen) begin
        written_units.delete();
        completions_seen = pst_bf_probe_pkg::completions;
      end
      if (aw_fire)
        for (int unit = 0; unit < aw_units; unit++) written_units[aw_first_unit+unit] = 1;
    end
  end

  always_comb begin
    aw_unit_written = 0;
    for (int unit = 0; unit < 8; unit++)
    if (unit < aw_units && written_units.exists(aw_first_unit + unit)) aw_unit_written = 1;
  end

  // Reset
  reset_outputs_low :
  assert property (@(posedge clk) !released |->
      !(axi_arvalid || axi_rready || axi_awvalid || axi_wvalid || axi_bready || apb_pready ||
        apb_pslverr || irq))
  else pst_bf_probe_pkg::failed("a VALID, READY, PREADY, PSLVERR or irq output high in reset");

  // Both readies come from flops that leave reset with the rest, so they rise one cycle after it
  ready_after_reset :
  assert property (@(posedge clk) released && released_q |-> axi_rready && axi_bready)
  else pst_bf_probe_pkg::failed("RREADY or BREADY low after the reset release");

  // Read address channel
  ar_held :
  assert property (@(posedge clk) disable iff (!released)
      axi_arvalid && !axi_arready |=> axi_arvalid &&
      $stable(
      {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arcache, axi_arprot}
  ))
  else pst_bf_probe_pkg::failed("ARVALID dropped or AR payload changed before ARREADY");

  ar_attributes :
  assert property (@(posedge clk) disable iff (!released)
      axi_arvalid |-> axi_arid == '0 && axi_arsize == 3'd4 && axi_arburst == 2'b01 &&
      axi_arcache == 4'b0011 && axi_arprot == 3'b000)
  else
    pst_bf_probe_pkg::failed($sformatf(
                             "AR at %h: ID %0d size %0d burst %0d cache %b prot %b",
                             axi_araddr,
                             axi_arid,
                             axi_arsize,
                             axi_arburst,
                             axi_arcache,
                             axi_arprot
                             ));

  ar_shape :
  assert property (@(posedge clk) disable iff (!released)
      axi_arvalid |-> axi_araddr[4:0] == '0 && axi_arlen[0] && axi_arlen <= 8'd15 &&
      int'(axi_araddr[7:0]) + 16 * (int'(axi_arlen) + 1) <= 256)
  else
    pst_bf_probe_pkg::failed($sformatf(
                             "AR at %h with %0d beats: not 32-byte aligned, not 2 to 16 beats and even, or crossing 256 bytes",
                             axi_araddr,
                             axi_arlen + 1
                             ));

  reads_outstanding_limit :
  assert property (@(posedge clk) disable iff (!released)
      reads_outstanding_q <= READ_OUTSTANDING_MAX)
  else pst_bf_probe_pkg::failed($sformatf("%0d read bursts outstanding", reads_outstanding_q));

  // Read data channel, as the memory drives it
  r_held :
  assert property (@(posedge clk) disable iff (!released)
      axi_rvalid && !axi_rready |=> axi_rvalid && $stable(
      {axi_rid, axi_rdata, axi_rresp, axi_rlast}
  ))
  else pst_bf_probe_pkg::failed("RVALID dropped or R payload changed before RREADY");

  r_requested :
  assert property (@(posedge clk) disable iff (!released)
      axi_rvalid |-> reads_outstanding_q > 0 &&
      axi_rlast == (r_beat_q == {1'b0, ar_length_q[r_head_q]}))
  else
    pst_bf_probe_pkg::failed("R beat with no burst outstanding or RLAST off the burst's last beat");

  // Write address channel
  aw_held :
  assert property (@(posedge clk) disable iff (!released)
      axi_awvalid && !axi_awready |=> axi_awvalid &&
      $stable(
      {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awcache, axi_awprot}
  ))
  else pst_bf_probe_pkg::failed("AWVALID dropped or AW payload changed before AWREADY");

  aw_attributes :
  assert property (@(posedge clk) disable iff (!released)
      axi_awvalid |-> axi_awid == '0 && axi_awsize == 3'd4 && axi_awburst == 2'b01 &&
      axi_awcache == 4'b0011 && axi_awprot == 3'b000)
  else
    pst_bf_probe_pkg::failed($sformatf(
                             "AW at %h: ID %0d size %0d burst %0d cache %b prot %b",
                             axi_awaddr,
                             axi_awid,
                             axi_awsize,
                             axi_awburst,
                             axi_awcache,
                             axi_awprot
                             ));

  aw_shape :
  assert property (@(posedge clk) disable iff (!released)
      axi_awvalid |-> axi_awaddr[4:0] == '0 && axi_awlen[0] && axi_awlen <= 8'd15 &&
      int'(axi_awaddr[7:0]) + 16 * (int'(axi_awlen) + 1) <= 256)
  else
    pst_bf_probe_pkg::failed($sformatf(
                             "AW at %h with %0d beats: not 32-byte aligned, not 2 to 16 beats and even, or crossing 256 bytes",
                             axi_awaddr,
                             axi_awlen + 1
                             ));

  aw_segment_once :
  assert property (@(posedge clk) disable iff (!released) aw_fire |-> !aw_unit_written)
  else
    pst_bf_probe_pkg::failed($sformatf(
                             "output at %h written twice with no completion between", axi_awaddr));

  // Write data channel
  w_held :
  assert property (@(posedge clk) disable iff (!released)
      axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ))
  else pst_bf_probe_pkg::failed("WVALID dropped or W payload changed before WREADY");

  w_strobes :
  assert property (@(posedge clk) disable iff (!released) axi_wvalid |-> axi_wstrb == '1)
  else pst_bf_probe_pkg::failed($sformatf("WSTRB %h", axi_wstrb));

  w_last_on_last_beat :
  assert property (@(posedge clk) disable iff (!released)
      w_fire && w_address_known |-> axi_wlast == w_last_expected)
  else
    pst_bf_probe_pkg::failed($sformatf(
                             "W beat %0d of write burst %0d (%0d beats) has WLAST %b",
                             w_beat_q,
                             w_count_q,
                             aw_length_q[SLOT_W'(w_count_q)] + 1,
                             axi_wlast
                             ));

  w_ahead_length :
  assert property (@(posedge clk) disable iff (!released) !w_length_mismatch)
  else
    pst_bf_probe_pkg::failed($sformatf(
                             "write burst %0d: %0d W beats up to WLAST, %0d in its address",
                             compared_q,
                             w_length_q[SLOT_W'(compared_q)] + 1,
                             aw_length_q[SLOT_W'(compared_q)] + 1
                             ));

  // Write response channel, as the memory drives it
  b_held :
  assert property (@(posedge clk) disable iff (!released)
      axi_bvalid && !axi_bready |=> axi_bvalid && $stable(
      {axi_bid, axi_bresp}
  ))
  else pst_bf_probe_pkg::failed("BVALID dropped or B payload changed before BREADY");

  b_requested :
  assert property (@(posedge clk) disable iff (!released)
      axi_bvalid |-> writes_awaiting_response_q > 0)
  else pst_bf_probe_pkg::failed("write response with no write address outstanding");

  // APB. PREADY means nothing outside an access phase and the block may hold it high there, so
  // only PSLVERR is tied to the access phase.
  apb_error_on_push :
  assert property (@(posedge clk) disable iff (!released)
      apb_pslverr |-> apb_psel && apb_penable && apb_pready && apb_pwrite &&
      apb_paddr[9:2] == CONTROL_ADDRESS[9:2] && apb_pwdata[0])
  else
    pst_bf_probe_pkg::failed($sformatf(
                             "PSLVERR on an access to %03h with PWRITE %b and PWDATA %08h, only a push may be refused",
                             apb_paddr,
                             apb_pwrite,
                             apb_pwdata
                             ));

  // Push wait state
  // The block decodes an access phase under way at the release as if it were a setup phase, so the
  // model does the same.
  logic apb_decode;
  logic staging_write;
  logic [1:0] staging_write_q;
  logic push_wait_q;

  assign apb_decode = released && apb_psel && (!apb_penable || !released_q);
  assign staging_write = apb_decode && apb_pwrite && apb_paddr[9:6] != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_write_q <= '0;
      push_wait_q <= 1'b0;
    end else begin
      staging_write_q <= {staging_write_q[0], staging_write};
      push_wait_q <= apb_decode && apb_pwrite && apb_paddr[9:2] == CONTROL_ADDRESS[9:2]
          && apb_pwdata[0] && staging_write_q[1];
    end
  end

  // The access under way at the release may wait one more cycle. Later, only a push set up two
  // cycles after a staging write waits, in its first access cycle and no other.
  apb_push_wait_state :
  assert property (@(posedge clk) disable iff (!released)
      apb_psel && apb_penable && released_q |-> apb_pready == !push_wait_q)
  else
    pst_bf_probe_pkg::failed(
        $sformatf(
        "APB PREADY %b on an access to %03h, expected %b", apb_pready, apb_paddr, !push_wait_q));

endmodule
/* verilator lint_on SYNCASYNCNET */

// Token and completion counts of pst_bf_seq
module pst_bf_seq_probe #(
    parameter int unsigned TOKEN_W = 148
) (
    input logic               clk,
    input logic               rst_n,
    input logic [TOKEN_W-1:0] seq_lane_token,
    input logic               seq_csr_done
);

  // valid is the first field of bf_token_t, so it is the top bit
  always @(posedge clk) begin
    if (rst_n === 1'b1 && seq_lane_token[TOKEN_W-1] === 1'b1) pst_bf_probe_pkg::token_cycles++;
    if (rst_n === 1'b1 && seq_csr_done === 1'b1) pst_bf_probe_pkg::completions++;
  end

endmodule
