// Line queue and burst splitter of one read stream
//
// Line requests wait in a small FIFO. The head line's address, base + line x pitch, is formed in
// three registered steps, and the line is then offered as 256-byte bursts until its S/8 beats are
// covered. The last burst of a line carries a flag so that the fill side can mark its last beat.
module pst_rdma_line
  import pst_pkg::*;
#(
    parameter int unsigned LINE_QUEUE_DEPTH = 4,
    localparam int unsigned LINE_COUNT_W = $clog2(LINE_QUEUE_DEPTH + 1)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    line_clear,
    input  logic [  AXI_ADDR_W-9:0] job_base_block,
    input  logic [     PITCH_W-9:0] job_pitch_block,
    input  logic [   SAMPLES_W-4:0] job_line_beats,
    input  logic                    band_line_valid,
    input  logic [     LINES_W-1:0] band_line_number,
    output logic [LINE_COUNT_W-1:0] line_queue_count,
    output logic                    line_arb_valid,
    output logic [  AXI_ADDR_W-1:0] line_arb_addr,
    output logic [             3:0] line_arb_len,
    output logic                    line_arb_line_last,
    input  logic                    arb_line_grant,
    output logic                    line_busy
);

  localparam int unsigned BLOCK_SHIFT = 8;
  localparam int unsigned BLOCK_ADDR_W = AXI_ADDR_W - BLOCK_SHIFT;
  localparam int unsigned LINE_BEATS_W = SAMPLES_W - 2;
  localparam logic [LINE_BEATS_W-1:0] BURST_BEATS = LINE_BEATS_W'(AXI_MAX_BURST_BEATS);

  logic                                        head_valid;
  logic [      LINES_W-1:0]                    head_line;
  logic                                        head_pop;
  logic                                        queue_ready_unused;

  logic                                        calc_valid_s1;
  logic [              1:0][ BLOCK_ADDR_W-1:0] offset_row;
  logic [              1:0][ BLOCK_ADDR_W-1:0] offset_row_s1;
  logic [             16:0]                    offset_low;
  logic                                        calc_valid_s2;
  logic [             16:0]                    offset_low_s2;
  logic [              1:0][BLOCK_ADDR_W-17:0] offset_high_s2;
  logic [BLOCK_ADDR_W-17:0]                    offset_high;
  logic                                        burst_valid_q;
  logic [ BLOCK_ADDR_W-1:0]                    burst_block_q;
  logic [ LINE_BEATS_W-1:0]                    beats_left_q;
  logic                                        last_burst;

  pst_fifo #(
      .WIDTH(LINES_W),
      .DEPTH(LINE_QUEUE_DEPTH)
  ) u_line_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_clear(line_clear),
      .push_valid(band_line_valid),
      .push_ready(queue_ready_unused),
      .push_data (band_line_number),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head_line),
      .fifo_count(line_queue_count)
  );

  // One line in the address pipe or bursting at a time. A pop in the cycle of a clear is lost with
  // the queue, so the clear only stops the line from entering the address pipe.
  assign head_pop = head_valid && !calc_valid_s1 && !calc_valid_s2 && !burst_valid_q;

  // Line address in 256-byte blocks, base plus line x pitch, as two carry-save rows that the next
  // step adds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_valid_s1 <= 1'b0;
      calc_valid_s2 <= 1'b0;
    end else begin
      calc_valid_s1 <= head_pop && !line_clear;
      calc_valid_s2 <= calc_valid_s1 && !line_clear;
    end
  end

  pst_product #(
      .WIDTH       (BLOCK_ADDR_W),
      .MULTIPLIER_W(LINES_W),
      .ADDENDS     (1)
  ) u_offset_product (
      .product_multiplicand(BLOCK_ADDR_W'(job_pitch_block)),
      .product_multiplier  (head_line),
      .product_addend      (job_base_block),
      .product_rows        (offset_row)
  );

  // The address pipe loads in every cycle, and its valid flags mark the line, so the pop and the
  // first valid need not fan out to the row and half registers as enables
  always_ff @(posedge clk) begin
    offset_row_s1 <= offset_row;
  end

  // The rows are added in halves with a registered carry, the lower half here and the upper one as
  // the burst block is loaded, so that no carry chain is longer than a half
  assign offset_low = 17'(offset_row_s1[0][15:0]) + 17'(offset_row_s1[1][15:0]);

  always_ff @(posedge clk) begin
    offset_low_s2  <= offset_low;
    offset_high_s2 <= {offset_row_s1[1][BLOCK_ADDR_W-1:16], offset_row_s1[0][BLOCK_ADDR_W-1:16]};
  end

  assign offset_high = offset_high_s2[0] + offset_high_s2[1]
                       + (BLOCK_ADDR_W - 16)'(offset_low_s2[16]);

  // Burst walk along the line
  assign last_burst = (beats_left_q <= BURST_BEATS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_q <= 1'b0;
    end else if (line_clear) begin
      burst_valid_q <= 1'b0;
    end else if (calc_valid_s2) begin
      burst_valid_q <= 1'b1;
    end else if (arb_line_grant && last_burst) begin
      burst_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (calc_valid_s2) begin
      burst_block_q <= {offset_high, offset_low_s2[15:0]};
      beats_left_q  <= LINE_BEATS_W'(job_line_beats);
    end else if (arb_line_grant) begin
      burst_block_q <= burst_block_q + 1'b1;
      beats_left_q  <= beats_left_q - BURST_BEATS;
    end
  end

  assign line_arb_valid     = burst_valid_q;
  assign line_arb_addr      = {burst_block_q, 8'd0};
  assign line_arb_len       = last_burst ? 4'(beats_left_q - 1'b1) : 4'hF;
  assign line_arb_line_last = last_burst;
  assign line_busy          = head_valid || calc_valid_s1 || calc_valid_s2 || burst_valid_q;

endmodule
