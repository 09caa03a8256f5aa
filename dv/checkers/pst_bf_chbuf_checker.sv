// Assertions for pst_bf_chbuf: slot discipline, fill and read collisions, read latency
// Reset is sampled by the clocked assertions as well as used by the latency history
/* verilator lint_off SYNCASYNCNET */
module pst_bf_chbuf_checker #(
    parameter int unsigned ELEMENTS = pst_bf_pkg::ELEMENTS,
    localparam int unsigned RAMS     =
        (ELEMENTS / pst_bf_pkg::LANES_PER_RAM > 1) ? ELEMENTS / pst_bf_pkg::LANES_PER_RAM : 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                rdma_chbuf_fill_valid,
    // Only the half and the RAM of a fill are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input pst_bf_pkg::bf_fill_t                rdma_chbuf_fill,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 [ELEMENTS-1:0] lane_chbuf_req_valid,
    input logic                 [ELEMENTS-1:0] lane_chbuf_req_half,
    input logic                 [ELEMENTS-1:0] chbuf_lane_req_ready,
    input logic                 [ELEMENTS-1:0] chbuf_lane_rsp_valid
);

  import pst_bf_pkg::*;

  localparam int unsigned RAM_LANES = ELEMENTS / RAMS;

  logic [ELEMENTS-1:0] take;
  logic [CHBUF_READ_LATENCY-1:0][ELEMENTS-1:0] take_history_q;
  logic [RAMS-1:0] fill_meets_read;

  assign take = lane_chbuf_req_valid & chbuf_lane_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_history_q <= '0;
    end else begin
      take_history_q <= {take_history_q[CHBUF_READ_LATENCY-2:0], take};
    end
  end

  // Responses
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(chbuf_lane_req_ready));
  a_response_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      chbuf_lane_rsp_valid == take_history_q[CHBUF_READ_LATENCY-1]);

  // One read per RAM and cycle, and never a fill into the RAM a lane reads
  for (genvar ram = 0; ram < RAMS; ram++) begin : g_ram
    logic [RAM_LANES-1:0] lane_take;
    logic [RAM_LANES-1:0] lane_half;

    assign lane_take = take[ram*RAM_LANES+:RAM_LANES];
    assign lane_half = lane_chbuf_req_half[ram*RAM_LANES+:RAM_LANES];
    assign fill_meets_read[ram] = rdma_chbuf_fill_valid && 32'(rdma_chbuf_fill.ram) == ram
        && |(lane_take & (rdma_chbuf_fill.half ? lane_half : ~lane_half));

    a_ready_one_lane :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        chbuf_lane_req_ready[ram*RAM_LANES+:RAM_LANES]
    ));
    a_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_take));
    a_fill_read_apart :
    assert property (@(posedge clk) disable iff (!rst_n) !fill_meets_read[ram]);
  end

  a_fill_ram_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdma_chbuf_fill_valid |-> 32'(rdma_chbuf_fill.ram) < RAMS);

endmodule
