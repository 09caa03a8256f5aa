// Proof harness of pst_bf_lane_walk: the walk's halves equal the exact forms at every step
//
// The harness plays the lane for one line. A load gives the walk the seeds of a group whose first
// depth has a free radicand, a free t_step and a free first step, and t_step then grows by
// 256 x 32 per token, as the sequencer makes it. We hold the walk's three residual forms, rises
// and bends in exact arithmetic and step them with their own pick. The reference harness proves
// that this pick is the step change of the rounded root and that the forms stay within 2^24, so
// both facts are assumed here. This harness proves that the walk's halves equal the exact forms
// modulo 2^26, so its RX is the reference root.
module formal_bf_walk
  import pst_bf_pkg::*;
  import formal_bf_walk_pkg::*;
(
    input logic                 clk,
    input logic                 load_request,
    input logic                 advance_request,
    input logic  [    RX_W-1:0] first_root,
    input logic  [  STEP_W-1:0] first_step,
    input wide_t                first_residual,
    input logic  [T_STEP_W-1:0] first_t_step,
    input wide_t                first_growth
);

  localparam int unsigned KEEP_W = 26;
  localparam int unsigned GROWTH_W = 28;
  localparam int unsigned LOW_W = KEEP_W / 2;

  // Walk under proof
  logic                  walk_load;
  logic                  walk_advance;
  logic                  walk_second;
  logic [      RX_W-1:0] walk_rx;
  logic [    STEP_W-1:0] walk_step;
  logic [RESIDUAL_W-1:0] walk_residual;
  logic [  GROWTH_W-1:0] walk_growth;
  logic [  T_STEP_W-1:0] walk_t_step;
  logic [      RX_W-1:0] walk_lane_rx_s2;

  pst_bf_lane_walk #(
      .KEEP_W  (KEEP_W),
      .GROWTH_W(GROWTH_W)
  ) u_walk (
      .clk               (clk),
      .lane_walk_load    (walk_load),
      .lane_walk_rx      (walk_rx),
      .lane_walk_step    (walk_step),
      .lane_walk_residual(walk_residual),
      .lane_walk_growth  (walk_growth),
      .lane_walk_advance (walk_advance),
      .lane_walk_second  (walk_second),
      .lane_walk_t_step  (walk_t_step),
      .walk_lane_rx_s2   (walk_lane_rx_s2)
  );

  // Reference state after the last token, R is its root and v the step that led to it
  logic  init_q = 1'b1;
  logic  group_q;
  logic  second_q;
  wide_t t_step_q;
  wide_t step_square_q;
  wide_t root_q;
  wide_t step_q;

  // The walk's forms in exact arithmetic, stepped with their own pick
  form_t mirror_q   [3];
  form_t mirror_next[3];
  form_t mirror_load[3];
  logic [1:0] mirror_pick;
  logic mirror_in_range;

  // Load, the group's first depth and the seeds of its second
  wide_t first_step_square;
  wide_t second_root;
  wide_t second_residual;

  assign first_step_square = wide_t'((2 * STEP_W)'(first_step) * (2 * STEP_W)'(first_step));
  assign second_root = wide_t'(first_root) + wide_t'(first_step);
  assign second_residual = first_residual + wide_t'(first_t_step) - first_growth;

  // Next token, a change c of the step from -1 to +2, w = v + c and w^2 = v^2 + 2vc + c^2
  logic  [1:0] change;
  wide_t       next_step;
  wide_t       next_root;
  wide_t       next_step_square;

  assign mirror_pick = form_pick(mirror_q[0].residual, mirror_q[1].residual, mirror_q[2].residual);
  assign mirror_in_range = form_in_range(
      mirror_q[0].residual
  ) && form_in_range(
      mirror_q[1].residual
  ) && form_in_range(
      mirror_q[2].residual
  );

  assign change = walk_second ? 2'd1 : mirror_pick;
  assign next_step = step_q + wide_t'(change) - 1;
  assign next_root = root_q + next_step;

  always_comb begin
    case (change)
      2'd0: next_step_square = step_square_q - 2 * step_q + 1;
      2'd2: next_step_square = step_square_q + 2 * step_q + 1;
      2'd3: next_step_square = step_square_q + 4 * step_q + 4;
      default: next_step_square = step_square_q;
    endcase
  end

  for (genvar form = 0; form < 3; form++) begin : g_mirror
    assign mirror_next[form] = form_next(form, change, mirror_q[form], root_q, step_q);
    assign mirror_load[form] = form_load(
        form,
        second_residual,
        second_root,
        wide_t'(first_t_step),
        first_growth,
        wide_t'(first_step),
        first_step_square
    );
  end

  // Drive the walk as the lane does
  assign walk_load     = load_request;
  assign walk_advance  = advance_request && !load_request;
  assign walk_second   = second_q;
  assign walk_rx       = RX_W'(second_root);
  assign walk_step     = first_step;
  assign walk_residual = RESIDUAL_W'(second_residual);
  assign walk_growth   = GROWTH_W'(first_growth + 8 * first_step_square);
  assign walk_t_step   = load_request ? first_t_step : T_STEP_W'(t_step_q);

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    if (init_q) begin
      group_q  <= 1'b0;
      second_q <= 1'b0;
    end else if (walk_load) begin
      group_q       <= 1'b1;
      second_q      <= 1'b1;
      t_step_q      <= wide_t'(first_t_step);
      step_square_q <= first_step_square;
      root_q        <= wide_t'(first_root);
      step_q        <= wide_t'(first_step);
      mirror_q      <= mirror_load;
    end else if (walk_advance) begin
      second_q      <= 1'b0;
      t_step_q      <= t_step_q + T_STEP_INCREMENT;
      step_square_q <= next_step_square;
      root_q        <= next_root;
      step_q        <= next_step;
      mirror_q      <= mirror_next;
    end
  end

  // Allowed geometry
  always_comb begin
    if (!init_q) begin
      assume (!advance_request || group_q || load_request);
      if (walk_load) begin
        // r >= z >= 16 samples
        assume (first_root >= ROOT_MIN);
        assume (int'(first_step) <= STEP_MAX);
        assume (second_root < (1 << RX_W));
        assume (first_t_step >= T_STEP_MIN && first_t_step <= T_STEP_MAX);
        assume (first_t_step[7:0] == 8'd0);
        assume (first_residual >= 0 && first_residual < 8 * wide_t'(first_root));
        assume (first_growth >= 0 && first_growth < (wide_t'(1) <<< GROWTH_LIMIT_W));
        assume (second_residual >= 0 && second_residual < 8 * second_root);
      end
      if (walk_advance) begin
        assume (mirror_in_range);
        assume (next_step >= 0 && next_step <= STEP_MAX);
        assume (next_root < (1 << RX_W));
      end
    end
  end

  // A form of the walk holds (high + pending) 2^LOW_W + low, so its low half is exact and its
  // high half is exact once the pending carry is added
  typedef struct packed {
    logic [KEEP_W-LOW_W-1:0] high;
    logic [1:0]              pending;
    logic [LOW_W-1:0]        low;
  } split_t;

  split_t form_residual[3];
  split_t form_rise[3];

  for (genvar form = 0; form < 3; form++) begin : g_form
    assign form_residual[form] = u_walk.form_q[form].residual;
    assign form_rise[form]     = u_walk.form_q[form].rise;
  end

  function automatic logic split_matches(input split_t value, input wide_t expected);
    return value.low == expected[LOW_W-1:0]
        && value.high + (KEEP_W - LOW_W)'(value.pending) == expected[KEEP_W-1:LOW_W];
  endfunction

  // The walk's state against the reference, with P = R + v, Q = P + v and K = Q + 3v
  wide_t kept_root;
  wide_t pair_root;
  wide_t rise_root;
  wide_t kept_bend;

  assign kept_root = root_q + step_q;
  assign pair_root = kept_root + step_q;
  assign rise_root = pair_root + 3 * step_q;
  assign kept_bend = T_STEP_INCREMENT - 8 * step_square_q;

  // The walk follows the exact forms and shows the root
  always_comb begin
    if (!init_q && group_q) begin
      walk_rounded_root : assert (walk_lane_rx_s2 == RX_W'(root_q));
      check_walk_keep_root : assert (u_walk.keep_root_q == (RX_W + 1)'(kept_root));
      check_walk_step : assert (u_walk.step_q == STEP_W'(step_q));
      check_walk_range :
      assert (root_q >= ROOT_MIN && root_q < (1 << RX_W) && step_q >= 0 && step_q <= STEP_MAX);
      // The bends stay narrow, since they follow the step's square
      check_walk_step_square :
      assert (step_square_q == wide_t'((2 * STEP_W)'(step_q) * (2 * STEP_W)'(step_q)));
      check_walk_mirror_bend :
      assert (mirror_q[0].bend == kept_bend - 31 && mirror_q[1].bend == kept_bend - 23
              && mirror_q[2].bend == kept_bend - 31);
    end
  end

  // The walk's halves against the exact forms
  for (genvar form = 0; form < 3; form++) begin : g_form_invariant
    always_comb begin
      if (!init_q && group_q) begin
        check_walk_residual : assert (split_matches(form_residual[form], mirror_q[form].residual));
        check_walk_rise : assert (split_matches(form_rise[form], mirror_q[form].rise));
        check_walk_bend : assert (u_walk.form_q[form].bend == 16'(mirror_q[form].bend));
      end
    end
  end

  for (genvar pair = 0; pair < 3; pair++) begin : g_pair_invariant
    always_comb begin
      if (!init_q && group_q) begin
        check_walk_pair_root :
        assert (u_walk.pair_root_q[pair] == (RX_W + 1)'(pair_root + 2 * pair - 2));
      end
    end
  end

  for (genvar rise = 0; rise < 4; rise++) begin : g_rise_invariant
    always_comb begin
      if (!init_q && group_q) begin
        check_walk_rise_root :
        assert (u_walk.rise_root_q[rise] == (RX_W + 1)'(rise_root + 2 * rise - 2));
      end
    end
  end

endmodule
