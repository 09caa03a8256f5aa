// Assertions for pst_bf_lane_walk: the distance is the rounded root of the running radicand
module pst_bf_lane_walk_checker (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              lane_walk_load,
    input logic [      pst_bf_pkg::RX_W-1:0] lane_walk_rx,
    input logic [pst_bf_pkg::RESIDUAL_W-1:0] lane_walk_residual,
    input logic                              lane_walk_advance,
    input logic [  pst_bf_pkg::T_STEP_W-1:0] lane_walk_t_step,
    input logic [      pst_bf_pkg::RX_W-1:0] walk_lane_rx_s2
);

  localparam longint T_STEP_INCREMENT = 256 * 32;

  // Radicand and t_step of the token whose distance the walk shows. The walk has no reset, so
  // the checks wait for its first load after the lane's reset.
  logic   loaded_q;
  longint radicand_q;
  longint t_step_q;
  longint seed_root;
  longint seed_radicand;
  longint root;
  longint square_low;
  longint square_high;

  // The seeds are RX and the residual at the group's second depth, so the first one lies a
  // t_step below
  assign seed_root     = longint'(lane_walk_rx);
  assign seed_radicand = longint'(lane_walk_residual) + (2 * seed_root - 1) * (2 * seed_root - 1);
  assign root          = longint'(walk_lane_rx_s2);
  assign square_low    = (2 * root - 1) * (2 * root - 1);
  assign square_high   = (2 * root + 1) * (2 * root + 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q   <= 1'b0;
      radicand_q <= 0;
      t_step_q   <= 0;
    end else if (lane_walk_load) begin
      loaded_q   <= 1'b1;
      radicand_q <= seed_radicand - longint'(lane_walk_t_step);
      t_step_q   <= longint'(lane_walk_t_step);
    end else if (lane_walk_advance) begin
      radicand_q <= radicand_q + t_step_q;
      t_step_q   <= longint'(lane_walk_t_step);
    end
  end

  // The assertions sample rst_n for disable iff, which the flops above also use as their
  // asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  // Distance
  assert property (@(posedge clk) disable iff (!rst_n)
      loaded_q |-> square_low <= radicand_q && radicand_q < square_high)
  else $error("pst_bf_lane_walk: RX %0d is not the rounded root of %0d", root, radicand_q);

  // The walk forms t_step itself after the load
  assert property (@(posedge clk) disable iff (!rst_n)
      loaded_q && lane_walk_advance && !lane_walk_load
      |-> longint'(lane_walk_t_step) == t_step_q + T_STEP_INCREMENT)
  else $error("pst_bf_lane_walk: t_step %0d after %0d", lane_walk_t_step, t_step_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule
