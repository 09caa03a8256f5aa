// Receive-distance walk of one line of a lane
//
// The walk keeps RX as the largest R with (2R - 1)^2 <= RT, one depth per token. It carries the
// residual G = RT - (2P - 1)^2 against the root P of a kept step in three forms (G, G - 8P and
// G - 16P - 8), so the step change of -1 to +2 comes from three sign bits, and each form's rise to
// the next depth is pre-added one step ahead. The group's first token loads the state, and its
// second token is a plain step with the change forced to 0.
//
// We hold each wide form in two 13-bit halves and add the low half's carry out in the next step.
// Synthesis builds an add as slowly as the clock allows, so a 26-bit chain in the loop would end
// at the clock however it is written.
module pst_bf_lane_walk
  import pst_bf_pkg::*;
#(
    parameter int unsigned KEEP_W   = 26,
    parameter int unsigned ROOT_W   = RX_W + 1,
    parameter int unsigned GROWTH_W = 28
) (
    input  logic                  clk,
    input  logic                  lane_walk_load,
    input  logic [      RX_W-1:0] lane_walk_rx,
    input  logic [    STEP_W-1:0] lane_walk_step,
    input  logic [RESIDUAL_W-1:0] lane_walk_residual,
    // Only the low bits of the growth and t_step reach the residual, the rest cancel
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  GROWTH_W-1:0] lane_walk_growth,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  lane_walk_advance,
    input  logic                  lane_walk_second,
    // Read at the load only, the walk steps t_step on by itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  T_STEP_W-1:0] lane_walk_t_step,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [      RX_W-1:0] walk_lane_rx_s2
);

  localparam int unsigned CANDIDATES = 4;
  localparam int unsigned FORMS = 3;
  localparam int unsigned PAIRS = 3;
  localparam int unsigned RISE_ROOTS = 4;
  localparam int unsigned BEND_W = 16;
  localparam int unsigned LOW_W = KEEP_W / 2;
  localparam int unsigned HIGH_W = KEEP_W - LOW_W;
  localparam int unsigned PENDING_W = 2;

  // t_step grows by the sequencer's T_STEP_INCREMENT from one depth to the next
  localparam int T_STEP_INCREMENT = 256 * 32;

  // The rises and bends of the forms carry constant offsets, chosen so that the shifted roots
  // below need only the roots Q - 2, Q, Q + 2 and K - 2 to K + 4. A kept step adds them back.
  localparam int RiseOffset[FORMS] = '{-39, -15, -39};
  localparam int BendOffset[FORMS] = '{-31, -23, -31};

  // Squares of the step as a table, so that the load path holds no multiplier
  function automatic logic [(1<<STEP_W)-1:0][2*STEP_W-1:0] step_squares();
    for (int step = 0; step < (1 << STEP_W); step++) begin
      step_squares[step] = (2 * STEP_W)'(step * step);
    end
  endfunction

  localparam logic [(1<<STEP_W)-1:0][2*STEP_W-1:0] StepSquare = step_squares();

  // Value (high + pending) * 2^LOW_W + low, modulo 2^KEEP_W
  typedef struct packed {
    logic [HIGH_W-1:0]    high;
    logic [PENDING_W-1:0] pending;
    logic [LOW_W-1:0]     low;
  } split_t;

  typedef struct packed {
    split_t            residual;
    split_t            rise;
    logic [BEND_W-1:0] bend;
  } form_t;

  // Loop state, no reset because a group always loads it first
  form_t                  form_q         [     FORMS];
  logic  [    ROOT_W-1:0] keep_root_q;
  logic  [    STEP_W-1:0] step_q;
  logic  [    ROOT_W-1:0] pair_root_q    [     PAIRS];
  logic  [    ROOT_W-1:0] rise_root_q    [RISE_ROOTS];

  // Load values
  form_t                  form_load      [     FORMS];
  logic  [    ROOT_W-1:0] pair_root_load [     PAIRS];
  logic  [    ROOT_W-1:0] rise_root_load [RISE_ROOTS];
  logic  [    BEND_W-1:0] bend_base_load;
  logic  [      RX_W-1:0] rx_load;

  // Candidates, index 0 to 3 for a step change of -1 to +2
  logic  [    KEEP_W-1:0] residual_term  [     FORMS] [CANDIDATES];
  logic  [    KEEP_W-1:0] rise_term      [     FORMS] [CANDIDATES];
  form_t                  form_next      [     FORMS] [CANDIDATES];
  logic  [    BEND_W-1:0] bend_change    [CANDIDATES];
  logic  [    ROOT_W-1:0] keep_root_next [CANDIDATES];
  logic  [    STEP_W-1:0] step_next      [CANDIDATES];
  logic  [    ROOT_W-1:0] pair_root_next [     PAIRS] [CANDIDATES];
  logic  [    ROOT_W-1:0] rise_root_next [RISE_ROOTS] [CANDIDATES];
  logic  [      RX_W-1:0] rx_next        [CANDIDATES];

  // Selected next state
  form_t                  form_d         [     FORMS];
  logic  [    ROOT_W-1:0] keep_root_d;
  logic  [    STEP_W-1:0] step_d;
  logic  [    ROOT_W-1:0] pair_root_d    [     PAIRS];
  logic  [    ROOT_W-1:0] rise_root_d    [RISE_ROOTS];
  logic  [      RX_W-1:0] rx_d;

  logic  [     FORMS-1:0] negative;
  logic  [CANDIDATES-1:0] pick;
  logic  [CANDIDATES-1:0] take;
  logic                   walk_enable;

  function automatic split_t split_of(input logic [KEEP_W-1:0] value);
    return '{high: value[KEEP_W-1:LOW_W], pending: '0, low: value[LOW_W-1:0]};
  endfunction

  // Two split values and a word, the low half's carry out is left pending
  function automatic split_t split_sum(input split_t first, input split_t second,
                                       input logic [KEEP_W-1:0] third);
    logic [LOW_W+PENDING_W-1:0] low_sum;
    low_sum = (LOW_W + PENDING_W)'(first.low) + (LOW_W + PENDING_W)'(second.low)
        + (LOW_W + PENDING_W)'(third[LOW_W-1:0]);
    split_sum.low = low_sum[LOW_W-1:0];
    split_sum.pending = low_sum[LOW_W+:PENDING_W];
    split_sum.high = first.high + second.high + third[KEEP_W-1:LOW_W] + HIGH_W'(first.pending)
        + HIGH_W'(second.pending);
  endfunction

  // Four words, for the load
  function automatic split_t split_load(
      input logic [KEEP_W-1:0] first, input logic [KEEP_W-1:0] second,
      input logic [KEEP_W-1:0] third, input logic [KEEP_W-1:0] fourth);
    logic [LOW_W+PENDING_W-1:0] low_sum;
    low_sum = (LOW_W + PENDING_W)'(first[LOW_W-1:0]) + (LOW_W + PENDING_W)'(second[LOW_W-1:0])
        + (LOW_W + PENDING_W)'(third[LOW_W-1:0]) + (LOW_W + PENDING_W)'(fourth[LOW_W-1:0]);
    split_load.low = low_sum[LOW_W-1:0];
    split_load.pending = low_sum[LOW_W+:PENDING_W];
    split_load.high = first[KEEP_W-1:LOW_W] + second[KEEP_W-1:LOW_W] + third[KEEP_W-1:LOW_W]
        + fourth[KEEP_W-1:LOW_W];
  endfunction

  // The sign of high + pending, which only a high half of -4 to -1 can change
  function automatic logic split_negative(input logic [HIGH_W-1:0] high,
                                          input logic [PENDING_W-1:0] pending);
    return high[HIGH_W-1] && (!(&high[HIGH_W-2:2]) || {1'b0, high[1:0]} + {1'b0, pending} < 3'd4);
  endfunction

  function automatic logic [KEEP_W-1:0] root_above(input logic [ROOT_W-1:0] root,
                                                   input int unsigned shift, input logic [4:0] low);
    return (KEEP_W'(root) << shift) | KEEP_W'(low);
  endfunction

  function automatic logic [KEEP_W-1:0] root_below(input logic [ROOT_W-1:0] root,
                                                   input int unsigned shift, input logic [4:0] low);
    return (~KEEP_W'(root) << shift) | KEEP_W'(low);
  endfunction

  // Pick from the signs
  for (genvar form = 0; form < FORMS; form++) begin : g_sign
    assign negative[form] = split_negative(
        form_q[form].residual.high, form_q[form].residual.pending
    );
  end

  always_comb begin
    pick = '0;
    if (lane_walk_second) pick[1] = 1'b1;
    else if (!negative[2]) pick[3] = 1'b1;
    else if (!negative[1]) pick[2] = 1'b1;
    else if (!negative[0]) pick[1] = 1'b1;
    else pick[0] = 1'b1;
  end

  assign take = lane_walk_load ? '0 : pick;
  assign walk_enable = lane_walk_load || lane_walk_advance;

  // Third terms, -8d (2Q + 2d - 1 + 2 form) for the residuals and -8d K + 4d - 20d^2 - 8d form
  // for the rises, less the offsets
  assign residual_term[0][0] = root_above(pair_root_q[1], 4, 15);
  assign residual_term[0][1] = KEEP_W'(-RiseOffset[0]);
  assign residual_term[0][2] = root_below(pair_root_q[0], 4, 15);
  assign residual_term[0][3] = root_below(pair_root_q[1], 5, 23);
  assign residual_term[1][0] = root_above(pair_root_q[1], 4, 7);
  assign residual_term[1][1] = KEEP_W'(-RiseOffset[1]);
  assign residual_term[1][2] = root_below(pair_root_q[1], 4, 7);
  assign residual_term[1][3] = root_below(pair_root_q[2], 5, 31);
  assign residual_term[2][0] = root_above(pair_root_q[2], 4, 15);
  assign residual_term[2][1] = KEEP_W'(-RiseOffset[2]);
  assign residual_term[2][2] = root_below(pair_root_q[1], 4, 15);
  assign residual_term[2][3] = root_below(pair_root_q[2], 5, 23);

  assign rise_term[0][0] = root_above(rise_root_q[1], 3, 7);
  assign rise_term[0][1] = KEEP_W'(-BendOffset[0]);
  assign rise_term[0][2] = root_below(rise_root_q[0], 3, 7);
  assign rise_term[0][3] = root_below(rise_root_q[2], 4, 7);
  assign rise_term[1][0] = root_above(rise_root_q[1], 3, 7);
  assign rise_term[1][1] = KEEP_W'(-BendOffset[1]);
  assign rise_term[1][2] = root_below(rise_root_q[1], 3, 7);
  assign rise_term[1][3] = root_below(rise_root_q[3], 4, 15);
  assign rise_term[2][0] = root_above(rise_root_q[2], 3, 7);
  assign rise_term[2][1] = KEEP_W'(-BendOffset[2]);
  assign rise_term[2][2] = root_below(rise_root_q[1], 3, 7);
  assign rise_term[2][3] = root_below(rise_root_q[3], 4, 7);

  // Bend change, -16 u d - 8 d^2
  assign bend_change[0] = BEND_W'({step_q, 4'b0000}) - BEND_W'(8);
  assign bend_change[1] = '0;
  assign bend_change[2] = -BEND_W'({step_q, 4'b0000}) - BEND_W'(8);
  assign bend_change[3] = -BEND_W'({step_q, 5'b00000}) - BEND_W'(32);

  // Candidates
  for (genvar change = 0; change < CANDIDATES; change++) begin : g_candidate
    localparam int Delta = change - 1;

    for (genvar form = 0; form < FORMS; form++) begin : g_form
      assign form_next[form][change].residual = split_sum(
          form_q[form].residual, form_q[form].rise, residual_term[form][change]
      );
      assign form_next[form][change].rise = split_sum(
          form_q[form].rise, split_of(KEEP_W'($signed(form_q[form].bend))), rise_term[form][change]
      );
      assign form_next[form][change].bend = form_q[form].bend + bend_change[change];
    end

    for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
      assign pair_root_next[pair][change] = pair_root_q[pair] + ROOT_W'(step_q)
          + ROOT_W'(3 * Delta);
    end

    for (genvar rise = 0; rise < RISE_ROOTS; rise++) begin : g_rise
      assign rise_root_next[rise][change] = rise_root_q[rise] + ROOT_W'(step_q)
          + ROOT_W'(6 * Delta);
    end

    assign step_next[change] = step_q + STEP_W'(Delta);
    assign rx_next[change]   = RX_W'(keep_root_q + ROOT_W'(Delta));
  end

  assign keep_root_next[0] = pair_root_q[0];
  assign keep_root_next[1] = pair_root_q[1];
  assign keep_root_next[2] = pair_root_q[2];
  assign keep_root_next[3] = pair_root_q[2] + ROOT_W'(2);

  // Load, the state of the group's second token
  assign bend_base_load = BEND_W'(T_STEP_INCREMENT) - BEND_W'({StepSquare[lane_walk_step], 3'b000});

  assign form_load[0].residual = split_of(KEEP_W'(lane_walk_residual));
  assign form_load[1].residual = split_load(
      KEEP_W'(lane_walk_residual), ~KEEP_W'({lane_walk_rx, 3'b000}), KEEP_W'(1), '0
  );
  assign form_load[2].residual = split_load(
      KEEP_W'(lane_walk_residual), ~KEEP_W'({lane_walk_rx, 4'b0000}), KEEP_W'(-7), '0
  );

  for (genvar form = 0; form < FORMS; form++) begin : g_form_load
    assign form_load[form].rise = split_load(
        KEEP_W'(lane_walk_t_step),
        ~KEEP_W'(lane_walk_growth),
        ~KEEP_W'(8 * form * lane_walk_step),
        KEEP_W'(T_STEP_INCREMENT + RiseOffset[form] + 2)
    );
    assign form_load[form].bend = bend_base_load + BEND_W'(BendOffset[form]);
  end

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair_load
    assign pair_root_load[pair] = ROOT_W'(lane_walk_rx) + ROOT_W'(lane_walk_step)
        + ROOT_W'(2 * pair - 2);
  end

  for (genvar rise = 0; rise < RISE_ROOTS; rise++) begin : g_rise_load
    assign rise_root_load[rise] = ROOT_W'(lane_walk_rx) + ROOT_W'({lane_walk_step, 2'b00})
        + ROOT_W'(2 * rise - 2);
  end

  assign rx_load = lane_walk_rx - RX_W'(lane_walk_step);

  // One-hot selects, the load overrides the pick
  always_comb begin
    for (int form = 0; form < FORMS; form++) begin
      form_d[form] = lane_walk_load ? form_load[form] : '0;
      for (int change = 0; change < CANDIDATES; change++) begin
        form_d[form] = form_d[form] | ({$bits(form_t) {take[change]}} & form_next[form][change]);
      end
    end

    keep_root_d = lane_walk_load ? ROOT_W'(lane_walk_rx) : '0;
    step_d      = lane_walk_load ? lane_walk_step : '0;
    rx_d        = lane_walk_load ? rx_load : '0;
    for (int change = 0; change < CANDIDATES; change++) begin
      keep_root_d = keep_root_d | ({ROOT_W{take[change]}} & keep_root_next[change]);
      step_d      = step_d | ({STEP_W{take[change]}} & step_next[change]);
      rx_d        = rx_d | ({RX_W{take[change]}} & rx_next[change]);
    end

    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_root_d[pair] = lane_walk_load ? pair_root_load[pair] : '0;
      for (int change = 0; change < CANDIDATES; change++) begin
        pair_root_d[pair] = pair_root_d[pair]
            | ({ROOT_W{take[change]}} & pair_root_next[pair][change]);
      end
    end

    for (int rise = 0; rise < RISE_ROOTS; rise++) begin
      rise_root_d[rise] = lane_walk_load ? rise_root_load[rise] : '0;
      for (int change = 0; change < CANDIDATES; change++) begin
        rise_root_d[rise] = rise_root_d[rise]
            | ({ROOT_W{take[change]}} & rise_root_next[rise][change]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_enable) begin
      form_q      <= form_d;
      keep_root_q <= keep_root_d;
      step_q      <= step_d;
      pair_root_q <= pair_root_d;
      rise_root_q <= rise_root_d;
    end
  end

  // Distance of the token
  always_ff @(posedge clk) begin
    if (walk_enable) walk_lane_rx_s2 <= rx_d;
  end

endmodule
