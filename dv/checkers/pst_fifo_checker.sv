// Assertions for pst_fifo
// Reset is sampled by the clocked assertions as well as used by the model flops
/* verilator lint_off SYNCASYNCNET */
module pst_fifo_checker #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               fifo_clear,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] fifo_count
);

  logic [WIDTH-1:0] model_q[DEPTH];
  int unsigned model_head_q;
  int unsigned model_count_q;
  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // Reference queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head_q  <= 0;
      model_count_q <= 0;
    end else if (fifo_clear) begin
      model_head_q  <= 0;
      model_count_q <= 0;
    end else begin
      if (push_fire) begin
        model_q[(model_head_q+model_count_q)%DEPTH] <= push_data;
      end
      if (pop_fire) begin
        model_head_q <= (model_head_q + 1) % DEPTH;
      end
      model_count_q <= model_count_q + 32'(push_fire) - 32'(pop_fire);
    end
  end

  // Level and flags
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= COUNT_W'(DEPTH))
  else $error("pst_fifo: count %0d above depth %0d", fifo_count, DEPTH);

  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) == model_count_q)
  else $error("pst_fifo: count %0d, expected %0d", fifo_count, model_count_q);

  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (fifo_count != '0))
  else $error("pst_fifo: pop valid does not match the level");

  // Ready comes up one cycle after reset, so only a ready with a full FIFO is wrong
  assert property (@(posedge clk) disable iff (!rst_n) push_ready |-> fifo_count != COUNT_W'(DEPTH))
  else $error("pst_fifo: push ready while full");

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> push_ready == (fifo_count != COUNT_W'(DEPTH)))
  else $error("pst_fifo: push ready does not match the level");

  // Overflow and underflow
  assert property (@(posedge clk) disable iff (!rst_n)
      push_fire && !pop_fire && !fifo_clear |-> model_count_q < DEPTH)
  else $error("pst_fifo: push into a full FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> model_count_q != 0)
  else $error("pst_fifo: pop from an empty FIFO");

  // Order and contents
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> pop_data === model_q[model_head_q])
  else $error("pst_fifo: head data differs from the pushed order");

  // Pop side holds until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready && !fifo_clear |=> pop_valid && $stable(
      pop_data
  ))
  else $error("pst_fifo: head changed or vanished before it was taken");

  // No handshake flags in reset
  assert property (@(posedge clk) !rst_n |-> !push_ready && !pop_valid)
  else $error("pst_fifo: ready or valid high in reset");

endmodule
