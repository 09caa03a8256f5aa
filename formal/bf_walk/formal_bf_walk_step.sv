// One token of the walk's reference from any state that satisfies its invariant
//
// The state is free and meets the invariant by assumption. The three forms are not state here,
// each is defined by its invariant from R, v, H, t_step, the growth and v^2. CHANGE is the step
// change index of the token (0 to 3 for -1 to +2), fixed so that the solver sees every sum of
// the forms as one linear term.
module formal_bf_walk_step
  import pst_bf_pkg::*;
  import formal_bf_walk_pkg::*;
#(
    parameter int unsigned CHANGE = 1
) (
    input wide_t root,
    input wide_t step,
    input wide_t residual,
    input wide_t t_step,
    input wide_t growth,
    input wide_t step_square
);

  // One token from the state, a change c of the step from -1 to +2. With P = R + v and w = v + c,
  // (2(R + w) - 1)^2 = S + growth + 4c (2P - 1) + 4c^2 and w^2 = v^2 + 2vc + c^2.
  logic  [1:0] change;
  wide_t       kept_odd;
  wide_t       next_step;
  wide_t       next_root;
  wide_t       next_square_change;
  wide_t       next_step_square;
  wide_t       next_residual;
  wide_t       next_growth;
  wide_t       next_t_step;

  assign change        = 2'(CHANGE);
  assign kept_odd      = multiple(root + step, 2) - 1;
  assign next_step     = step + wide_t'(change) - 1;
  assign next_root     = root + next_step;
  assign next_residual = residual + t_step - next_square_change;
  assign next_growth   = next_square_change + multiple(next_step_square, 8);
  assign next_t_step   = t_step + wide_t'(T_STEP_INCREMENT);

  always_comb begin
    case (change)
      2'd0: begin
        next_square_change = growth - multiple(kept_odd, 4) + 4;
        next_step_square   = step_square - multiple(step, 2) + 1;
      end
      2'd2: begin
        next_square_change = growth + multiple(kept_odd, 4) + 4;
        next_step_square   = step_square + multiple(step, 2) + 1;
      end
      2'd3: begin
        next_square_change = growth + multiple(kept_odd, 8) + 16;
        next_step_square   = step_square + multiple(step, 4) + 4;
      end
      default: begin
        next_square_change = growth;
        next_step_square   = step_square;
      end
    endcase
  end

  // Forms now and after the token
  form_t form_now          [3];
  form_t form_next_value   [3];
  form_t form_next_expected[3];

  for (genvar form = 0; form < 3; form++) begin : g_form
    assign form_now[form] = form_of(form, root, step, residual, t_step, growth, step_square);
    assign form_next_value[form] = form_next(form, change, form_now[form], root, step);
    assign form_next_expected[form] = form_of(
        form, next_root, next_step, next_residual, next_t_step, next_growth, next_step_square
    );
  end

  logic token_valid;

  assign token_valid = state_valid(
      root, step, residual, t_step, growth, step_square
  ) && next_step >= 0 && next_step <= STEP_MAX && next_root < (1 << RX_W) && t_step <= T_STEP_MAX &&
      next_residual >= 0 && next_residual < 8 * next_root && next_growth >= 0 &&
      next_growth < (wide_t'(1) <<< GROWTH_LIMIT_W);

  always_comb begin
    assume (token_valid);
    reach_token : cover (token_valid);
  end

  // Lemmas
  always_comb begin
    pick_is_reference :
    assert (form_pick(form_now[0].residual, form_now[1].residual, form_now[2].residual) == change);
    forms_in_range :
    assert (form_in_range(
        form_now[0].residual
    ) && form_in_range(
        form_now[1].residual
    ) && form_in_range(
        form_now[2].residual
    ));
    next_state_valid :
    assert (state_valid(
        next_root, next_step, next_residual, next_t_step, next_growth, next_step_square
    ));
  end

  for (genvar form = 0; form < 3; form++) begin : g_lemma
    always_comb begin
      next_residual_form :
      assert (form_next_value[form].residual == form_next_expected[form].residual);
      next_rise_form : assert (form_next_value[form].rise == form_next_expected[form].rise);
      next_bend_form : assert (form_next_value[form].bend == form_next_expected[form].bend);
    end
  end

endmodule
