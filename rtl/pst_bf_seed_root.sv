// Pipelined integer square root and remainder, one root bit per stage
//
// Each stage brings down the next two radicand bits and subtracts 4q + 1 from the partial
// remainder when it fits, the restoring digit recurrence. The subtract is only as wide as the root
// plus three bits, and a new radicand can enter every cycle.
module pst_bf_seed_root #(
    parameter  int unsigned RADICAND_W  = pst_bf_pkg::RADICAND_W,
    localparam int unsigned ROOT_W      = (RADICAND_W + 1) / 2,
    localparam int unsigned REMAINDER_W = ROOT_W + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   root_clear,
    input  logic                   seed_root_valid,
    input  logic [ RADICAND_W-1:0] seed_root_radicand,
    output logic                   root_seed_valid,
    output logic [     ROOT_W-1:0] root_seed_root,
    output logic [REMAINDER_W-1:0] root_seed_remainder
);

  localparam int unsigned PADDED_W = 2 * ROOT_W;
  localparam int unsigned TRIAL_W = REMAINDER_W + 3;

  logic [ROOT_W:0]                  stage_valid;
  // Every radicand bit has been brought down after the last stage
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROOT_W:0][   PADDED_W-1:0] stage_radicand;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROOT_W:0][REMAINDER_W-1:0] stage_remainder;
  logic [ROOT_W:0][     ROOT_W-1:0] stage_root;

  assign stage_valid[0] = seed_root_valid;
  assign stage_radicand[0] = PADDED_W'(seed_root_radicand);
  assign stage_remainder[0] = '0;
  assign stage_root[0] = '0;

  for (genvar stage = 0; stage < ROOT_W; stage++) begin : g_stage
    logic [    TRIAL_W-1:0] partial;
    logic [    TRIAL_W-1:0] trial;
    logic                   fits;
    logic                   valid_q;
    logic [   PADDED_W-1:0] radicand_q;
    logic [REMAINDER_W-1:0] remainder_q;
    logic [     ROOT_W-1:0] root_q;

    // The partial stays below the top bit, which therefore holds the borrow
    assign partial = TRIAL_W'({stage_remainder[stage], stage_radicand[stage][PADDED_W-1-:2]});
    assign trial = partial - TRIAL_W'({stage_root[stage], 2'b01});
    assign fits = !trial[TRIAL_W-1];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else if (root_clear) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= stage_valid[stage];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[stage]) begin
        radicand_q  <= stage_radicand[stage] << 2;
        remainder_q <= fits ? trial[REMAINDER_W-1:0] : partial[REMAINDER_W-1:0];
        root_q      <= {stage_root[stage][ROOT_W-2:0], fits};
      end
    end

    assign stage_valid[stage+1] = valid_q;
    assign stage_radicand[stage+1] = radicand_q;
    assign stage_remainder[stage+1] = remainder_q;
    assign stage_root[stage+1] = root_q;
  end

  assign root_seed_valid = stage_valid[ROOT_W];
  assign root_seed_root = stage_root[ROOT_W];
  assign root_seed_remainder = stage_remainder[ROOT_W];

endmodule
