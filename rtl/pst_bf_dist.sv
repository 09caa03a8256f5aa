// Distribution registers and ready reduction of one group of lanes
//
// We register everything the sequencer, the seed unit and the job registers send to the lanes once
// per group, so no net from a single flop spans the array. The start pulse and the job fields take
// the same stage as the seeds, the next group and the token, so the lanes see them in their old
// order, just DIST_LATENCY cycles later. The group's ready bits are ANDed and registered here.
module pst_bf_dist
  import pst_bf_pkg::bf_job_t;
  import pst_bf_pkg::bf_seed_t;
  import pst_bf_pkg::bf_lane_group_t;
  import pst_bf_pkg::bf_token_t;
#(
    parameter int unsigned GROUP = 0,
    parameter int unsigned ELEMENTS = pst_bf_pkg::ELEMENTS,
    parameter int unsigned LANES = pst_bf_pkg::DIST_GROUP_LANES,
    localparam int unsigned ELEMENT_W = (ELEMENTS > 1) ? $clog2(ELEMENTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Job
    // Only the window length and the weight table reach the lanes
    /* verilator lint_off UNUSEDSIGNAL */
    input  bf_job_t csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    csr_unit_start,
    output bf_job_t dist_lane_job,
    output logic    dist_lane_start,

    // Seeds
    input  logic                                   seed_lane_seed_valid,
    input  logic     [              ELEMENT_W-1:0] seed_lane_seed_element,
    input  bf_seed_t [pst_bf_pkg::GROUP_LINES-1:0] seed_lane_seed,
    output logic                                   dist_lane_seed_valid,
    output logic     [              ELEMENT_W-1:0] dist_lane_seed_element,
    output bf_seed_t [pst_bf_pkg::GROUP_LINES-1:0] dist_lane_seed,

    // Next group and tokens
    input  logic           seq_lane_next_valid,
    input  bf_lane_group_t seq_lane_next,
    input  bf_token_t      seq_lane_token,
    output logic           dist_lane_next_valid,
    output bf_lane_group_t dist_lane_next,
    output bf_token_t      dist_lane_token,

    // Ready
    input  logic [LANES-1:0] lane_dist_ready,
    output logic             dist_seq_ready
);

  import pst_bf_pkg::*;

  localparam int unsigned LANE_SHIFT = $clog2(LANES);

  if (DIST_LATENCY != 1 || READY_LATENCY != 1) begin : g_latency_check
    $error("pst_bf_dist: one register stage each way, DIST_LATENCY and READY_LATENCY must be 1");
  end

  // Job fields
  logic           [   WINDOW_W-1:0]               window_q;
  logic           [    WEIGHTS-1:0][WEIGHT_W-1:0] weight_table_q;
  logic                                           start_q;

  // Seeds
  logic                                           seed_mine;
  logic                                           seed_valid_q;
  logic           [  ELEMENT_W-1:0]               seed_element_q;
  bf_seed_t       [GROUP_LINES-1:0]               seed_q;

  // Next group and tokens
  logic                                           next_valid_q;
  bf_lane_group_t                                 next_q;
  logic                                           token_valid_q;
  bf_token_t                                      token_q;

  // Ready
  logic                                           ready_q;

  // Job fields and start
  always_ff @(posedge clk) begin
    if (csr_unit_start) begin
      window_q       <= csr_unit_job.window;
      weight_table_q <= csr_unit_job.weight_table;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= csr_unit_start;
    end
  end

  always_comb begin
    dist_lane_job              = '0;
    dist_lane_job.window       = window_q;
    dist_lane_job.weight_table = weight_table_q;
  end

  // Seeds, loaded only for an element of this group
  assign seed_mine = seed_lane_seed_valid
      && (32'(seed_lane_seed_element) >> LANE_SHIFT) == 32'(GROUP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_valid_q <= 1'b0;
    end else begin
      seed_valid_q <= seed_mine;
    end
  end

  always_ff @(posedge clk) begin
    if (seed_mine) begin
      seed_element_q <= seed_lane_seed_element;
      seed_q         <= seed_lane_seed;
    end
  end

  // Next group
  // The sequencer changes the descriptor only as it raises its valid, and a lane reads it only
  // while the valid is high, so loading on the valid keeps the lanes' view exact.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else begin
      next_valid_q <= seq_lane_next_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_lane_next_valid) begin
      next_q <= seq_lane_next;
    end
  end

  // Tokens
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
    end else begin
      token_valid_q <= seq_lane_token.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_lane_token.valid) begin
      token_q <= seq_lane_token;
    end
  end

  always_comb begin
    dist_lane_token       = token_q;
    dist_lane_token.valid = token_valid_q;
  end

  // Ready reduction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= &lane_dist_ready;
    end
  end

  // Outputs
  assign dist_lane_start        = start_q;
  assign dist_lane_seed_valid   = seed_valid_q;
  assign dist_lane_seed_element = seed_element_q;
  assign dist_lane_seed         = seed_q;
  assign dist_lane_next_valid   = next_valid_q;
  assign dist_lane_next         = next_q;
  assign dist_seq_ready         = ready_q;

endmodule
