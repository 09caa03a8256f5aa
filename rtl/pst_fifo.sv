// Synchronous flop FIFO with valid/ready on both sides
//
// The push ready and pop valid flags are flops of their own, so a user can drive unit outputs
// from them directly. A clear empties the FIFO in one cycle and wins over a push in that cycle.
module pst_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               fifo_clear,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] fifo_count
);

  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic push_ready_q;
  logic pop_valid_q;
  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid && push_ready_q;
  assign pop_fire  = pop_valid_q && pop_ready;

  always_comb begin
    count_next = count_q;
    if (fifo_clear) begin
      count_next = '0;
    end else if (push_fire && !pop_fire) begin
      count_next = count_q + 1'b1;
    end else if (pop_fire && !push_fire) begin
      count_next = count_q - 1'b1;
    end
  end

  // Pointers and flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      count_q      <= '0;
      push_ready_q <= 1'b0;
      pop_valid_q  <= 1'b0;
    end else begin
      if (fifo_clear) begin
        write_ptr_q <= '0;
      end else if (push_fire) begin
        write_ptr_q <= (write_ptr_q == LAST_SLOT) ? '0 : write_ptr_q + 1'b1;
      end
      if (fifo_clear) begin
        read_ptr_q <= '0;
      end else if (pop_fire) begin
        read_ptr_q <= (read_ptr_q == LAST_SLOT) ? '0 : read_ptr_q + 1'b1;
      end
      count_q      <= count_next;
      push_ready_q <= (count_next != FULL_COUNT);
      pop_valid_q  <= (count_next != '0);
    end
  end

  // Storage
  // A push in the cycle of a clear still writes its slot, which the clear leaves unread. This keeps
  // the clear off the write enables.
  always_ff @(posedge clk) begin
    if (push_fire) begin
      mem_q[write_ptr_q] <= push_data;
    end
  end

  assign push_ready = push_ready_q;
  assign pop_valid  = pop_valid_q;
  assign pop_data   = mem_q[read_ptr_q];
  assign fifo_count = count_q;

endmodule
