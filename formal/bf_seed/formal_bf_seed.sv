// Proof harness of pst_bf_seed: every element's seeds leave within a fixed time of the group command
//
// The harness offers group commands at any time and may start a job in any cycle, which drops the
// group in progress. Once the unit takes a command, the seeds of its ELEMENTS elements must leave
// one per cycle from FIRST_SEED to SEED_CYCLES cycles after the take, every element exactly once,
// the setup pulse must come by then too, and the unit must be ready for the next command the cycle
// after its last seed.
module formal_bf_seed
  import pst_bf_pkg::GROUP_LINES;
  import pst_bf_pkg::bf_group_t;
  import pst_bf_pkg::bf_job_t;
  import pst_bf_pkg::bf_seed_t;
  import pst_bf_pkg::bf_setup_t;
#(
    parameter int unsigned ELEMENTS = 16,
    parameter int unsigned BAND_SAMPLES = 256,
    parameter int unsigned FIRST_SEED = 31,
    parameter int unsigned SEED_CYCLES = ELEMENTS + 30
) (
    input logic      clk,
    input bf_job_t   any_job,
    input logic      any_start,
    input logic      any_group_valid,
    input bf_group_t any_group
);

  localparam int unsigned ELEMENT_W = (ELEMENTS > 1) ? $clog2(ELEMENTS) : 1;
  localparam int unsigned AGE_W = $clog2(SEED_CYCLES + 2);

  logic                                   rst_n;
  logic                                   csr_unit_start;
  logic                                   seed_seq_group_ready;
  logic                                   seed_seq_idle;
  logic                                   seed_lane_seed_valid;
  logic     [ELEMENT_W-1:0]               seed_lane_seed_element;
  bf_seed_t [GROUP_LINES-1:0]             seed_lane_seed;
  logic                                   seed_seq_setup_valid;
  bf_setup_t                              seed_seq_setup;

  pst_bf_seed #(
      .ELEMENTS    (ELEMENTS),
      .BAND_SAMPLES(BAND_SAMPLES)
  ) u_seed (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_unit_job          (any_job),
      .csr_unit_start        (csr_unit_start),
      .seq_seed_group_valid  (any_group_valid),
      .seed_seq_group_ready  (seed_seq_group_ready),
      .seq_seed_group        (any_group),
      .seed_seq_idle         (seed_seq_idle),
      .seed_lane_seed_valid  (seed_lane_seed_valid),
      .seed_lane_seed_element(seed_lane_seed_element),
      .seed_lane_seed        (seed_lane_seed),
      .seed_seq_setup_valid  (seed_seq_setup_valid),
      .seed_seq_setup        (seed_seq_setup)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  assign csr_unit_start = !init_q && any_start;

  // The sequencer offers no command in the cycle of a job start
  always_comb begin
    if (csr_unit_start) begin
      assume (!any_group_valid);
    end
  end

  // Age of the group in progress, its seeds and its setup
  logic                 group_take;
  logic                 open_q;
  logic [AGE_W-1:0]     age_q;
  logic [ELEMENTS-1:0]  seen_q;
  logic                 setup_seen_q;

  assign group_take = any_group_valid && seed_seq_group_ready;

  always_ff @(posedge clk) begin
    if (init_q || csr_unit_start) begin
      open_q       <= 1'b0;
      age_q        <= '0;
      seen_q       <= '0;
      setup_seen_q <= 1'b0;
    end else if (group_take) begin
      open_q       <= 1'b1;
      age_q        <= AGE_W'(1);
      seen_q       <= '0;
      setup_seen_q <= 1'b0;
    end else begin
      if (open_q && age_q != AGE_W'(SEED_CYCLES + 1)) begin
        age_q <= age_q + 1'b1;
      end
      if (seed_lane_seed_valid) begin
        seen_q[seed_lane_seed_element] <= 1'b1;
      end
      if (seed_seq_setup_valid) begin
        setup_seen_q <= 1'b1;
      end
    end
  end

  // Properties
  logic seed_due;
  logic group_done;

  assign seed_due   = open_q && 32'(age_q) >= FIRST_SEED && 32'(age_q) <= SEED_CYCLES;
  assign group_done = open_q && age_q == AGE_W'(SEED_CYCLES + 1);

  always_comb begin
    if (rst_n) begin
      // one seed a cycle in the group's seed window, and none outside it
      assert (seed_lane_seed_valid == seed_due);
      if (seed_lane_seed_valid) begin
        assert (32'(seed_lane_seed_element) < ELEMENTS && !seen_q[seed_lane_seed_element]);
      end
      // the setup pulse once per group, within the same time
      if (seed_seq_setup_valid) begin
        assert (open_q && !setup_seen_q && 32'(age_q) <= SEED_CYCLES);
      end
      // every element's seeds and the setup have left, and the next command can be taken
      if (group_done) begin
        assert (seen_q == '1 && setup_seen_q && seed_seq_group_ready);
      end
      if (open_q && 32'(age_q) <= SEED_CYCLES) begin
        assert (!seed_seq_group_ready);
      end
    end
  end

endmodule
