// Assertions for pst_wdma: AXI write rules, burst contents, output range, merge order and abort
// Reset is sampled by the clocked assertions as well as used by the model flops
/* verilator lint_off SYNCASYNCNET */
module pst_wdma_checker #(
    parameter int unsigned AXI_ID_W = 4,
    parameter int unsigned WRITE_OUTSTANDING = 4,
    // Subordinate timing under which the take bound is checked
    parameter int unsigned READY_WAIT = 16,
    parameter int unsigned RESPONSE_WAIT = 256
) (
    input logic                                              clk,
    input logic                                              rst_n,
    // Only the geometry and output base of the job are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input pst_pkg::pst_job_t                                 csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                              csr_unit_start,
    input logic                                              csr_unit_abort,
    input logic                                              wdma_csr_error,
    input logic                                              wdma_csr_done,
    input logic                                              wdma_csr_idle,
    input logic                 [pst_pkg::POINT_COUNT_W-1:0] wdma_csr_records,
    input logic                 [                       1:0] peak_wdma_valid,
    input pst_pkg::pst_record_t                              peak_wdma_record[2],
    input logic                 [                       1:0] wdma_peak_ready,
    input logic                                              axi_awvalid,
    input logic                                              axi_awready,
    input logic                 [              AXI_ID_W-1:0] axi_awid,
    input logic                 [   pst_pkg::AXI_ADDR_W-1:0] axi_awaddr,
    input logic                 [                       7:0] axi_awlen,
    input logic                 [                       2:0] axi_awsize,
    input logic                 [                       1:0] axi_awburst,
    input logic                 [                       3:0] axi_awcache,
    input logic                 [                       2:0] axi_awprot,
    input logic                                              axi_wvalid,
    input logic                                              axi_wready,
    input logic                 [   pst_pkg::AXI_DATA_W-1:0] axi_wdata,
    input logic                 [   pst_pkg::AXI_STRB_W-1:0] axi_wstrb,
    input logic                                              axi_wlast,
    input logic                                              axi_bvalid,
    input logic                                              axi_bready,
    input logic                 [              AXI_ID_W-1:0] axi_bid,
    input logic                 [                       1:0] axi_bresp,
    input logic                 [                       1:0] head_pop,
    input pst_pkg::pst_record_t                              head_record     [2]
);

  import pst_pkg::*;

  localparam int unsigned QUEUE_SLOTS = 16;

  logic w_fire;
  logic b_fire;
  logic aw_new;
  logic aw_pending_q;
  logic stopped_q;
  logic error_seen_q;
  logic aw_closed_q;
  int unsigned aw_presented_q;
  int unsigned w_started_q;
  int unsigned w_beat_q;
  int unsigned outstanding_q;
  int unsigned len_q[QUEUE_SLOTS];
  int unsigned w_len;
  int unsigned expected_index_q;
  int unsigned responses_q;
  int unsigned job_points;
  longint unsigned range_end;
  int unsigned popped_index;
  logic popped_last;

  assign w_fire = axi_wvalid && axi_wready;
  assign b_fire = axi_bvalid && axi_bready;
  assign aw_new = axi_awvalid && !aw_pending_q;
  assign w_len = len_q[w_started_q%QUEUE_SLOTS];
  assign job_points = ((32'(csr_unit_job.lines) + 1) >> 1) * (32'(csr_unit_job.samples) >> 4);
  assign range_end = 64'(csr_unit_job.out_base) + 16 * ((64'(job_points) + 1) >> 1);
  assign popped_index = 32'(head_pop[1] ? head_record[1].index : head_record[0].index);
  assign popped_last = head_pop[1] ? head_record[1].last : head_record[0].last;

  // Bursts in the order their addresses appeared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending_q     <= 1'b0;
      stopped_q        <= 1'b0;
      error_seen_q     <= 1'b0;
      aw_closed_q      <= 1'b0;
      aw_presented_q   <= 0;
      w_started_q      <= 0;
      w_beat_q         <= 0;
      outstanding_q    <= 0;
      expected_index_q <= 0;
      responses_q      <= 0;
    end else begin
      aw_pending_q <= axi_awvalid && !axi_awready;
      if (csr_unit_start) begin
        stopped_q <= 1'b0;
      end else if (wdma_csr_error || csr_unit_abort) begin
        stopped_q <= 1'b1;
      end
      // A new address may still come up to two cycles after an error response, which is one
      // cycle after the error pulse and in the cycle abort rises
      error_seen_q <= wdma_csr_error && !csr_unit_start;
      if (csr_unit_start) begin
        aw_closed_q <= 1'b0;
      end else if (error_seen_q || csr_unit_abort) begin
        aw_closed_q <= 1'b1;
      end
      if (aw_new) begin
        len_q[aw_presented_q%QUEUE_SLOTS] <= 32'(axi_awlen);
      end
      aw_presented_q <= aw_presented_q + 32'(aw_new);
      if (w_fire) begin
        w_beat_q <= axi_wlast ? 0 : w_beat_q + 1;
        w_started_q <= w_started_q + 32'(axi_wlast);
      end
      outstanding_q <= outstanding_q + 32'(aw_new) - 32'(b_fire);
      if (csr_unit_start) begin
        expected_index_q <= 0;
        responses_q      <= 0;
      end else begin
        expected_index_q <= expected_index_q + 32'(head_pop != '0);
        responses_q      <= responses_q + 32'(b_fire);
      end
    end
  end

  // Reset
  assert property (@(posedge clk) !rst_n |-> !axi_awvalid && !axi_wvalid && !axi_bready
      && wdma_peak_ready == '0)
  else $error("pst_wdma: valid or ready high in reset");

  // Address channel
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid && !axi_awready |=> axi_awvalid
      && $stable(
      axi_awid
  ) && $stable(
      axi_awaddr
  ) && $stable(
      axi_awlen
  ))
  else $error("pst_wdma: AW dropped or changed before AWREADY");

  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |-> axi_awid == '0
      && axi_awsize == 3'd4 && axi_awburst == 2'b01 && axi_awcache == 4'b0011
      && axi_awprot == 3'b000 && axi_awlen <= 8'd15 && axi_awaddr[7:0] == 8'd0)
  else $error("pst_wdma: bad AW attributes");

  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> axi_awaddr >= csr_unit_job.out_base
      && 64'(axi_awaddr) + 16 * (64'(axi_awlen) + 1) <= range_end)
  else $error("pst_wdma: write at %h outside the output range", axi_awaddr);

  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= WRITE_OUTSTANDING)
  else $error("pst_wdma: more than %0d writes outstanding", WRITE_OUTSTANDING);

  // Data channel
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready |=> axi_wvalid
      && $stable(
      axi_wdata
  ) && $stable(
      axi_wstrb
  ) && $stable(
      axi_wlast
  ))
  else $error("pst_wdma: W dropped or changed before WREADY");

  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid && w_beat_q == 0
      |-> w_started_q < aw_presented_q + 32'(aw_new))
  else $error("pst_wdma: W burst %0d offered before its address", w_started_q);

  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> axi_wlast == (w_beat_q == w_len))
  else $error("pst_wdma: WLAST at beat %0d of a %0d-beat burst", w_beat_q, w_len + 1);

  // The whole burst is buffered, so its beats follow without a gap
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && !axi_wlast |=> axi_wvalid)
  else $error("pst_wdma: gap inside a write burst");

  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid && axi_wstrb != '1
      |-> axi_wstrb == 16'h00FF && axi_wlast && job_points[0])
  else $error("pst_wdma: strobe %h outside the odd last beat", axi_wstrb);

  // Response channel, from the subordinate
  assert property (@(posedge clk) disable iff (!rst_n) axi_bvalid && !axi_bready |=> axi_bvalid
      && $stable(
      axi_bid
  ) && $stable(
      axi_bresp
  ))
  else $error("pst_wdma: B dropped or changed before BREADY");

  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> outstanding_q != 0)
  else $error("pst_wdma: write response with no write outstanding");

  // Merge order
  assert property (@(posedge clk) disable iff (!rst_n) head_pop != '0
      |-> popped_index == expected_index_q && popped_last == (popped_index == job_points - 1))
  else $error("pst_wdma: record %0d merged where %0d was due", popped_index, expected_index_q);

  assert property (@(posedge clk) disable iff (!rst_n) head_pop != 2'b11)
  else $error("pst_wdma: both record queues popped at once");

  // Completion
  assert property (@(posedge clk) disable iff (!rst_n) wdma_csr_done
      |-> 32'(wdma_csr_records) == job_points && responses_q == (job_points + 31) / 32)
  else $error("pst_wdma: done after %0d records and %0d responses", wdma_csr_records, responses_q);

  // After an error or abort
  assert property (@(posedge clk) disable iff (!rst_n) aw_closed_q |-> !aw_new)
  else $error("pst_wdma: write address first offered more than two cycles after an error response");

  assert property (@(posedge clk) disable iff (!rst_n) stopped_q |-> !wdma_csr_done)
  else $error("pst_wdma: done after an error");

  assert property (@(posedge clk) disable iff (!rst_n) wdma_csr_idle |-> outstanding_q == 0
      && !axi_awvalid && !axi_wvalid)
  else $error("pst_wdma: idle with a write outstanding");

  // Per job: burst addresses, beat contents and a single done
  localparam int unsigned MODEL_RECORDS = 128;

  int unsigned                       job_bursts_q;
  int unsigned                       job_beats_q;
  logic                              job_done_q;
  pst_record_data_t                  merged_data_q [MODEL_RECORDS];
  pst_record_data_t                  popped_data;
  int unsigned                       burst_records;
  logic             [AXI_ADDR_W-1:0] burst_addr;
  int unsigned                       beat_record;

  assign popped_data = head_pop[1] ? head_record[1].data : head_record[0].data;
  assign burst_records = (job_points > 32 * (job_bursts_q + 1)) ? 32
      : (job_points > 32 * job_bursts_q) ? job_points - 32 * job_bursts_q : 0;
  assign burst_addr = csr_unit_job.out_base + AXI_ADDR_W'(256 * job_bursts_q);
  assign beat_record = 2 * job_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_bursts_q <= 0;
      job_beats_q  <= 0;
      job_done_q   <= 1'b0;
    end else if (csr_unit_start) begin
      job_bursts_q <= 0;
      job_beats_q  <= 0;
      job_done_q   <= 1'b0;
    end else begin
      job_bursts_q <= job_bursts_q + 32'(aw_new);
      job_beats_q  <= job_beats_q + 32'(w_fire);
      job_done_q   <= job_done_q || wdma_csr_done;
    end
  end

  // Indices 128 apart share a slot. The later one is merged only after the beat of the earlier one
  // has been written, because at most two blocks wait in the buffer.
  always_ff @(posedge clk) begin
    if (head_pop != '0) begin
      merged_data_q[popped_index%MODEL_RECORDS] <= popped_data;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid && axi_awready |=> !axi_awvalid)
  else $error("pst_wdma: AWVALID not low between bursts");

  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> axi_awaddr == burst_addr
      && 32'(axi_awlen) + 1 == (burst_records + 1) / 2)
  else $error("pst_wdma: burst %0d at %h with length %0d", job_bursts_q, axi_awaddr, axi_awlen);

  assert property (@(posedge clk) disable iff (!rst_n) w_fire
      |-> axi_wdata[RECORD_W-1:0] == merged_data_q[beat_record%MODEL_RECORDS]
      && (axi_wstrb != '1
          || axi_wdata[AXI_DATA_W-1:RECORD_W] == merged_data_q[(beat_record+1)%MODEL_RECORDS]))
  else
    $error(
        "pst_wdma: beat of records %0d and %0d does not carry them", beat_record, beat_record + 1
    );

  assert property (@(posedge clk) disable iff (!rst_n) wdma_csr_done
      |-> !job_done_q && job_beats_q == (job_points + 1) / 2)
  else $error("pst_wdma: second done, or done after %0d beats", job_beats_q);

  assert property (@(posedge clk) disable iff (!rst_n) wdma_csr_idle
      |-> w_started_q == aw_presented_q)
  else $error("pst_wdma: idle before every issued burst has sent its data");

  // Take bound. A record counts as waiting from the first cycle in which it and every record of a
  // lower index have been offered. MERGE_WAIT is the bound proved on the 4 by 4 grid, where the job
  // fits in one block. On larger grids a record can also wait once for the older of two full blocks
  // to be sent, which needs one write response and the sixteen beats of that block. A job in which
  // the subordinate was slower than READY_WAIT or RESPONSE_WAIT is not checked.
  localparam int unsigned MERGE_WAIT = 8;
  localparam int unsigned ADDRESS_WAIT = (RESPONSE_WAIT + 2 > READY_WAIT) ? RESPONSE_WAIT + 2
      : READY_WAIT;
  localparam int unsigned TAKE_BOUND = MERGE_WAIT + ADDRESS_WAIT + 15 * READY_WAIT + 16;

  int unsigned aw_refused_q;
  int unsigned w_refused_q;
  int unsigned b_silent_q;
  int unsigned aw_taken_q;
  int unsigned b_taken_q;
  logic        b_pending;
  logic        subordinate_slow;
  logic        bound_armed_q;
  logic        offered_q       [MAX_POINTS];
  int unsigned offered_prefix_q;
  int unsigned offered_prefix;
  logic        take_checked;
  int unsigned take_wait_q     [2];
  logic [1:0]  take_waiting;

  assign b_pending = b_taken_q < aw_taken_q && b_taken_q < w_started_q;
  assign subordinate_slow = (axi_awvalid && !axi_awready && aw_refused_q >= READY_WAIT)
      || (axi_wvalid && !axi_wready && w_refused_q >= READY_WAIT)
      || (b_pending && !axi_bvalid && b_silent_q >= RESPONSE_WAIT);
  assign take_checked = bound_armed_q && !subordinate_slow && !stopped_q && !wdma_csr_error
      && !csr_unit_start;

  // Every index below the prefix has been offered, this cycle included
  always_comb begin
    offered_prefix = offered_prefix_q;
    while (offered_prefix < MAX_POINTS && (offered_q[offered_prefix]
           || (peak_wdma_valid[0] && 32'(peak_wdma_record[0].index) == offered_prefix)
           || (peak_wdma_valid[1] && 32'(peak_wdma_record[1].index) == offered_prefix))) begin
      offered_prefix++;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_refused_q     <= 0;
      w_refused_q      <= 0;
      b_silent_q       <= 0;
      aw_taken_q       <= 0;
      b_taken_q        <= 0;
      bound_armed_q    <= 1'b0;
      offered_prefix_q <= 0;
      for (int index = 0; index < MAX_POINTS; index++) begin
        offered_q[index] <= 1'b0;
      end
      take_wait_q <= '{default: 0};
    end else begin
      aw_refused_q <= (axi_awvalid && !axi_awready) ? aw_refused_q + 1 : 0;
      w_refused_q  <= (axi_wvalid && !axi_wready) ? w_refused_q + 1 : 0;
      b_silent_q   <= (b_pending && !axi_bvalid) ? b_silent_q + 1 : 0;
      aw_taken_q   <= aw_taken_q + 32'(axi_awvalid && axi_awready);
      b_taken_q    <= b_taken_q + 32'(b_fire);
      if (csr_unit_start) begin
        bound_armed_q    <= 1'b1;
        offered_prefix_q <= 0;
        for (int index = 0; index < MAX_POINTS; index++) begin
          offered_q[index] <= 1'b0;
        end
      end else begin
        if (subordinate_slow) begin
          bound_armed_q <= 1'b0;
        end
        offered_prefix_q <= offered_prefix;
        for (int array = 0; array < 2; array++) begin
          if (peak_wdma_valid[array]) begin
            offered_q[peak_wdma_record[array].index] <= 1'b1;
          end
        end
      end
      for (int array = 0; array < 2; array++) begin
        take_wait_q[array] <= (take_waiting[array] && !wdma_peak_ready[array])
            ? take_wait_q[array] + 1 : 0;
      end
    end
  end

  for (genvar array = 0; array < 2; array++) begin : g_take
    assign take_waiting[array] = take_checked && peak_wdma_valid[array]
        && offered_prefix >= 32'(peak_wdma_record[array].index);

    assert property (@(posedge clk) disable iff (!rst_n) take_waiting[array]
        |-> take_wait_q[array] < TAKE_BOUND)
    else
      $error(
          "pst_wdma: record %0d of array %0d not taken within %0d cycles",
          peak_wdma_record[array].index,
          array,
          TAKE_BOUND
      );
  end

endmodule
