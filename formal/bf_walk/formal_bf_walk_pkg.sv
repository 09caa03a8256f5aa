// Exact-arithmetic forms of the receive-distance walk, shared by its proof harnesses
package formal_bf_walk_pkg;

  import pst_bf_pkg::*;

  typedef logic signed [31:0] wide_t;

  // Geometry, a depth from 1,024 (16 samples) to 196,608 (3,072 samples)
  localparam int STEP_MAX = 33;
  localparam int ROOT_MIN = 1024;
  localparam longint T_STEP_INCREMENT = 256 * 32;
  localparam longint T_STEP_MIN = 256 * 1024 + 4096;
  localparam longint T_STEP_MAX = 256 * 196608 + 4096;
  localparam int GROWTH_LIMIT_W = 28;
  localparam int FORM_LIMIT_W = 24;

  localparam int RiseOffset[3] = '{-39, -15, -39};
  localparam int BendOffset[3] = '{-31, -23, -31};

  typedef struct packed {
    wide_t residual;
    wide_t rise;
    wide_t bend;
  } form_t;

  // A constant multiple as a sum of doublings. Written as a product, it would reach the solver as
  // a bit slice, and the sums of the proof would no longer be linear terms it can normalize.
  function automatic wide_t multiple(input wide_t value, input int factor);
    wide_t doubled;
    multiple = '0;
    doubled  = value;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (factor[bit_index]) multiple = multiple + doubled;
      doubled = doubled + doubled;
    end
  endfunction

  // One form's next value for a step change of change - 1, with the walk's own recurrence
  function automatic form_t form_next(input int form, input logic [1:0] change, input form_t now,
                                      input wide_t root, input wide_t step);
    wide_t pair_odd;
    wide_t rise_root;
    pair_odd  = multiple(root + multiple(step, 2), 2) - 1;
    rise_root = root + multiple(step, 5);
    case (change)
      2'd0: begin
        form_next.residual = now.residual + now.rise + multiple(pair_odd - 2 + 2 * form, 8) -
            RiseOffset[form];
        form_next.rise = now.rise + now.bend + multiple(rise_root, 8) - 24 + 8 * form -
            BendOffset[form];
        form_next.bend = now.bend + multiple(step, 16) - 8;
      end
      2'd2: begin
        form_next.residual = now.residual + now.rise - multiple(pair_odd + 2 + 2 * form, 8) -
            RiseOffset[form];
        form_next.rise = now.rise + now.bend - multiple(rise_root, 8) - 16 - 8 * form -
            BendOffset[form];
        form_next.bend = now.bend - multiple(step, 16) - 8;
      end
      2'd3: begin
        form_next.residual = now.residual + now.rise - multiple(pair_odd + 4 + 2 * form, 16) -
            RiseOffset[form];
        form_next.rise = now.rise + now.bend - multiple(rise_root, 16) - 72 - 16 * form -
            BendOffset[form];
        form_next.bend = now.bend - multiple(step, 32) - 32;
      end
      default: begin
        form_next.residual = now.residual + now.rise - RiseOffset[form];
        form_next.rise = now.rise + now.bend - BendOffset[form];
        form_next.bend = now.bend;
      end
    endcase
  endfunction

  // One form at the load, the state of the group's second token
  function automatic form_t form_load(
      input int form, input wide_t second_residual, input wide_t second_root, input wide_t t_step,
      input wide_t growth, input wide_t step, input wide_t step_square);
    form_load.residual = second_residual - multiple(second_root, 8 * form) - (form == 2 ? 8 : 0);
    form_load.rise = t_step + wide_t'(T_STEP_INCREMENT) - growth - multiple(step_square, 8) -
        multiple(step, 8 * form) + RiseOffset[form];
    form_load.bend = wide_t'(T_STEP_INCREMENT) - multiple(step_square, 8) + BendOffset[form];
  endfunction

  // The forms of a reference state, its invariant, with P = R + v
  function automatic form_t form_of(input int form, input wide_t root, input wide_t step,
                                    input wide_t residual, input wide_t t_step, input wide_t growth,
                                    input wide_t step_square);
    wide_t kept_root;
    wide_t kept_residual;
    wide_t kept_rise;
    wide_t kept_bend;
    kept_root = root + step;
    kept_residual = residual + t_step - growth;
    kept_rise = t_step + wide_t'(T_STEP_INCREMENT) - growth - multiple(step_square, 8);
    kept_bend = wide_t'(T_STEP_INCREMENT) - multiple(step_square, 8);
    case (form)
      1: begin
        form_of.residual = kept_residual - multiple(kept_root, 8);
        form_of.rise     = kept_rise - 39 - multiple(step, 8) + 24;
        form_of.bend     = kept_bend - 31 + 8;
      end
      2: begin
        form_of.residual = kept_residual - multiple(kept_root, 16) - 8;
        form_of.rise     = kept_rise - 39 - multiple(step, 16);
        form_of.bend     = kept_bend - 31;
      end
      default: begin
        form_of.residual = kept_residual;
        form_of.rise     = kept_rise - 39;
        form_of.bend     = kept_bend - 31;
      end
    endcase
  endfunction

  // Ranges of a reference state
  function automatic logic state_valid(input wide_t root, input wide_t step, input wide_t residual,
                                       input wide_t t_step, input wide_t growth,
                                       input wide_t step_square);
    return root >= ROOT_MIN && root < (1 << RX_W) && step >= 0 && step <= STEP_MAX
        && step_square == wide_t'((2 * STEP_W)'(step) * (2 * STEP_W)'(step))
        && t_step >= T_STEP_MIN && t_step <= T_STEP_MAX + T_STEP_INCREMENT
        && residual >= 0 && residual < 8 * root
        && growth >= 0 && growth < (wide_t'(1) <<< GROWTH_LIMIT_W);
  endfunction

  // Step change index from the residuals' signs
  function automatic logic [1:0] form_pick(input wide_t residual_0, input wide_t residual_1,
                                           input wide_t residual_2);
    if (residual_2 >= 0) return 2'd3;
    if (residual_1 >= 0) return 2'd2;
    if (residual_0 >= 0) return 2'd1;
    return 2'd0;
  endfunction

  function automatic logic form_in_range(input wide_t residual);
    return residual >= -(wide_t'(1) <<< FORM_LIMIT_W) && residual < (wide_t'(1) <<< FORM_LIMIT_W);
  endfunction

endpackage
