// Register FIFO for the job and completion queues
module pst_csr_queue #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               queue_push,
    input  logic [  WIDTH-1:0] queue_push_data,
    input  logic               queue_pop,
    output logic [  WIDTH-1:0] queue_head_data,
    output logic [LEVEL_W-1:0] queue_level
);

  logic [  WIDTH-1:0] entry_q [DEPTH];
  logic [INDEX_W-1:0] head_q;
  logic [INDEX_W-1:0] tail_q;
  logic [LEVEL_W-1:0] level_q;

  // Storage
  // The free tail slot takes the push data in every cycle, so a push only moves the tail pointer.
  // This keeps the APB decode of a push off the write enables of the whole queue.
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (tail_q == INDEX_W'(entry) && level_q != LEVEL_W'(DEPTH)) begin
        entry_q[entry] <= queue_push_data;
      end
    end
  end

  // Pointers and level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else if (queue_push) begin
      tail_q <= (tail_q == INDEX_W'(DEPTH - 1)) ? '0 : tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (queue_pop) begin
      head_q <= (head_q == INDEX_W'(DEPTH - 1)) ? '0 : head_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (queue_push != queue_pop) begin
      level_q <= queue_push ? level_q + 1'b1 : level_q - 1'b1;
    end
  end

  assign queue_head_data = entry_q[head_q];
  assign queue_level     = level_q;

endmodule
