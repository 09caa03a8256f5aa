// Depth tokens of the running group
//
// A group start loads the first token straight from the next group's setup and primes the running
// transmit accumulators one depth ahead, so every later token costs one add per line and the next
// group can follow the last token with no gap. The accumulators carry the rounding bias, which
// makes TX a plain arithmetic shift of them. Groups are at least one segment (16 depths) long.
module pst_bf_seq_token
  import pst_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic token_clear,
    input logic group_start,

    // Next group
    input logic        [  GROUP_LINES-1:0]               group_line_mask,
    input logic        [      GROUP_W-1:0]               group_index,
    input logic        [      LINES_W-1:0]               group_first_line,
    input logic        [       BAND_W-1:0]               group_band,
    input logic                                          group_acc_read,
    input logic                                          group_acc_write,
    input logic                                          group_acc_output,
    input logic        [      DEPTH_W-1:0]               group_length_minus1,
    input logic        [     T_STEP_W-1:0]               group_t_step,
    input logic signed [  GROUP_LINES-1:0][ DELAY_W-1:0] group_tx_first,
    input logic signed [  GROUP_LINES-1:0][TX_ACC_W-1:0] group_tx_second,
    input logic signed [     TX_ACC_W-1:0]               group_tx_step,
    input logic        [BAND_SEGMENTS-1:0][ RECIP_W-1:0] group_recip,

    // Tokens
    output bf_token_t     token_lane,
    output bf_sum_token_t token_sum,
    output logic          token_running,
    output logic          token_last_issue
);

  localparam logic [T_STEP_W-1:0] T_STEP_INCREMENT = T_STEP_W'(256 * 32);

  // Running group
  logic                                            running_q;
  logic          [      DEPTH_W-1:0]               depth_q;
  logic          [      DEPTH_W-1:0]               length_minus1_q;
  logic signed   [  GROUP_LINES-1:0][TX_ACC_W-1:0] tx_acc_q;
  logic signed   [     TX_ACC_W-1:0]               tx_step_q;
  logic          [     T_STEP_W-1:0]               t_step_q;
  logic          [BAND_SEGMENTS-1:0][ RECIP_W-1:0] recip_q;
  logic          [  GROUP_LINES-1:0]               line_mask_q;
  logic          [      GROUP_W-1:0]               group_q;
  logic          [      LINES_W-1:0]               first_line_q;
  logic          [       BAND_W-1:0]               band_q;
  logic                                            acc_read_q;
  logic                                            acc_write_q;
  logic                                            acc_output_q;
  logic                                            issue_last;
  logic                                            segment_end;

  // Tokens
  bf_token_t                                       lane_token_q;
  bf_sum_token_t                                   sum_token_q;

  assign issue_last  = running_q && depth_q == length_minus1_q;
  assign segment_end = depth_q[3:0] == 4'hF;

  // Running state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (token_clear) begin
      running_q <= 1'b0;
    end else if (group_start || issue_last) begin
      running_q <= group_start;
    end
  end

  always_ff @(posedge clk) begin
    if (group_start) begin
      depth_q         <= DEPTH_W'(1);
      length_minus1_q <= group_length_minus1;
      tx_acc_q        <= group_tx_second;
      tx_step_q       <= group_tx_step;
      t_step_q        <= group_t_step + T_STEP_INCREMENT;
      recip_q         <= group_recip;
      line_mask_q     <= group_line_mask;
      group_q         <= group_index;
      first_line_q    <= group_first_line;
      band_q          <= group_band;
      acc_read_q      <= group_acc_read;
      acc_write_q     <= group_acc_write;
      acc_output_q    <= group_acc_output;
    end else if (running_q) begin
      depth_q  <= depth_q + 1'b1;
      t_step_q <= t_step_q + T_STEP_INCREMENT;
      for (int line = 0; line < GROUP_LINES; line++) begin
        tx_acc_q[line] <= tx_acc_q[line] + tx_step_q;
      end
      if (segment_end) begin
        recip_q <= recip_q >> RECIP_W;
      end
    end
  end

  // Token registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_token_q <= '0;
      sum_token_q  <= '0;
    end else if (token_clear) begin
      lane_token_q.valid <= 1'b0;
      sum_token_q.valid  <= 1'b0;
    end else if (group_start) begin
      lane_token_q.valid         <= 1'b1;
      lane_token_q.first         <= 1'b1;
      lane_token_q.last          <= 1'b0;
      lane_token_q.tx            <= group_tx_first;
      lane_token_q.t_step        <= group_t_step;
      lane_token_q.segment_first <= 1'b1;
      lane_token_q.recip_next    <= group_recip[1];
      sum_token_q.valid          <= 1'b1;
      sum_token_q.line_mask      <= group_line_mask;
      sum_token_q.depth          <= '0;
      sum_token_q.group          <= group_index;
      sum_token_q.first_line     <= group_first_line;
      sum_token_q.band           <= group_band;
      sum_token_q.acc_read       <= group_acc_read;
      sum_token_q.acc_write      <= group_acc_write;
      sum_token_q.acc_output     <= group_acc_output;
      sum_token_q.group_last     <= 1'b0;
    end else if (running_q) begin
      lane_token_q.valid <= 1'b1;
      lane_token_q.first <= 1'b0;
      lane_token_q.last  <= issue_last;
      for (int line = 0; line < GROUP_LINES; line++) begin
        lane_token_q.tx[line] <= DELAY_W'(tx_acc_q[line] >>> TX_ACC_FRAC);
      end
      lane_token_q.t_step        <= t_step_q;
      lane_token_q.segment_first <= depth_q[3:0] == '0;
      lane_token_q.recip_next    <= recip_q[1];
      sum_token_q.valid          <= 1'b1;
      sum_token_q.line_mask      <= line_mask_q;
      sum_token_q.depth          <= depth_q;
      sum_token_q.group          <= group_q;
      sum_token_q.first_line     <= first_line_q;
      sum_token_q.band           <= band_q;
      sum_token_q.acc_read       <= acc_read_q;
      sum_token_q.acc_write      <= acc_write_q;
      sum_token_q.acc_output     <= acc_output_q;
      sum_token_q.group_last     <= issue_last;
    end else begin
      lane_token_q.valid <= 1'b0;
      sum_token_q.valid  <= 1'b0;
    end
  end

  assign token_lane       = lane_token_q;
  assign token_sum        = sum_token_q;
  assign token_running    = running_q;
  assign token_last_issue = issue_last;

endmodule
