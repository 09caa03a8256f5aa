// Streaming argmax over the four lane values of each drain beat
//
// A candidate's compare key is its lane value followed by its place in the tie order, so one
// unsigned compare prefers the larger value and then the smaller abs(b), abs(a), b and a. Two
// registered levels reduce a beat to one candidate and a third keeps the running best, which is
// final four cycles after the last beat and holds until the next point starts.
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
  localparam int unsigned KEY_W = 1 + LANE_W + 2 * ROW_W + 2 * COL_W;

  typedef struct packed {
    logic                     valid;
    logic signed [LANE_W-1:0] value;
    logic [ROW_W-1:0]         row;
    logic [COL_W-1:0]         col;
    logic [INDEX_W-1:0]       index;
    logic                     es_zero;
  } candidate_t;

  // Larger key wins: value in offset binary, then the inverted tie fields
  function automatic logic [KEY_W-1:0] candidate_key(
      input logic valid, input logic [LANE_W-1:0] value, input logic [ROW_W-1:0] row,
      input logic [COL_W-1:0] col);
    logic [ROW_W-1:0] row_distance;
    logic [COL_W-1:0] col_distance;
    row_distance = (row >= ROW_W'(ROW_CENTER)) ? row - ROW_W'(ROW_CENTER) : ROW_W'(ROW_CENTER) - row;
    col_distance = (col >= COL_W'(COL_CENTER)) ? col - COL_W'(COL_CENTER) : COL_W'(COL_CENTER) - col;
    return {valid, !value[LANE_W-1], value[LANE_W-2:0], ~row_distance, ~col_distance, ~row, ~col};
  endfunction

  function automatic candidate_t better(input candidate_t left, input candidate_t right);
    logic [KEY_W-1:0] left_key;
    logic [KEY_W-1:0] right_key;
    left_key  = candidate_key(left.valid, left.value, left.row, left.col);
    right_key = candidate_key(right.valid, right.value, right.row, right.col);
    return (left_key > right_key) ? left : right;
  endfunction

  // Stage 1: beat and the positions of its four candidates
  logic                                    valid_s1;
  logic                                    first_s1;
  logic                                    last_s1;
  logic       [NORM_LANES-1:0]             lane_valid_s1;
  logic       [NORM_LANES-1:0][LANE_W-1:0] lane_s1;
  logic       [NORM_LANES-1:0]             es_zero_s1;
  logic       [     ROW_W-1:0]             row_s1        [NORM_LANES];
  logic       [     COL_W-1:0]             col_s1        [NORM_LANES];
  logic       [   INDEX_W-1:0]             index_s1      [NORM_LANES];
  candidate_t                              candidate     [NORM_LANES];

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

  always_ff @(posedge clk) begin
    if (peak_argmax_valid) begin
      lane_valid_s1 <= peak_argmax_lane_valid;
      lane_s1       <= peak_argmax_lane;
      es_zero_s1    <= peak_argmax_es_zero;
    end
  end

  for (genvar lane = 0; lane < NORM_LANES; lane++) begin : g_position
    logic [COL_W:0] col_sum;
    logic           col_wrap;

    assign col_sum  = (COL_W + 1)'(col_s1[lane]) + (COL_W + 1)'(COL_STEP);
    assign col_wrap = col_sum >= (COL_W + 1)'(ARRAY_COLS);

    always_ff @(posedge clk) begin
      if (peak_argmax_valid) begin
        if (peak_argmax_first) begin
          row_s1[lane]   <= ROW_W'(lane / ARRAY_COLS);
          col_s1[lane]   <= COL_W'(lane % ARRAY_COLS);
          index_s1[lane] <= INDEX_W'(lane);
        end else begin
          row_s1[lane]   <= row_s1[lane] + ROW_W'(ROW_STEP) + ROW_W'(col_wrap);
          col_s1[lane]   <= COL_W'(col_wrap ? col_sum - (COL_W + 1)'(ARRAY_COLS) : col_sum);
          index_s1[lane] <= index_s1[lane] + INDEX_W'(NORM_LANES);
        end
      end
    end

    assign candidate[lane] = '{
            valid: lane_valid_s1[lane],
            value: $signed(lane_s1[lane]),
            row: row_s1[lane],
            col: col_s1[lane],
            index: index_s1[lane],
            es_zero: es_zero_s1[lane]
        };
  end

  // Stage 2: pairs
  logic       valid_s2;
  logic       first_s2;
  logic       last_s2;
  candidate_t pair_s2  [2];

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
      pair_s2[0] <= better(candidate[0], candidate[1]);
      pair_s2[1] <= better(candidate[2], candidate[3]);
    end
  end

  // Stage 3: best of the beat
  logic                   valid_s3;
  logic                   first_s3;
  logic                   last_s3;
  candidate_t             beat_best_s3;
  logic       [KEY_W-1:0] beat_key_s3;
  logic       [KEY_W-1:0] pair_key_s2   [2];
  logic                   pair_first_s2;

  for (genvar pair = 0; pair < 2; pair++) begin : g_pair_key
    assign pair_key_s2[pair] = candidate_key(
        pair_s2[pair].valid, pair_s2[pair].value, pair_s2[pair].row, pair_s2[pair].col
    );
  end

  assign pair_first_s2 = pair_key_s2[0] > pair_key_s2[1];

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
      beat_key_s3  <= pair_first_s2 ? pair_key_s2[0] : pair_key_s2[1];
    end
  end

  // Stage 4: running best of the point
  // The keys travel with the candidates, so the loop through best_q is one compare and a mux.
  // Its valid bit is read from best_key_q
  /* verilator lint_off UNUSEDSIGNAL */
  candidate_t             best_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [KEY_W-1:0] best_key_q;
  logic                   done_q;
  logic                   best_take;

  assign best_take = first_s3 || (beat_key_s3 > best_key_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= valid_s3 && last_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      if (best_take) begin
        best_q     <= beat_best_s3;
        best_key_q <= beat_key_s3;
      end
    end
  end

  assign argmax_peak_done    = done_q;
  assign argmax_peak_value   = best_q.value;
  assign argmax_peak_row     = best_q.row;
  assign argmax_peak_col     = best_q.col;
  assign argmax_peak_index   = best_q.index;
  assign argmax_peak_es_zero = best_q.es_zero;

endmodule
