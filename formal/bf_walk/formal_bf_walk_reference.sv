// Reference half of the walk's proof: the load and every token keep the reference invariant
//
// The invariant ties the three forms to the reference state and bounds that state. The load
// lemma shows that a load lands in it, and each token lemma (one per step change) shows that a
// token from it lands in it again, with the forms' pick equal to the reference's step change and
// the forms within 2^24. Together they are the induction of the sequential harness.
module formal_bf_walk_reference
  import pst_bf_pkg::*;
  import formal_bf_walk_pkg::*;
(
    input logic  [    RX_W-1:0] first_root,
    input logic  [  STEP_W-1:0] first_step,
    input wide_t                first_residual,
    input logic  [T_STEP_W-1:0] first_t_step,
    input wide_t                first_growth,
    input wide_t [         3:0] root,
    input wide_t [         3:0] step,
    input wide_t [         3:0] residual,
    input wide_t [         3:0] t_step,
    input wide_t [         3:0] growth,
    input wide_t [         3:0] step_square
);

  // Load, the reference takes the group's first depth and the forms its second
  wide_t first_step_square;
  wide_t second_root;
  wide_t second_residual;
  form_t form_load_value   [3];
  form_t form_load_expected[3];
  logic  load_valid;

  assign first_step_square = wide_t'((2 * STEP_W)'(first_step) * (2 * STEP_W)'(first_step));
  assign second_root = wide_t'(first_root) + wide_t'(first_step);
  assign second_residual = first_residual + wide_t'(first_t_step) - first_growth;

  for (genvar form = 0; form < 3; form++) begin : g_form
    assign form_load_value[form] = form_load(
        form,
        second_residual,
        second_root,
        wide_t'(first_t_step),
        first_growth,
        wide_t'(first_step),
        first_step_square
    );
    assign form_load_expected[form] = form_of(
        form,
        wide_t'(first_root),
        wide_t'(first_step),
        first_residual,
        wide_t'(first_t_step),
        first_growth,
        first_step_square
    );
  end

  assign load_valid = first_root >= ROOT_MIN && int'(first_step) <= STEP_MAX
      && second_root < (1 << RX_W)
      && first_t_step >= T_STEP_MIN && first_t_step <= T_STEP_MAX && first_t_step[7:0] == 8'd0
      && first_residual >= 0 && first_residual < 8 * wide_t'(first_root)
      && first_growth >= 0 && first_growth < (wide_t'(1) <<< GROWTH_LIMIT_W)
      && second_residual >= 0 && second_residual < 8 * second_root;

  always_comb begin
    assume (load_valid);
    reach_load : cover (load_valid);
  end

  // Load lemma
  for (genvar form = 0; form < 3; form++) begin : g_load_lemma
    always_comb begin
      load_form : assert (form_load_value[form] == form_load_expected[form]);
    end
  end

  always_comb begin
    load_state_valid :
    assert (state_valid(
        wide_t'(first_root),
        wide_t'(first_step),
        first_residual,
        wide_t'(first_t_step),
        first_growth,
        first_step_square
    ));
  end

  // Token lemmas, one per step change
  for (genvar change = 0; change < 4; change++) begin : g_change
    formal_bf_walk_step #(
        .CHANGE(change)
    ) u_step (
        .root       (root[change]),
        .step       (step[change]),
        .residual   (residual[change]),
        .t_step     (t_step[change]),
        .growth     (growth[change]),
        .step_square(step_square[change])
    );
  end

endmodule
