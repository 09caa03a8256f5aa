// Reset synchronizer with its chain inverted, read by the equivalence reference
//
// The ASAP7 flops store the complement of their D pin, so the netlist's synchronizer holds the
// inverse of rtl/pst_reset_sync.sv. The checker wants the flop that drives the clears to have a
// partner of the same polarity in the reference, so the reference reads this copy instead. It is
// proved equal to the RTL one register by register (make pnr-equivalence, run reset_sync).
module pst_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [STAGES-1:0] sync_chain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_chain_q <= '1;
    end else begin
      sync_chain_q <= {sync_chain_q[STAGES-2:0], 1'b0};
    end
  end

  assign rst_sync_n = !sync_chain_q[STAGES-1];

endmodule
