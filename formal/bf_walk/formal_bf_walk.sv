// Proof harness of pst_bf_lane_walk: the walk equals the rounded root at every step
//
// The harness plays the lane for one line. A load gives the walk the seeds of a group whose first
// depth has a free radicand RT, a free t_step and a free first step. From then on RT grows by
// t_step and t_step by 256 x 32 per token, as the sequencer makes them. The reference root R of
// each depth is fixed by assumption: the residual H = RT - (2R - 1)^2 lies in 0 to 8R - 1, which
// is (2R - 1)^2 <= RT < (2R + 1)^2. The assumed geometry keeps R at 1,024 (16 samples) or more,
// the step of R within 0 to 33 and its change within -1 to +2.
//
// RT is held as H, and the square's growth to the next depth by its exact differences, so every
// step is linear and the proof goes by induction. At the load H and the growth are free inputs
// rather than products, because a 20-bit multiplier stalls the solver. The proof then covers every
// start, the true squares among them, and the walk never relies on the square.
//
// The proof has two parts, each an induction of depth 1. Part 0 holds the walk's residual forms,
// rises and bends in exact arithmetic and proves that their pick is the reference's step change
// and that the forms stay within 2^24. Part 1 takes those two facts as assumptions and proves that
// the walk's halves equal the exact forms modulo 2^26, so its RX is the reference root.
module formal_bf_walk
  import pst_bf_pkg::*;
