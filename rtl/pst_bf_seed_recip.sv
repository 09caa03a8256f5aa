// Pipelined restoring divider for the segment reciprocals floor(2^RECIP_SHIFT / divisor)
//
// The dividend is a single one bit, so each stage doubles the remainder and subtracts the divisor
// when it fits, one quotient bit per stage. The divisor must exceed 2^(RECIP_SHIFT - QUOTIENT_W),
// which the job's minimum z0 guarantees, so the quotient bits above QUOTIENT_W are all zero and
// the first remainder is a constant.
module pst_bf_seed_recip #(
    parameter int unsigned DIVISOR_W  = 18,
    parameter int unsigned QUOTIENT_W = pst_bf_pkg::RECIP_W,
    parameter int unsigned TAG_W      = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  recip_clear,
    input  logic                  seed_recip_valid,
    input  logic [ DIVISOR_W-1:0] seed_recip_divisor,
    input  logic [     TAG_W-1:0] seed_recip_tag,
    output logic                  recip_seed_valid,
    output logic [     TAG_W-1:0] recip_seed_tag,
    output logic [QUOTIENT_W-1:0] recip_seed_quotient
);

  localparam int unsigned REMAINDER_W = DIVISOR_W + 1;
  localparam logic [REMAINDER_W-1:0] FIRST_REMAINDER =
      REMAINDER_W'(1) << (pst_bf_pkg::RECIP_SHIFT - QUOTIENT_W);

  logic [QUOTIENT_W:0]                  stage_valid;
  logic [QUOTIENT_W:0][      TAG_W-1:0] stage_tag;
  // The last stage's divisor and remainder are not needed and are trimmed in synthesis
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUOTIENT_W:0][  DIVISOR_W-1:0] stage_divisor;
  logic [QUOTIENT_W:0][REMAINDER_W-1:0] stage_remainder;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUOTIENT_W:0][ QUOTIENT_W-1:0] stage_quotient;

  assign stage_valid[0] = seed_recip_valid;
  assign stage_divisor[0] = seed_recip_divisor;
  assign stage_tag[0] = seed_recip_tag;
  assign stage_remainder[0] = FIRST_REMAINDER;
  assign stage_quotient[0] = '0;

  for (genvar stage = 0; stage < QUOTIENT_W; stage++) begin : g_stage
    logic [  REMAINDER_W:0] doubled;
    logic [  REMAINDER_W:0] trial;
    logic                   fits;
    logic                   valid_q;
    logic [  DIVISOR_W-1:0] divisor_q;
    logic [      TAG_W-1:0] tag_q;
    logic [REMAINDER_W-1:0] remainder_q;
    logic [ QUOTIENT_W-1:0] quotient_q;

    assign doubled = {stage_remainder[stage], 1'b0};
    assign trial = doubled - (REMAINDER_W + 1)'(stage_divisor[stage]);
    assign fits = !trial[REMAINDER_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else if (recip_clear) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= stage_valid[stage];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[stage]) begin
        divisor_q   <= stage_divisor[stage];
        tag_q       <= stage_tag[stage];
        remainder_q <= fits ? trial[REMAINDER_W-1:0] : doubled[REMAINDER_W-1:0];
        quotient_q  <= {stage_quotient[stage][QUOTIENT_W-2:0], fits};
      end
    end

    assign stage_valid[stage+1] = valid_q;
    assign stage_divisor[stage+1] = divisor_q;
    assign stage_tag[stage+1] = tag_q;
    assign stage_remainder[stage+1] = remainder_q;
    assign stage_quotient[stage+1] = quotient_q;
  end

  assign recip_seed_valid = stage_valid[QUOTIENT_W];
  assign recip_seed_tag = stage_tag[QUOTIENT_W];
  assign recip_seed_quotient = stage_quotient[QUOTIENT_W];

endmodule
