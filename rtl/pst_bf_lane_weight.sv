// Weight jobs of a lane on its one shared multiplier
//
// We queue one job per line for the next segment's weight when a segment's first depth takes the
// current weights, and one weight job and one walk growth job per line when the next group's
// preparation starts. Segment jobs go first. A chosen job's operands are taken in the next stage,
// the multiplier forms the product as two carry-save rows in one stage and adds them in two more,
// low half first, and the weight table lookup writes the result.
module pst_bf_lane_weight
  import pst_bf_pkg::*;
#(
    parameter int unsigned GROWTH_W = 28
) (
    input logic clk,
    input logic rst_n,
    input logic csr_unit_start,
    input logic [WEIGHTS-1:0][WEIGHT_W-1:0] csr_weight_table,

    // Next group
    input logic prep_weight_start,
    input logic [RECIP_W-1:0] seq_weight_recip_first,
    input logic [GROUP_LINES-1:0][RX_W-1:0] prep_lane_seed_rx,
    input logic [GROUP_LINES-1:0][STEP_W-1:0] prep_lane_seed_step,
    input logic [GROUP_LINES-1:0][APERTURE_W-1:0] prep_weight_seed_aperture,
    output logic weight_prep_busy,
    output logic [GROUP_LINES-1:0][GROWTH_W-1:0] weight_walk_growth,

    // Running group
    input logic seq_weight_segment_valid,
    input logic [RECIP_W-1:0] seq_weight_recip_next,
    input logic token_lane_load,
    input logic token_weight_segment,
    output logic [GROUP_LINES-1:0][WEIGHT_W-1:0] weight_token_group,
    output logic [GROUP_LINES-1:0][WEIGHT_W-1:0] weight_token_segment
);

  localparam int unsigned LINES = GROUP_LINES;
  localparam int unsigned MUL_STAGES = 5;
  localparam int unsigned MUL_A_W = APERTURE_W;
  localparam int unsigned MUL_B_W = RECIP_W;
  localparam int unsigned MUL_P_W = MUL_A_W + MUL_B_W;
  localparam int unsigned MUL_LOW_W = MUL_P_W / 2;
  localparam int unsigned MUL_HIGH_W = MUL_P_W - MUL_LOW_W;
  localparam int unsigned GROWTH_A_W = RX_W + 2;

  typedef enum logic [1:0] {
    JOB_SEGMENT = 2'd0,
    JOB_FIRST   = 2'd1,
    JOB_GROWTH  = 2'd2
  } job_e;

  // Group fields
  logic [APERTURE_W-1:0]                 aperture_q        [       LINES];
  logic [   RECIP_W-1:0]                 group_recip_q;
  logic [   RECIP_W-1:0]                 segment_recip_q;

  // Jobs
  logic [     LINES-1:0]                 segment_pending_q;
  logic [     LINES-1:0]                 first_pending_q;
  logic [     LINES-1:0]                 growth_pending_q;
  logic                                  job_issue;
  job_e                                  job_kind;
  logic [           1:0]                 job_line;
  logic [   MUL_A_W-1:0]                 job_a;
  logic [   MUL_B_W-1:0]                 job_b;
  logic [GROWTH_A_W-1:0]                 growth_a;

  // Multiplier
  logic [  MUL_STAGES:1]                 mul_valid_q;
  job_e                                  mul_kind_q        [1:MUL_STAGES];
  logic [           1:0]                 mul_line_q        [1:MUL_STAGES];
  logic [   MUL_A_W-1:0]                 mul_a_q;
  logic [   MUL_B_W-1:0]                 mul_b_q;
  logic [           1:0][   MUL_P_W-1:0] mul_rows;
  logic [           1:0][   MUL_P_W-1:0] mul_rows_q;
  logic [ MUL_LOW_W-1:0]                 mul_low_q;
  logic                                  mul_carry_q;
  logic [           1:0][MUL_HIGH_W-1:0] mul_high_q;
  logic [   MUL_P_W-1:0]                 mul_product_q;
  logic [  WEIGHT_W-1:0]                 mul_weight;

  // Group fields
  always_ff @(posedge clk) begin
    if (prep_weight_start) group_recip_q <= seq_weight_recip_first;
    if (seq_weight_segment_valid) segment_recip_q <= seq_weight_recip_next;
    for (int line = 0; line < LINES; line++) begin
      if (token_lane_load) aperture_q[line] <= prep_weight_seed_aperture[line];
    end
  end

  // Job choice, segment weights first
  always_comb begin
    job_issue = 1'b0;
    job_kind  = JOB_SEGMENT;
    job_line  = '0;
    for (int line = LINES - 1; line >= 0; line--) begin
      if (growth_pending_q[line]) begin
        job_issue = 1'b1;
        job_kind  = JOB_GROWTH;
        job_line  = 2'(line);
      end
    end
    for (int line = LINES - 1; line >= 0; line--) begin
      if (first_pending_q[line]) begin
        job_issue = 1'b1;
        job_kind  = JOB_FIRST;
        job_line  = 2'(line);
      end
    end
    for (int line = LINES - 1; line >= 0; line--) begin
      if (segment_pending_q[line]) begin
        job_issue = 1'b1;
        job_kind  = JOB_SEGMENT;
        job_line  = 2'(line);
      end
    end
  end

  // Job operands
  // The walk's first load wants 4 step (2 rx + 3 step - 1) less 8 step^2, which is
  // 4 step (2 rx + step - 1), so the growth job multiplies by that and needs no subtraction. The
  // factor is formed in GROWTH_A_W bits. It is only negative for a step of 0, whose product is 0
  // whatever the factor.
  assign growth_a = GROWTH_A_W'({prep_lane_seed_rx[mul_line_q[1]], 1'b0})
      + GROWTH_A_W'(prep_lane_seed_step[mul_line_q[1]]) - GROWTH_A_W'(1);

  always_comb begin
    case (mul_kind_q[1])
      JOB_SEGMENT: begin
        job_a = aperture_q[mul_line_q[1]];
        job_b = segment_recip_q;
      end
      JOB_FIRST: begin
        job_a = prep_weight_seed_aperture[mul_line_q[1]];
        job_b = group_recip_q;
      end
      default: begin
        job_a = MUL_A_W'(growth_a);
        job_b = MUL_B_W'(prep_lane_seed_step[mul_line_q[1]]);
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_pending_q <= '0;
      first_pending_q   <= '0;
      growth_pending_q  <= '0;
      mul_valid_q       <= '0;
    end else if (csr_unit_start) begin
      segment_pending_q <= '0;
      first_pending_q   <= '0;
      growth_pending_q  <= '0;
      mul_valid_q       <= '0;
    end else begin
      if (job_issue) begin
        case (job_kind)
          JOB_SEGMENT: segment_pending_q[job_line] <= 1'b0;
          JOB_FIRST:   first_pending_q[job_line] <= 1'b0;
          default:     growth_pending_q[job_line] <= 1'b0;
        endcase
      end
      if (token_weight_segment) segment_pending_q <= '1;
      if (prep_weight_start) begin
        first_pending_q  <= '1;
        growth_pending_q <= '1;
      end
      mul_valid_q <= {mul_valid_q[MUL_STAGES-1:1], job_issue};
    end
  end

  // Multiplier
  pst_bf_lane_product #(
      .WIDTH       (MUL_P_W),
      .MULTIPLIER_W(MUL_B_W)
  ) u_product (
      .product_multiplicand(MUL_P_W'(mul_a_q)),
      .product_multiplier  (mul_b_q),
      .product_addend      ('0),
      .product_rows        (mul_rows)
  );

  always_ff @(posedge clk) begin
    if (job_issue) begin
      mul_kind_q[1] <= job_kind;
      mul_line_q[1] <= job_line;
    end
    if (mul_valid_q[1]) begin
      mul_a_q       <= job_a;
      mul_b_q       <= job_b;
      mul_kind_q[2] <= mul_kind_q[1];
      mul_line_q[2] <= mul_line_q[1];
    end
    if (mul_valid_q[2]) begin
      mul_rows_q    <= mul_rows;
      mul_kind_q[3] <= mul_kind_q[2];
      mul_line_q[3] <= mul_line_q[2];
    end
    if (mul_valid_q[3]) begin
      {mul_carry_q, mul_low_q} <= (MUL_LOW_W + 1)'(mul_rows_q[0][MUL_LOW_W-1:0])
          + (MUL_LOW_W + 1)'(mul_rows_q[1][MUL_LOW_W-1:0]);
      mul_high_q[0] <= mul_rows_q[0][MUL_P_W-1:MUL_LOW_W];
      mul_high_q[1] <= mul_rows_q[1][MUL_P_W-1:MUL_LOW_W];
      mul_kind_q[4] <= mul_kind_q[3];
      mul_line_q[4] <= mul_line_q[3];
    end
    if (mul_valid_q[4]) begin
      mul_product_q <= {mul_high_q[0] + mul_high_q[1] + MUL_HIGH_W'(mul_carry_q), mul_low_q};
      mul_kind_q[5] <= mul_kind_q[4];
      mul_line_q[5] <= mul_line_q[4];
    end
  end

  // Weight lookup and the growth results
  assign mul_weight = (mul_product_q[MUL_P_W-1:RECIP_SHIFT+WEIGHT_INDEX_W] != '0) ? '0
      : csr_weight_table[mul_product_q[RECIP_SHIFT+:WEIGHT_INDEX_W]];

  always_ff @(posedge clk) begin
    if (mul_valid_q[MUL_STAGES]) begin
      case (mul_kind_q[MUL_STAGES])
        JOB_SEGMENT: weight_token_segment[mul_line_q[MUL_STAGES]] <= mul_weight;
        JOB_FIRST: weight_token_group[mul_line_q[MUL_STAGES]] <= mul_weight;
        JOB_GROWTH: weight_walk_growth[mul_line_q[MUL_STAGES]] <= GROWTH_W'({mul_product_q, 2'b00});
        default: ;
      endcase
    end
  end

  // The next group's jobs must be done before the lane is ready
  always_comb begin
    weight_prep_busy = (first_pending_q != '0) || (growth_pending_q != '0);
    for (int stage = 1; stage <= MUL_STAGES; stage++) begin
      weight_prep_busy = weight_prep_busy || (mul_valid_q[stage] && mul_kind_q[stage] != JOB_SEGMENT);
    end
  end

endmodule