#(
    parameter int unsigned WIDE_W = 32,
    // 0 proves the exact forms against the reference, 1 the walk against the exact forms
    parameter int unsigned PART   = 0
) (
    input logic                clk,
    input logic                load_request,
    input logic                advance_request,
    input logic [         1:0] change_index,
    input logic [    RX_W-1:0] first_root,
    input logic [  STEP_W-1:0] first_step,
    input logic [  WIDE_W-1:0] first_residual,
    input logic [T_STEP_W-1:0] first_t_step,
    input logic [  WIDE_W-1:0] first_growth
);

  localparam int unsigned KEEP_W = 26;
  localparam int unsigned GROWTH_W = 28;
  localparam int unsigned LOW_W = KEEP_W / 2;
  localparam int STEP_MAX = 33;
  localparam int ROOT_MIN = 1024;
  localparam longint T_STEP_INCREMENT = 256 * 32;
  // t_step is 256 ZK + 4096 for a depth ZK from 1,024 (16 samples) to 196,608 (3,072 samples)
  localparam longint T_STEP_MIN = 256 * 1024 + 4096;
  localparam longint T_STEP_MAX = 256 * 196608 + 4096;

  typedef logic signed [WIDE_W-1:0] wide_t;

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
  wide_t residual_q;
  wide_t t_step_q;
  wide_t growth_q;
  wide_t step_square_q;
  wide_t root_q;
  wide_t step_q;

  // The walk's forms in exact arithmetic, with the same recurrence as the walk's candidates. They
  // split the proof in two: the forms against the reference, and the walk's halves against them.
  localparam int RiseOffset[3] = '{-39, -15, -39};
  localparam int BendOffset[3] = '{-31, -23, -31};

  wide_t mirror_residual_q   [3];
  wide_t mirror_rise_q       [3];
  wide_t mirror_bend_q       [3];
  wide_t mirror_residual_next[3];
  wide_t mirror_rise_next    [3];
  wide_t mirror_bend_next    [3];
  wide_t mirror_residual_load[3];
  wide_t mirror_rise_load    [3];
  wide_t mirror_bend_load    [3];
  wide_t pair_odd;
  wide_t rise_root_now;
  wide_t signed_change;

  // Load, the group's first depth and the seeds of its second
  wide_t first_step_square;
  wide_t second_root;
  wide_t second_residual;

  assign first_step_square = wide_t'((2 * STEP_W)'(first_step) * (2 * STEP_W)'(first_step));
  assign second_root = wide_t'(first_root) + wide_t'(first_step);
  assign second_residual = wide_t'(first_residual) + wide_t'(first_t_step) - wide_t'(first_growth);

  // Next token, a change c of the step from -1 to +2. With P = R + v and w = v + c,
  // (2(R + w) - 1)^2 = S + growth + 4c (2P - 1) + 4c^2 and w^2 = v^2 + 2vc + c^2.
  logic  [1:0] change;
  wide_t       kept_odd;
  wide_t       next_step;
  wide_t       next_root;
  wide_t       next_square_change;
  wide_t       next_step_square;
  wide_t       next_residual;
  wide_t       next_growth;

  logic  [1:0] mirror_pick;
  logic        mirror_in_range;

  always_comb begin
    if (mirror_residual_q[2] >= 0) mirror_pick = 2'd3;
    else if (mirror_residual_q[1] >= 0) mirror_pick = 2'd2;
    else if (mirror_residual_q[0] >= 0) mirror_pick = 2'd1;
    else mirror_pick = 2'd0;
    mirror_in_range = 1'b1;
    for (int form = 0; form < 3; form++) begin
      mirror_in_range = mirror_in_range && mirror_residual_q[form] >= -(wide_t'(1) << 24)
          && mirror_residual_q[form] < (wide_t'(1) << 24);
    end
  end

  // The second part takes the exact forms' own pick, which the first part proves to be the
  // reference's
  assign change = walk_second ? 2'd1 : PART == 1 ? mirror_pick : change_index;
  assign kept_odd = 2 * (root_q + step_q) - 1;
  assign next_step = step_q + wide_t'(change) - 1;
  assign next_root = root_q + next_step;
  assign next_residual = residual_q + t_step_q - next_square_change;
  assign next_growth = next_square_change + 8 * next_step_square;

  always_comb begin
    case (change)
      2'd0: begin
        next_square_change = growth_q - 4 * kept_odd + 4;
        next_step_square   = step_square_q - 2 * step_q + 1;
      end
      2'd2: begin
        next_square_change = growth_q + 4 * kept_odd + 4;
        next_step_square   = step_square_q + 2 * step_q + 1;
      end
      2'd3: begin
        next_square_change = growth_q + 8 * kept_odd + 16;
        next_step_square   = step_square_q + 4 * step_q + 4;
      end
      default: begin
        next_square_change = growth_q;
        next_step_square   = step_square_q;
      end
    endcase
  end

  assign pair_odd      = 2 * (root_q + 2 * step_q) - 1;
  assign rise_root_now = root_q + 5 * step_q;
  assign signed_change = wide_t'(change) - 1;

  always_comb begin
    for (int form = 0; form < 3; form++) begin
      case (change)
        2'd0: begin
          mirror_residual_next[form] = mirror_residual_q[form] + mirror_rise_q[form]
              + 8 * (pair_odd - 2 + 2 * form) - RiseOffset[form];
          mirror_rise_next[form] = mirror_rise_q[form] + mirror_bend_q[form]
              + 8 * rise_root_now - 24 + 8 * form - BendOffset[form];
          mirror_bend_next[form] = mirror_bend_q[form] + 16 * step_q - 8;
        end
        2'd2: begin
          mirror_residual_next[form] = mirror_residual_q[form] + mirror_rise_q[form]
              - 8 * (pair_odd + 2 + 2 * form) - RiseOffset[form];
          mirror_rise_next[form] = mirror_rise_q[form] + mirror_bend_q[form]
              - 8 * rise_root_now - 16 - 8 * form - BendOffset[form];
          mirror_bend_next[form] = mirror_bend_q[form] - 16 * step_q - 8;
        end
        2'd3: begin
          mirror_residual_next[form] = mirror_residual_q[form] + mirror_rise_q[form]
              - 16 * (pair_odd + 4 + 2 * form) - RiseOffset[form];
          mirror_rise_next[form] = mirror_rise_q[form] + mirror_bend_q[form]
              - 16 * rise_root_now - 72 - 16 * form - BendOffset[form];
          mirror_bend_next[form] = mirror_bend_q[form] - 32 * step_q - 32;
        end
        default: begin
          mirror_residual_next[form] = mirror_residual_q[form] + mirror_rise_q[form]
              - RiseOffset[form];
          mirror_rise_next[form] = mirror_rise_q[form] + mirror_bend_q[form] - BendOffset[form];
          mirror_bend_next[form] = mirror_bend_q[form];
        end
      endcase
      mirror_residual_load[form] = second_residual - 8 * form * second_root - (form == 2 ? 8 : 0);
      mirror_rise_load[form] = wide_t'(first_t_step) + T_STEP_INCREMENT - wide_t'(first_growth)
          - 8 * first_step_square - 8 * form * wide_t'(first_step) + RiseOffset[form];
      mirror_bend_load[form] = T_STEP_INCREMENT - 8 * first_step_square + BendOffset[form];
    end
  end

  // Drive the walk as the lane does
  assign walk_load     = load_request;
  assign walk_advance  = advance_request && !load_request;
  assign walk_second   = second_q;
  assign walk_rx       = RX_W'(second_root);
  assign walk_step     = first_step;
  assign walk_residual = RESIDUAL_W'(second_residual);
  assign walk_growth   = GROWTH_W'(wide_t'(first_growth) + 8 * first_step_square);
  assign walk_t_step   = load_request ? first_t_step : T_STEP_W'(t_step_q);

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    if (init_q) begin
      group_q  <= 1'b0;
      second_q <= 1'b0;
    end else if (walk_load) begin
      group_q           <= 1'b1;
      second_q          <= 1'b1;
      residual_q        <= wide_t'(first_residual);
      t_step_q          <= wide_t'(first_t_step);
      growth_q          <= wide_t'(first_growth);
      step_square_q     <= first_step_square;
      root_q            <= wide_t'(first_root);
      step_q            <= wide_t'(first_step);
      mirror_residual_q <= mirror_residual_load;
      mirror_rise_q     <= mirror_rise_load;
      mirror_bend_q     <= mirror_bend_load;
    end else if (walk_advance) begin
      second_q          <= 1'b0;
      residual_q        <= next_residual;
      t_step_q          <= t_step_q + T_STEP_INCREMENT;
      growth_q          <= next_growth;
      step_square_q     <= next_step_square;
      root_q            <= next_root;
      step_q            <= next_step;
      mirror_residual_q <= mirror_residual_next;
      mirror_rise_q     <= mirror_rise_next;
      mirror_bend_q     <= mirror_bend_next;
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
        assume (wide_t'(first_residual) >= 0 && wide_t'(first_residual) < 8 * wide_t'(first_root));
        assume (wide_t'(first_growth) >= 0 && wide_t'(first_growth) < (wide_t'(1) << 28));
        assume (second_residual >= 0 && second_residual < 8 * second_root);
      end
      if (walk_advance && PART == 1) begin
        assume (mirror_in_range);
        assume (next_step >= 0 && next_step <= STEP_MAX);
        assume (next_root < (1 << RX_W));
      end
      if (walk_advance && PART == 0) begin
        assume (next_step >= 0 && next_step <= STEP_MAX);
        assume (next_root < (1 << RX_W));
        assume (t_step_q <= T_STEP_MAX);
        assume (next_residual >= 0 && next_residual < 8 * next_root);
        // True of every square and its growth, and it keeps the wide sums from wrapping
        assume (next_growth >= 0 && next_growth < (wide_t'(1) << 28));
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
  wide_t kept_residual;
  wide_t kept_rise;
  wide_t kept_bend;

  assign kept_root     = root_q + step_q;
  assign pair_root     = kept_root + step_q;
  assign rise_root     = pair_root + 3 * step_q;
  assign kept_residual = residual_q + t_step_q - growth_q;
  assign kept_rise     = t_step_q + T_STEP_INCREMENT - growth_q - 8 * step_square_q;
  assign kept_bend     = T_STEP_INCREMENT - 8 * step_square_q;

  // Part 0, the exact forms follow the reference and pick its root
  if (PART == 0) begin : g_reference
    always_comb begin
      if (!init_q && group_q) begin
        check_mirror_residual : assert (mirror_residual_q[0] == kept_residual);
        check_mirror_residual_less_8p :
        assert (mirror_residual_q[1] == mirror_residual_q[0] - 8 * kept_root);
        check_mirror_residual_less_16p :
        assert (mirror_residual_q[2] == mirror_residual_q[0] - 16 * kept_root - 8);
        check_mirror_rise : assert (mirror_rise_q[0] == kept_rise - 39);
        check_mirror_rise_less_8v : assert (mirror_rise_q[1] == mirror_rise_q[0] - 8 * step_q + 24);
        check_mirror_rise_less_16v : assert (mirror_rise_q[2] == mirror_rise_q[0] - 16 * step_q);
        check_mirror_bend : assert (mirror_bend_q[0] == kept_bend - 31);
        check_mirror_bend_less_8v : assert (mirror_bend_q[1] == mirror_bend_q[0] + 8);
        check_mirror_bend_less_16v : assert (mirror_bend_q[2] == mirror_bend_q[0]);
        check_reference_range :
        assert (root_q >= ROOT_MIN && root_q < (1 << RX_W) && step_q >= 0 && step_q <= STEP_MAX);
        check_reference_step_square :
        assert (step_square_q == wide_t'((2 * STEP_W)'(step_q) * (2 * STEP_W)'(step_q)));
        check_reference_t_step :
        assert (t_step_q >= T_STEP_MIN && t_step_q <= T_STEP_MAX + T_STEP_INCREMENT);
        check_reference_root : assert (residual_q >= 0 && residual_q < 8 * root_q);
        check_reference_growth : assert (growth_q >= 0 && growth_q < (wide_t'(1) << 28));
        if (walk_advance) begin
          mirror_picks_root : assert (mirror_pick == change);
          mirror_range : assert (mirror_in_range);
        end
      end
    end
  end

  // Part 1, the walk follows the exact forms and shows the root
  if (PART == 1) begin : g_walk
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
        assert (mirror_bend_q[0] == kept_bend - 31
                                         && mirror_bend_q[1] == kept_bend - 23
                                         && mirror_bend_q[2] == kept_bend - 31);
      end
    end

    // The walk's halves against the exact forms
    for (genvar form = 0; form < 3; form++) begin : g_form_invariant
      always_comb begin
        if (!init_q && group_q) begin
          check_walk_residual :
          assert (split_matches(form_residual[form], mirror_residual_q[form]));
          check_walk_rise : assert (split_matches(form_rise[form], mirror_rise_q[form]));
          check_walk_bend : assert (u_walk.form_q[form].bend == 16'(mirror_bend_q[form]));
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
  end

endmodule
