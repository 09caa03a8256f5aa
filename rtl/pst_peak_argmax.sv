// Streaming argmax over the four lane values of each drain beat
//
// A candidate's key is its lane value followed by its place in the tie order, and we compare the
// two parts apart, as the value key and the tie key. The first stage registers each candidate
// with its centre distances, the second compares all six pairs of the beat, the third selects the
// beat's winner from those outcomes and the fourth keeps the running best, which is final four
// cycles after the last beat and holds until the next point starts.
module pst_peak_argmax
  import pst_pkg::NORM_LANES, pst_pkg::LANE_W;
#(
    parameter int unsigned ARRAY_ROWS = pst_pkg::ARRAY_ROWS,
    parameter int unsigned ARRAY_COLS = pst_pkg::ARRAY_COLS,
    localparam int unsigned ROW_W = (ARRAY_ROWS > 1) ? $clog2(ARRAY_ROWS) : 1,
    localparam int unsigned COL_W = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1,
    localparam int unsigned BEATS = (ARRAY_ROWS * ARRAY_COLS + NORM_LANES - 1) / NORM_LANES,
    localparam int unsigned INDEX_W = $clog2(NORM_LANES) + ((BEATS > 1) ? $clog2(BEATS) : 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     peak_argmax_valid,
    input  logic                                     peak_argmax_first,
    input  logic                                     peak_argmax_last,
    input  logic        [NORM_LANES-1:0]             peak_argmax_lane_valid,
    input  logic        [NORM_LANES-1:0][LANE_W-1:0] peak_argmax_lane,
    input  logic        [NORM_LANES-1:0]             peak_argmax_es_zero,
    output logic                                     argmax_peak_done,
    output logic signed [    LANE_W-1:0]             argmax_peak_value,
    output logic        [     ROW_W-1:0]             argmax_peak_row,
    output logic        [     COL_W-1:0]             argmax_peak_col,
    output logic        [   INDEX_W-1:0]             argmax_peak_index,
    output logic                                     argmax_peak_es_zero
);

  localparam int unsigned ROW_CENTER = ARRAY_ROWS / 2;
  localparam int unsigned COL_CENTER = ARRAY_COLS / 2;
  localparam int unsigned COL_STEP = NORM_LANES % ARRAY_COLS;
  localparam int unsigned ROW_STEP = NORM_LANES / ARRAY_COLS;
  localparam int unsigned VALUE_KEY_W = 1 + LANE_W;
  localparam int unsigned TIE_KEY_W = 2 * ROW_W + 2 * COL_W;
  localparam int unsigned COMPARE_W = 1 << $clog2(
      (VALUE_KEY_W > TIE_KEY_W) ? VALUE_KEY_W : TIE_KEY_W
  );
  localparam int unsigned PAIRS = NORM_LANES * (NORM_LANES - 1) / 2;

  typedef struct packed {
    logic                     valid;
    logic signed [LANE_W-1:0] value;
    logic [ROW_W-1:0]         row_distance;
    logic [COL_W-1:0]         col_distance;
    logic [ROW_W-1:0]         row;
    logic [COL_W-1:0]         col;
    logic [INDEX_W-1:0]       index;
    logic                     es_zero;
  } candidate_t;

  // Outcome of a key compare, left against right
  typedef struct packed {
    logic value_greater;
    logic value_equal;
    logic tie_greater;
  } outcome_t;

  // Each key reads only its own fields of the candidate
  /* verilator lint_off UNUSEDSIGNAL */

  // Larger value key wins: valid, then the value in offset binary
  function automatic logic [VALUE_KEY_W-1:0] value_key(input candidate_t candidate);
    return {candidate.valid, !candidate.value[LANE_W-1], candidate.value[LANE_W-2:0]};
  endfunction

  // Larger tie key wins: the smaller distances, then the smaller row and column
  function automatic logic [TIE_KEY_W-1:0] tie_key(input candidate_t candidate);
    return ~{candidate.row_distance, candidate.col_distance, candidate.row, candidate.col};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Greater and equal bits merged in a tree, so the depth grows with the log of the width
  function automatic logic [1:0] compare_tree(input logic [COMPARE_W-1:0] left,
                                              input logic [COMPARE_W-1:0] right);
    logic [COMPARE_W-1:0] greater;
    logic [COMPARE_W-1:0] equal;
    greater = left & ~right;
    equal   = ~(left ^ right);
    for (int width = COMPARE_W / 2; width >= 1; width = width / 2) begin
      for (int position = 0; position < width; position++) begin
        greater[position] = greater[2*position+1] || (equal[2*position+1] && greater[2*position]);
        equal[position]   = equal[2*position+1] && equal[2*position];
      end
    end
    return {greater[0], equal[0]};
  endfunction

  // Equal tie keys mean the same position, so their equal bit is not needed
  function automatic outcome_t compare(input candidate_t left, input candidate_t right);
    outcome_t outcome;
    /* verilator lint_off UNUSEDSIGNAL */
    logic     tie_equal;
    /* verilator lint_on UNUSEDSIGNAL */
    {outcome.value_greater, outcome.value_equal} =
        compare_tree(COMPARE_W'(value_key(left)), COMPARE_W'(value_key(right)));
    {outcome.tie_greater, tie_equal} =
        compare_tree(COMPARE_W'(tie_key(left)), COMPARE_W'(tie_key(right)));
    return outcome;
  endfunction

  function automatic logic greater(input outcome_t outcome);
    return outcome.value_greater || (outcome.value_equal && outcome.tie_greater);
  endfunction

  // Pairs numbered in the order (0, 1), (0, 2), ... (NORM_LANES - 2, NORM_LANES - 1)
  function automatic int pair_of(input int left, input int right);
    return left * (2 * NORM_LANES - left - 1) / 2 + right - left - 1;
  endfunction

  function automatic logic [ROW_W-1:0] row_distance(input logic [ROW_W-1:0] row);
    return (row >= ROW_W'(ROW_CENTER)) ? row - ROW_W'(ROW_CENTER) : ROW_W'(ROW_CENTER) - row;
  endfunction

  function automatic logic [COL_W-1:0] col_distance(input logic [COL_W-1:0] col);
    return (col >= COL_W'(COL_CENTER)) ? col - COL_W'(COL_CENTER) : COL_W'(COL_CENTER) - col;
  endfunction

  // Stage 1: candidates with their positions and centre distances
  logic       valid_s1;
  logic       first_s1;
  logic       last_s1;
  candidate_t candidate_s1[NORM_LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      last_s1  <= 1'b0;
    end else begin
      valid_s1 <= peak_argmax_valid;
      first_s1 <= peak_argmax_valid && peak_argmax_first;
      last_s1  <= peak_argmax_valid && peak_argmax_last;
    end
  end

  // The step to the next beat and its distances are formed from the registers alone, so the
  // beat's first flag and valid reach only the select and the enable of the candidate registers.
  for (genvar lane = 0; lane < NORM_LANES; lane++) begin : g_position
    localparam logic [ROW_W-1:0] START_ROW = ROW_W'(lane / ARRAY_COLS);
    localparam logic [COL_W-1:0] START_COL = COL_W'(lane % ARRAY_COLS);

    logic [    COL_W:0] col_sum;
    logic               col_wrap;
    logic [  ROW_W-1:0] step_row;
    logic [  COL_W-1:0] step_col;
    logic [INDEX_W-1:0] step_index;

    assign col_sum    = (COL_W + 1)'(candidate_s1[lane].col) + (COL_W + 1)'(COL_STEP);
    assign col_wrap   = col_sum >= (COL_W + 1)'(ARRAY_COLS);
    assign step_row   = candidate_s1[lane].row + ROW_W'(ROW_STEP) + ROW_W'(col_wrap);
    assign step_col   = COL_W'(col_wrap ? col_sum - (COL_W + 1)'(ARRAY_COLS) : col_sum);
    assign step_index = candidate_s1[lane].index + INDEX_W'(NORM_LANES);

    always_ff @(posedge clk) begin
      if (peak_argmax_valid) begin
        candidate_s1[lane].valid   <= peak_argmax_lane_valid[lane];
        candidate_s1[lane].value   <= $signed(peak_argmax_lane[lane]);
        candidate_s1[lane].es_zero <= peak_argmax_es_zero[lane];
        if (peak_argmax_first) begin
          candidate_s1[lane].row_distance <= row_distance(START_ROW);
          candidate_s1[lane].col_distance <= col_distance(START_COL);
          candidate_s1[lane].row          <= START_ROW;
          candidate_s1[lane].col          <= START_COL;
          candidate_s1[lane].index        <= INDEX_W'(lane);
        end else begin
          candidate_s1[lane].row_distance <= row_distance(step_row);
          candidate_s1[lane].col_distance <= col_distance(step_col);
          candidate_s1[lane].row          <= step_row;
          candidate_s1[lane].col          <= step_col;
          candidate_s1[lane].index        <= step_index;
        end
      end
    end
  end

  // Stage 2: every pair of the beat compared, lower lane on the left
  logic       valid_s2;
  logic       first_s2;
  logic       last_s2;
  candidate_t candidate_s2[NORM_LANES];
  outcome_t   outcome_s2  [     PAIRS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      first_s2 <= 1'b0;
      last_s2  <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      first_s2 <= first_s1;
      last_s2  <= last_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      candidate_s2 <= candidate_s1;
      for (int left = 0; left < NORM_LANES; left++) begin
        for (int right = left + 1; right < NORM_LANES; right++) begin
          outcome_s2[pair_of(left, right)] <= compare(candidate_s1[left], candidate_s1[right]);
        end
      end
    end
  end

  // Stage 3: winner of the beat
  // The pair winners and the outcome between them are selected side by side, so the 48-bit
  // selects wait on one compare result each and never on a compare.
  logic             valid_s3;
  logic             first_s3;
  logic             last_s3;
  logic       [1:0] pair_left_s2;
  candidate_t       pair_s2       [2];
  logic             pair_first_s2;
  candidate_t       beat_best_s3;

  for (genvar pair = 0; pair < 2; pair++) begin : g_pair
    assign pair_left_s2[pair] = greater(outcome_s2[pair_of(2*pair, 2*pair+1)]);
    assign pair_s2[pair] = pair_left_s2[pair] ? candidate_s2[2*pair] : candidate_s2[2*pair+1];
  end

  always_comb begin
    unique case (pair_left_s2)
      2'b11:   pair_first_s2 = greater(outcome_s2[pair_of(0, 2)]);
      2'b01:   pair_first_s2 = greater(outcome_s2[pair_of(0, 3)]);
      2'b10:   pair_first_s2 = greater(outcome_s2[pair_of(1, 2)]);
      default: pair_first_s2 = greater(outcome_s2[pair_of(1, 3)]);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      first_s3 <= 1'b0;
      last_s3  <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      first_s3 <= first_s2;
      last_s3  <= last_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      beat_best_s3 <= pair_first_s2 ? pair_s2[0] : pair_s2[1];
    end
  end

  // Stage 4: running best of the point
  // The loop through best_q holds one compare, split like the others, and the take select
  candidate_t best_q;
  logic       done_q;
  logic       best_take;

  assign best_take = first_s3 || greater(compare(beat_best_s3, best_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= valid_s3 && last_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3 && best_take) begin
      best_q <= beat_best_s3;
    end
  end

  assign argmax_peak_done    = done_q;
  assign argmax_peak_value   = best_q.value;
  assign argmax_peak_row     = best_q.row;
  assign argmax_peak_col     = best_q.col;
  assign argmax_peak_index   = best_q.index;
  assign argmax_peak_es_zero = best_q.es_zero;

endmodule
