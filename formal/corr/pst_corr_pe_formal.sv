// Proof harness for the PE's multiplier stages under gated valids
//
// One PE takes the valids as the array drives them, here free, and a reference PE takes every
// cycle, which is how the unit test runs the multiplier through every operand pair. Both see the
// same samples, so whenever a product was started two cycles back and moved on one cycle back, the
// two product registers must agree. With the unit test's sweep this gives the signed product for
// every operand pair and every valid pattern, and no solver reasons about the multiplier itself,
// because the two copies of it see the same inputs.
module pst_corr_pe_formal (
    input logic clk,

    // Free inputs
    input logic [pst_pkg::SAMPLE_W-1:0] any_kern,
    input logic [pst_pkg::SAMPLE_W-1:0] any_seg,
    input logic any_valid_s0,
    input logic any_valid_s1,
    input logic any_valid_s2,
    input logic any_restart_s2
);

  import pst_pkg::SKS_W;

  logic signed [SKS_W-1:0] gated_sum;
  logic signed [SKS_W-1:0] reference_sum;
  logic started_q = 1'b0;
  logic loaded_s1_q = 1'b0;
  logic loaded_s2_q = 1'b0;
  logic moved_s2_q = 1'b0;

  pst_corr_pe u_gated (
      .clk                (clk),
      .corr_pe_kern_sample(any_kern),
      .corr_pe_seg_sample (any_seg),
      .corr_pe_valid_s0   (any_valid_s0),
      .corr_pe_valid_s1   (any_valid_s1),
      .corr_pe_valid_s2   (any_valid_s2),
      .corr_pe_restart_s2 (any_restart_s2),
      .pe_corr_sum        (gated_sum)
  );

  pst_corr_pe u_reference (
      .clk                (clk),
      .corr_pe_kern_sample(any_kern),
      .corr_pe_seg_sample (any_seg),
      .corr_pe_valid_s0   (1'b1),
      .corr_pe_valid_s1   (1'b1),
      .corr_pe_valid_s2   (1'b1),
      .corr_pe_restart_s2 (1'b1),
      .pe_corr_sum        (reference_sum)
  );

  // Valids one and two cycles back
  always_ff @(posedge clk) begin
    started_q   <= 1'b1;
    loaded_s1_q <= any_valid_s0;
    loaded_s2_q <= loaded_s1_q;
    moved_s2_q  <= any_valid_s1;
  end

  always_comb begin
    if (started_q) begin
      if (loaded_s1_q) begin
        assert (u_gated.high_s1 == u_reference.high_s1);
        assert (u_gated.mid_s1 == u_reference.mid_s1);
        assert (u_gated.low_s1 == u_reference.low_s1);
      end
      if (loaded_s2_q && moved_s2_q) begin
        assert (u_gated.product_s2 == u_reference.product_s2);
      end
    end
  end

  // A product that is started, moved on and then held while the next operands arrive
  always_comb begin
    if (started_q) begin
      cover (loaded_s2_q && moved_s2_q && !any_valid_s1 && any_valid_s0);
    end
  end

endmodule
