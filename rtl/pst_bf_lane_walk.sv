// Receive-distance walk of one line of a lane
//
// The walk keeps RX as the largest R with (2R - 1)^2 <= RT, one depth per token. Its state is the
// residual G = RT - (2P - 1)^2 against the root P = R + u that a kept step would give, so the four
// candidate steps compare G against 0, 8P and 16P + 8, which are shifts of a register. Every next
// state is formed for all four candidates in parallel from registers only, and the compares pick
// one, so the loop is one 27-bit compare set and a 4:1 select. The group's first token loads the
// state so that its second token is a plain step with the change forced to 0.
module pst_bf_lane_walk
  import pst_bf_pkg::*;
#(
    parameter int unsigned KEEP_W   = 26,
    parameter int unsigned ROOT_W   = RX_W + 1,
    parameter int unsigned GROWTH_W = 28,
    parameter int unsigned SQUARE_W = 14
) (
    input  logic                  clk,
    input  logic                  lane_walk_load,
    input  logic [      RX_W-1:0] lane_walk_rx,
    input  logic [    STEP_W-1:0] lane_walk_step,
    input  logic [RESIDUAL_W-1:0] lane_walk_residual,
    input  logic [  GROWTH_W-1:0] lane_walk_growth,
    input  logic                  lane_walk_advance,
    input  logic                  lane_walk_second,
    // Only the low bits reach the residual, the rest cancel against the growth
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  T_STEP_W-1:0] lane_walk_t_step,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [      RX_W-1:0] walk_lane_rx_s2
);

  localparam int unsigned CANDIDATES = 4;
  localparam int unsigned BASE_W = ROOT_W + 1;

  // Loop state, no reset because a group always loads it first
  logic signed [    KEEP_W-1:0] keep_residual_q;
  logic        [    ROOT_W-1:0] keep_root_q;
  logic        [    STEP_W-1:0] step_q;
  logic        [    ROOT_W-1:0] pair_root_q;
  logic        [    BASE_W-1:0] growth_base_q;
  logic        [  GROWTH_W-1:0] growth_q;
  logic        [  SQUARE_W-1:0] step_square_q;

  // Candidates, index 0 to 3 for a step change of -1 to +2
  logic        [    KEEP_W-1:0] keep_residual_next[CANDIDATES];
  logic        [    ROOT_W-1:0] keep_root_next    [CANDIDATES];
  logic        [    STEP_W-1:0] step_next         [CANDIDATES];
  logic        [    ROOT_W-1:0] pair_root_next    [CANDIDATES];
  logic        [    BASE_W-1:0] growth_base_next  [CANDIDATES];
  logic        [  GROWTH_W-1:0] growth_next       [CANDIDATES];
  logic        [  SQUARE_W-1:0] step_square_next  [CANDIDATES];
  logic        [      RX_W-1:0] rx_next           [CANDIDATES];

  logic        [    KEEP_W-1:0] t_step_low;
  logic        [    KEEP_W-1:0] growth_low;
  logic        [    KEEP_W-1:0] pair_wide;
  logic        [  GROWTH_W-1:0] base_wide;
  logic signed [      KEEP_W:0] above_one;
  logic signed [      KEEP_W:0] above_two;
  logic        [CANDIDATES-1:0] pick;

  // Compare set
  assign above_one = {keep_residual_q[KEEP_W-1], keep_residual_q}
      - (KEEP_W + 1)'({keep_root_q, 3'b000});
  assign above_two = {keep_residual_q[KEEP_W-1], keep_residual_q}
      - (KEEP_W + 1)'({keep_root_q, 4'b1000});

  always_comb begin
    pick = '0;
    if (lane_walk_second) pick[1] = 1'b1;
    else if (!above_two[KEEP_W]) pick[3] = 1'b1;
    else if (!above_one[KEEP_W]) pick[2] = 1'b1;
    else if (!keep_residual_q[KEEP_W-1]) pick[1] = 1'b1;
    else pick[0] = 1'b1;
  end

  // Candidates
  assign t_step_low = lane_walk_t_step[KEEP_W-1:0];
  assign growth_low = growth_q[KEEP_W-1:0];
  assign pair_wide = KEEP_W'(pair_root_q);
  assign base_wide = GROWTH_W'(growth_base_q);

  assign keep_residual_next[0] = keep_residual_q + t_step_low - growth_low + (pair_wide << 4)
      - KEEP_W'(24);
  assign keep_residual_next[1] = keep_residual_q + t_step_low - growth_low;
  assign keep_residual_next[2] = keep_residual_q + t_step_low - growth_low - (pair_wide << 4)
      - KEEP_W'(8);
  assign keep_residual_next[3] = keep_residual_q + t_step_low - growth_low - (pair_wide << 5)
      - KEEP_W'(48);

  assign growth_next[0] = growth_q + GROWTH_W'(step_square_q) - (base_wide << 3) + GROWTH_W'(24);
  assign growth_next[1] = growth_q + GROWTH_W'(step_square_q);
  assign growth_next[2] = growth_q + GROWTH_W'(step_square_q) + (base_wide << 3) + GROWTH_W'(16);
  assign growth_next[3] = growth_q + GROWTH_W'(step_square_q) + (base_wide << 4) + GROWTH_W'(72);

  for (genvar change = 0; change < CANDIDATES; change++) begin : g_candidate
    localparam int Delta = change - 1;
    logic [STEP_W-1:0] step_changed;
    logic [ROOT_W-1:0] step_wide;

    assign step_changed = step_q + STEP_W'(Delta);
    assign step_wide = ROOT_W'(step_q);
    assign step_next[change] = step_changed;
    assign rx_next[change] = RX_W'(keep_root_q + ROOT_W'(Delta));
    assign keep_root_next[change] = pair_root_q + ROOT_W'(2 * Delta);
    assign pair_root_next[change] = pair_root_q + step_wide + ROOT_W'(3 * Delta);
    assign growth_base_next[change] = growth_base_q + BASE_W'(step_q) + BASE_W'(6 * Delta);
    assign step_square_next[change] = SQUARE_W'({step_changed, 3'b000}) * SQUARE_W'(step_changed);
  end

  // The first token leaves a state whose kept step gives the seeds at the second token
  always_ff @(posedge clk) begin
    if (lane_walk_load) begin
      keep_residual_q <= KEEP_W'(lane_walk_residual);
      keep_root_q     <= ROOT_W'(lane_walk_rx);
      step_q          <= lane_walk_step;
      pair_root_q     <= ROOT_W'(lane_walk_rx) + ROOT_W'(lane_walk_step);
      growth_base_q   <= BASE_W'(lane_walk_rx) + BASE_W'({lane_walk_step, 2'b00});
      growth_q        <= lane_walk_growth;
      step_square_q   <= SQUARE_W'({lane_walk_step, 3'b000}) * SQUARE_W'(lane_walk_step);
    end else if (lane_walk_advance) begin
      for (int change = 0; change < CANDIDATES; change++) begin
        if (pick[change]) begin
          keep_residual_q <= keep_residual_next[change];
          keep_root_q     <= keep_root_next[change];
          step_q          <= step_next[change];
          pair_root_q     <= pair_root_next[change];
          growth_base_q   <= growth_base_next[change];
          growth_q        <= growth_next[change];
          step_square_q   <= step_square_next[change];
        end
      end
    end
  end

  // Distance of the token
  always_ff @(posedge clk) begin
    if (lane_walk_load) begin
      walk_lane_rx_s2 <= lane_walk_rx - RX_W'(lane_walk_step);
    end else if (lane_walk_advance) begin
      for (int change = 0; change < CANDIDATES; change++) begin
        if (pick[change]) walk_lane_rx_s2 <= rx_next[change];
      end
    end
  end

endmodule
