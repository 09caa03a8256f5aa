// Assertions for pst_peak: handshakes, ready loop, argmax, record order and fields, idle
// Reset is sampled by the clocked assertions as well as used by the model flops
/* verilator lint_off SYNCASYNCNET */
module pst_peak_checker #(
    parameter int unsigned ARRAY_ROWS = pst_pkg::ARRAY_ROWS,
    parameter int unsigned ARRAY_COLS = pst_pkg::ARRAY_COLS,
    parameter int unsigned READY_LOOP_LIMIT = 96,
    parameter int unsigned ARGMAX_LATENCY = 4,
    localparam int unsigned LANES = pst_pkg::NORM_LANES,
    localparam int unsigned BEATS = (ARRAY_ROWS * ARRAY_COLS + LANES - 1) / LANES,
    localparam int unsigned ROW_W = (ARRAY_ROWS > 1) ? $clog2(ARRAY_ROWS) : 1,
    localparam int unsigned COL_W = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1,
    localparam int unsigned INDEX_W = $clog2(LANES) + ((BEATS > 1) ? $clog2(BEATS) : 1)
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          norm_peak_valid,
    // Lane values are checked in pst_norm's checker
    /* verilator lint_off UNUSEDSIGNAL */
    input pst_pkg::pst_lane_beat_t                       norm_peak_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                          peak_norm_ready,
    input logic                                          peak_wdma_valid,
    input pst_pkg::pst_record_t                          peak_wdma_record,
    input logic                                          wdma_peak_ready,
    input logic                                          peak_csr_idle,
    input logic                                          fit_start,
    input logic                                          fit_edge_axial,
    input logic                                          fit_edge_lateral,
    input logic signed             [pst_pkg::LANE_W-1:0] fit_center,
    input logic signed             [pst_pkg::LANE_W-1:0] fit_axial_minus,
    input logic signed             [pst_pkg::LANE_W-1:0] fit_axial_plus,
    input logic signed             [pst_pkg::LANE_W-1:0] fit_lateral_minus,
    input logic signed             [pst_pkg::LANE_W-1:0] fit_lateral_plus,
    input logic                                          argmax_done,
    input logic signed             [pst_pkg::LANE_W-1:0] argmax_value,
    input logic                    [          ROW_W-1:0] argmax_row,
    input logic                    [          COL_W-1:0] argmax_col,
    input logic                    [        INDEX_W-1:0] argmax_index,
    input logic                                          argmax_es_zero
);

  import pst_pkg::*;

  localparam int unsigned ORDER_SLOTS = 4;

  logic                           stall;
  logic                           loop_open_q;
  int unsigned                    loop_cycles_q;
  int unsigned                    inside_q;
  logic             [POINT_W-1:0] order_q       [ORDER_SLOTS];
  int unsigned                    order_head_q;
  int unsigned                    order_tail_q;
  pst_record_data_t               data;

  assign stall = peak_wdma_valid && !wdma_peak_ready;
  assign data  = peak_wdma_record.data;

  // Reference argmax under the tie rule, kept from the lanes as they arrive
  typedef struct {
    bit                       found;
    logic signed [LANE_W-1:0] value;
    int                       b;
    int                       a;
    logic                     es_zero;
  } peak_t;

  localparam peak_t NO_PEAK = '{found: 1'b0, value: '0, b: 0, a: 0, es_zero: 1'b0};

  function automatic int magnitude(input int offset);
    return (offset < 0) ? -offset : offset;
  endfunction

  function automatic bit peak_wins(input peak_t challenger, input peak_t holder);
    if (!holder.found) return 1'b1;
    if (challenger.value != holder.value) return challenger.value > holder.value;
    if (magnitude(challenger.b) != magnitude(holder.b)) begin
      return magnitude(challenger.b) < magnitude(holder.b);
    end
    if (magnitude(challenger.a) != magnitude(holder.a)) begin
      return magnitude(challenger.a) < magnitude(holder.a);
    end
    if (challenger.b != holder.b) return challenger.b < holder.b;
    return challenger.a < holder.a;
  endfunction

  int unsigned candidate_q;
  peak_t       running_q;
  peak_t       final_q;
  peak_t       beat_best;

  always_comb begin
    beat_best = norm_peak_beat.first ? NO_PEAK : running_q;
    for (int lane = 0; lane < NORM_LANES; lane++) begin
      int unsigned number;
      peak_t       lane_peak;
      number = (norm_peak_beat.first ? 0 : candidate_q) + lane;
      lane_peak = '{
          found: 1'b1,
          value: $signed(norm_peak_beat.lane[lane]),
          b: int'(number / ARRAY_COLS) - int'(ARRAY_ROWS / 2),
          a: int'(number % ARRAY_COLS) - int'(ARRAY_COLS / 2),
          es_zero: norm_peak_beat.es_zero[lane]
      };
      if (norm_peak_beat.valid[lane] && peak_wins(lane_peak, beat_best)) beat_best = lane_peak;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_q <= 0;
      running_q   <= NO_PEAK;
      final_q     <= NO_PEAK;
    end else if (norm_peak_valid) begin
      candidate_q <= (norm_peak_beat.first ? 0 : candidate_q) + NORM_LANES;
      running_q   <= beat_best;
      if (norm_peak_beat.last) final_q <= beat_best;
    end
  end

  // Points inside, their order, and the ready loop without output stalls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_open_q   <= 1'b0;
      loop_cycles_q <= 0;
      inside_q      <= 0;
      order_head_q  <= 0;
      order_tail_q  <= 0;
    end else begin
      inside_q <= inside_q + 32'(norm_peak_valid && norm_peak_beat.first)
                  - 32'(peak_wdma_valid && wdma_peak_ready);
      if (norm_peak_valid && norm_peak_beat.first) begin
        order_q[order_tail_q%ORDER_SLOTS] <= norm_peak_beat.point.index;
        order_tail_q <= order_tail_q + 1;
        loop_open_q <= 1'b1;
        loop_cycles_q <= 1;
      end else if (loop_open_q && peak_norm_ready) begin
        loop_open_q <= 1'b0;
      end else if (loop_open_q && !stall) begin
        loop_cycles_q <= loop_cycles_q + 1;
      end
      if (peak_wdma_valid && wdma_peak_ready) begin
        order_head_q <= order_head_q + 1;
      end
    end
  end

  // Stream handshake
  a_first_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    norm_peak_valid && norm_peak_beat.first |-> peak_norm_ready);

  a_ready_falls_on_first :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      peak_norm_ready
  ) |-> $past(
      norm_peak_valid && norm_peak_beat.first
  ));

  a_ready_loop :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_open_q |-> loop_cycles_q <= READY_LOOP_LIMIT);

  // One point in the output register, one in the fit stage and one streaming at most
  a_room_for_point :
  assert property (@(posedge clk) disable iff (!rst_n) peak_norm_ready |-> inside_q <= 2);

  // Record handshake
  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n) stall |=> peak_wdma_valid && $stable(
      peak_wdma_record
  ));

  a_record_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    peak_wdma_valid |->
      order_head_q != order_tail_q
      && peak_wdma_record.index == order_q[order_head_q%ORDER_SLOTS]);

  a_record_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) peak_wdma_valid |-> data.reserved == '0);

  a_valid_only_unflagged :
  assert property (@(posedge clk) disable iff (!rst_n)
    peak_wdma_valid && data.valid |->
      !data.axial_edge && !data.lateral_edge && !data.zero_energy && !data.out_of_frame);

  a_edge_offset_integer :
  assert property (@(posedge clk) disable iff (!rst_n)
    peak_wdma_valid |->
      (!data.axial_edge || data.axial[DISP_FRAC-1:0] == '0)
      && (!data.lateral_edge || data.lateral[DISP_FRAC-1:0] == '0));

  a_offset_within_half :
  assert property (@(posedge clk) disable iff (!rst_n) peak_wdma_valid |-> $signed(
      data.axial
  ) <= $signed(
      DISP_W'(15 * 1024 + 512)
  ) && $signed(
      data.axial
  ) >= -$signed(
      DISP_W'(15 * 1024 + 512)
  ) && $signed(
      data.lateral
  ) <= $signed(
      DISP_W'(3 * 1024 + 512)
  ) && $signed(
      data.lateral
  ) >= -$signed(
      DISP_W'(3 * 1024 + 512)
  ));

  // The fit sees a peak that is no lower than its neighbours, so abs(F) <= D
  a_fit_peak_highest :
  assert property (@(posedge clk) disable iff (!rst_n)
    fit_start |->
      (fit_edge_axial || (fit_center >= fit_axial_minus && fit_center >= fit_axial_plus))
      && (fit_edge_lateral
          || (fit_center >= fit_lateral_minus && fit_center >= fit_lateral_plus)));

  // Argmax result a fixed time after the last beat, equal to the reference
  a_argmax_latency :
  assert property (@(posedge clk) disable iff (!rst_n) argmax_done |-> $past(
      norm_peak_valid && norm_peak_beat.last, ARGMAX_LATENCY
  ));

  a_argmax_tie_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    argmax_done |->
      final_q.found && argmax_value == final_q.value
      && int'(argmax_row) - int'(ARRAY_ROWS / 2) == final_q.b
      && int'(argmax_col) - int'(ARRAY_COLS / 2) == final_q.a
      && int'(argmax_index) == int'(argmax_row) * ARRAY_COLS + int'(argmax_col)
      && argmax_es_zero == final_q.es_zero)
  else
    $error(
        "argmax gave (%0d, %0d) value %0d, the tie rule gives (%0d, %0d) value %0d",
        int'(argmax_col) - int'(ARRAY_COLS / 2),
        int'(argmax_row) - int'(ARRAY_ROWS / 2),
        int'(argmax_value),
        final_q.a,
        final_q.b,
        int'(final_q.value)
    );

  // Idle exactly when no point is inside
  a_idle_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) peak_csr_idle == (inside_q == 0));

endmodule
/* verilator lint_on SYNCASYNCNET */
