// End-to-end timing of pst_top: record latency from dispatch and the gap between dispatches
//
// The bounds hold only while the memory answers within the read and write response bounds and
// takes every address and write beat within HANDSHAKE_WAIT cycles of its VALID. A cycle in which a
// read burst or a write response is overdue, or an address or write beat has waited longer, counts
// toward neither bound. We excuse it for every point and for the gap alike, because a held write
// fills the record buffer and stops the arrays and the dispatch behind it, and a held read starves
// the band. Those cycles are counted and printed at the end of the run with the largest latency
// and gap seen.
// Reset is sampled by the clocked assertions as well as used by the model flops
/* verilator lint_off SYNCASYNCNET */
module pst_latency_checker #(
    parameter int unsigned AXI_ID_W       = 4,
    parameter int unsigned RECORD_BOUND   = 1024,
    parameter int unsigned DISPATCH_BOUND = 4096,
    parameter int unsigned READ_RESPONSE  = 256,
    parameter int unsigned WRITE_RESPONSE = 256,
    parameter int unsigned HANDSHAKE_WAIT = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        csr_unit_start,
    input logic                        csr_unit_abort,
    input logic                        band_corr_beat,
    input logic                        band_corr_line_valid[2],
    input pst_pkg::pst_line_t          band_corr_line      [2],
    input logic                 [ 1:0] peak_wdma_valid,
    input pst_pkg::pst_record_t        peak_wdma_record    [2],
    input logic                 [ 1:0] wdma_peak_ready,
    input logic                        axi_arvalid,
    input logic                        axi_arready,
    input logic                 [AXI_ID_W-1:0] axi_arid,
    input logic                        axi_rvalid,
    input logic                        axi_rready,
    input logic                 [AXI_ID_W-1:0] axi_rid,
    input logic                        axi_rlast,
    input logic                        axi_awvalid,
    input logic                        axi_awready,
    input logic                        axi_wvalid,
    input logic                        axi_wready,
    input logic                        axi_wlast,
    input logic                        axi_bvalid,
    input logic                        axi_bready
);

  import pst_pkg::POINT_W;

  localparam int unsigned SLOT_W = 6;
  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam int unsigned IDS = 1 << AXI_ID_W;

  function automatic int slot_of(input logic [POINT_W-1:0] index);
    return int'(index) % SLOTS;
  endfunction

  typedef struct {
    bit                 busy;
    logic [POINT_W-1:0] index;
    longint unsigned    age;
  } slot_t;

  longint unsigned cycle_q;
  longint unsigned read_issued   [IDS] [$];
  longint unsigned write_finished[$];
  logic            read_overdue;
  logic            write_overdue;
  logic            held       [3];
  longint unsigned held_run_q [3];
  logic            handshake_late;
  logic            excused;
  slot_t           slot_q        [SLOTS];
  logic            dispatch      [2];
  logic            handed        [2];
  logic            job_open_q;
  longint unsigned gap_q;
  longint unsigned excused_cycles_q;
  longint unsigned late_cycles_q;
  longint unsigned records_checked_q;
  longint unsigned latency_max_q;
  longint unsigned gap_max_q;

  // Memory answers overdue
  always_comb begin
    read_overdue = 1'b0;
    for (int id = 0; id < IDS; id++) begin
      if (read_issued[id].size() != 0 && cycle_q > read_issued[id][0] + longint'(READ_RESPONSE)) begin
        read_overdue = 1'b1;
      end
    end
    write_overdue = write_finished.size() != 0
                    && cycle_q > write_finished[0] + longint'(WRITE_RESPONSE);
  end

  // Addresses and write beats waiting for READY, AR, AW and W
  assign held[0] = axi_arvalid && !axi_arready;
  assign held[1] = axi_awvalid && !axi_awready;
  assign held[2] = axi_wvalid && !axi_wready;

  always_comb begin
    handshake_late = 1'b0;
    for (int channel = 0; channel < 3; channel++) begin
      if (held[channel] && held_run_q[channel] >= longint'(HANDSHAKE_WAIT)) handshake_late = 1'b1;
    end
  end

  assign excused = read_overdue || write_overdue || handshake_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      for (int id = 0; id < IDS; id++) read_issued[id].delete();
      write_finished.delete();
      for (int channel = 0; channel < 3; channel++) held_run_q[channel] <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      for (int channel = 0; channel < 3; channel++) begin
        held_run_q[channel] <= held[channel] ? held_run_q[channel] + 1 : 0;
      end
      if (axi_rvalid && axi_rready && axi_rlast && read_issued[axi_rid].size() != 0) begin
        void'(read_issued[axi_rid].pop_front());
      end
      if (axi_arvalid && axi_arready) read_issued[axi_arid].push_back(cycle_q);
      if (axi_bvalid && axi_bready && write_finished.size() != 0) begin
        void'(write_finished.pop_front());
      end
      if (axi_wvalid && axi_wready && axi_wlast) write_finished.push_back(cycle_q);
    end
  end

  // A point is dispatched in the beat in which its first line is announced
  for (genvar array = 0; array < 2; array++) begin : g_array
    assign dispatch[array] = band_corr_line_valid[array] && band_corr_line[array].first;
    assign handed[array]   = peak_wdma_valid[array] && wdma_peak_ready[array];
  end

  // Points between dispatch and the write side, by raster index modulo SLOTS
  logic [POINT_W-1:0] dispatched_index_q;
  longint unsigned    beat_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) slot_q[slot] <= '{busy: 1'b0, index: '0, age: 0};
      beat_age_q         <= 0;
      job_open_q         <= 1'b0;
      gap_q              <= 0;
      dispatched_index_q <= '0;
    end else begin
      if (band_corr_beat) beat_age_q <= excused ? 0 : 1;
      else if (!excused) beat_age_q <= beat_age_q + 1;

      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_q[slot].busy && !excused) slot_q[slot].age <= slot_q[slot].age + 1;
      end
      for (int array = 0; array < 2; array++) begin
        if (handed[array]) begin
          slot_q[slot_of(peak_wdma_record[array].index)].busy <= 1'b0;
        end
      end
      for (int array = 0; array < 2; array++) begin
        if (dispatch[array]) begin
          slot_q[slot_of(band_corr_line[array].point.index)] <= '{
              busy: 1'b1,
              index: band_corr_line[array].point.index,
              age: beat_age_q + longint'(!excused)
          };
        end
      end

      // Gap from one dispatch to the next within a job, closed by its last point or an abort. The
      // first point has no point before it, and its lines take longer than the bound at full size.
      if (csr_unit_start || csr_unit_abort) begin
        job_open_q <= 1'b0;
      end else if (dispatch[0] || dispatch[1]) begin
        job_open_q <= !(dispatch[0] && band_corr_line[0].point.last
                        || dispatch[1] && band_corr_line[1].point.last);
        gap_q      <= beat_age_q + longint'(!excused);
      end else if (job_open_q && !excused) begin
        gap_q <= gap_q + 1;
      end
      if (dispatch[0]) dispatched_index_q <= band_corr_line[0].point.index;
      if (dispatch[1]) dispatched_index_q <= band_corr_line[1].point.index;
    end
  end

  // Figures of the run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excused_cycles_q  <= 0;
      late_cycles_q     <= 0;
      records_checked_q <= 0;
      latency_max_q     <= 0;
      gap_max_q         <= 0;
    end else begin
      if (excused) excused_cycles_q <= excused_cycles_q + 1;
      if (handshake_late) late_cycles_q <= late_cycles_q + 1;
      for (int array = 0; array < 2; array++) begin
        if (handed[array] && slot_q[slot_of(peak_wdma_record[array].index)].busy) begin
          records_checked_q <= records_checked_q + 1;
          if (slot_q[slot_of(peak_wdma_record[array].index)].age > latency_max_q) begin
            latency_max_q <= slot_q[slot_of(peak_wdma_record[array].index)].age;
          end
        end
      end
      if (job_open_q && gap_q > gap_max_q) gap_max_q <= gap_q;
    end
  end

  final begin
    $display("pst_latency_checker: %0d records within %0d cycles of dispatch, largest %0d; largest dispatch gap %0d of %0d; %0d cycles excused, of which %0d with a transfer held off past %0d cycles",
             records_checked_q, RECORD_BOUND, latency_max_q, gap_max_q, DISPATCH_BOUND,
             excused_cycles_q, late_cycles_q, HANDSHAKE_WAIT);
  end

  // Every record handed over belongs to a dispatched point
  for (genvar array = 0; array < 2; array++) begin : g_record
    a_record_dispatched :
    assert property (@(posedge clk) disable iff (!rst_n)
        handed[array] |-> slot_q[slot_of(peak_wdma_record[array].index)].busy
            && slot_q[slot_of(peak_wdma_record[array].index)].index == peak_wdma_record[array].index)
    else $error("record %0d handed over without its dispatch", peak_wdma_record[array].index);

    a_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        dispatch[array] |-> !slot_q[slot_of(band_corr_line[array].point.index)].busy)
    else $error("point %0d dispatched while point %0d is still on its way",
                band_corr_line[array].point.index,
                slot_q[slot_of(band_corr_line[array].point.index)].index);
  end

  // Every point dispatched reaches the write side within RECORD_BOUND cycles
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_record_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_q[slot].busy |-> slot_q[slot].age <= longint'(RECORD_BOUND))
    else $error("record of point %0d not handed over %0d cycles after its dispatch",
                slot_q[slot].index, RECORD_BOUND);
  end

  // The next point of a job is dispatched within DISPATCH_BOUND cycles of the one before
  a_dispatch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) job_open_q |-> gap_q <= longint'(DISPATCH_BOUND))
  else $error("no point dispatched for %0d cycles after point %0d", DISPATCH_BOUND,
              dispatched_index_q);

endmodule
/* verilator lint_on SYNCASYNCNET */
