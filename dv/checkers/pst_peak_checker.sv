// Assertions for pst_peak: stream and record handshakes, ready loop, record order and fields, idle
// Reset is sampled by the clocked assertions as well as used by the model flops
/* verilator lint_off SYNCASYNCNET */
module pst_peak_checker #(
    parameter int unsigned READY_LOOP_LIMIT = 96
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
    input logic signed             [pst_pkg::LANE_W-1:0] fit_lateral_plus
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

  // Idle exactly when no point is inside
  a_idle_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) peak_csr_idle == (inside_q == 0));

endmodule
/* verilator lint_on SYNCASYNCNET */
