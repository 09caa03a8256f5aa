// Assertions for pst_bf_seed: one setup and every element exactly once per group, seed ranges
// Reset is sampled by the clocked assertions as well as used by the bookkeeping flops
/* verilator lint_off SYNCASYNCNET */
module pst_bf_seed_checker #(
    parameter  int unsigned ELEMENTS  = pst_bf_pkg::ELEMENTS,
    localparam int unsigned ELEMENT_W = (ELEMENTS > 1) ? $clog2(ELEMENTS) : 1
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               csr_unit_start,
    input logic                                               seq_seed_group_valid,
    input logic                                               seed_seq_group_ready,
    input logic                                               seed_seq_idle,
    input logic                                               seed_lane_seed_valid,
    input logic                 [              ELEMENT_W-1:0] seed_lane_seed_element,
    input pst_bf_pkg::bf_seed_t [pst_bf_pkg::GROUP_LINES-1:0] seed_lane_seed,
    input logic                                               seed_seq_setup_valid
);

  import pst_bf_pkg::*;

  localparam int unsigned MAX_STEP = 33;
  // The k-th element's seeds of a group leave FIRST_SEED + k cycles after the command is taken:
  // four group stages, the stream start, then the offset, square, radicand and 20 root stages and
  // the seed register
  localparam int unsigned FIRST_SEED = 31;
  localparam int unsigned SEED_CYCLES = ELEMENTS + FIRST_SEED - 1;

  logic                       group_take;
  logic                       group_open_q;
  logic                       setup_seen_q;
  logic        [ELEMENTS-1:0] element_seen_q;
  int unsigned                seed_count_q;
  logic                       group_complete;
  int unsigned                group_age_q;
  logic                       seed_due;

  assign group_take = seq_seed_group_valid && seed_seq_group_ready;
  assign group_complete = seed_count_q == ELEMENTS && setup_seen_q;

  // Group bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_open_q   <= 1'b0;
      setup_seen_q   <= 1'b0;
      element_seen_q <= '0;
      seed_count_q   <= 0;
    end else if (csr_unit_start) begin
      group_open_q   <= 1'b0;
      setup_seen_q   <= 1'b0;
      element_seen_q <= '0;
      seed_count_q   <= 0;
    end else if (group_take) begin
      group_open_q   <= 1'b1;
      setup_seen_q   <= 1'b0;
      element_seen_q <= '0;
      seed_count_q   <= 0;
    end else begin
      if (seed_seq_setup_valid) begin
        setup_seen_q <= 1'b1;
      end
      if (seed_lane_seed_valid) begin
        element_seen_q[seed_lane_seed_element] <= 1'b1;
        seed_count_q <= seed_count_q + 1;
      end
    end
  end

  // Cycles since the take, held once the seed window has passed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_age_q <= 0;
    end else if (csr_unit_start) begin
      group_age_q <= 0;
    end else if (group_take) begin
      group_age_q <= 1;
    end else if (group_open_q && group_age_q <= SEED_CYCLES) begin
      group_age_q <= group_age_q + 1;
    end
  end

  assign seed_due = group_open_q && group_age_q >= FIRST_SEED && group_age_q <= SEED_CYCLES;

  // Delivery bound
  a_seed_window :
  assert property (@(posedge clk) disable iff (!rst_n) seed_lane_seed_valid == seed_due)
  else $error("pst_bf_seed: seed outside cycles %0d to %0d of its group", FIRST_SEED, SEED_CYCLES);
  a_seeds_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_open_q && group_age_q == SEED_CYCLES + 1 |-> group_complete && seed_seq_group_ready)
  else $error("pst_bf_seed: group not delivered %0d cycles after its command", SEED_CYCLES);

  // Handshake
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(seed_seq_group_ready));
  a_ready_after_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_seq_group_ready && group_open_q |-> group_complete);
  a_idle_after_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_seq_idle && group_open_q |-> group_complete);

  // Setup pulses
  a_setup_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(seed_seq_setup_valid));
  a_setup_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_seq_setup_valid |-> group_open_q && !setup_seen_q && !group_take);

  // Seed transfers
  a_seed_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(seed_lane_seed_valid));
  a_seed_in_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_lane_seed_valid |-> group_open_q && !group_take);
  a_seed_element_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_lane_seed_valid |-> 32'(seed_lane_seed_element) < ELEMENTS);
  a_seed_element_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_lane_seed_valid |-> !element_seen_q[seed_lane_seed_element]);

  // Residual and step ranges that the lane's walk relies on
  for (genvar line = 0; line < GROUP_LINES; line++) begin : g_line
    a_residual_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        seed_lane_seed_valid |->
        32'(seed_lane_seed[line].residual) < 32'(seed_lane_seed[line].rx) * 8);
    a_step_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        seed_lane_seed_valid |-> seed_lane_seed[line].step <= STEP_W'(MAX_STEP));
  end

endmodule
