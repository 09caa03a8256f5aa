// Two-entry registered slice for an AXI manager channel
//
// The presented entry and a spare are both flops, and the not-full flag is registered, so the
// logic that creates a request never sees the subordinate's READY. READY only moves the slice.
// A drop removes the spare entry, which was never presented, while the presented one stays until
// its handshake.
module pst_bf_slice #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             slice_drop_spare,
    input  logic             push_valid,
    input  logic [WIDTH-1:0] push_data,
    output logic             slice_not_full,
    output logic             slice_empty,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             spare_valid_q;
  logic [WIDTH-1:0] spare_data_q;
  logic             not_full_q;
  logic             pop;
  logic             spare_live;
  logic             out_load_spare;
  logic             push_to_out;
  logic             push_to_spare;
  logic             out_valid_next;
  logic             spare_valid_next;

  assign pop              = out_valid_q && out_ready;
  assign spare_live       = spare_valid_q && !slice_drop_spare;
  assign out_load_spare   = pop && spare_live;
  assign push_to_out      = push_valid && (!out_valid_q || (pop && !spare_live));
  assign push_to_spare    = push_valid && !push_to_out;

  assign out_valid_next   = (out_valid_q && !pop) || out_load_spare || push_to_out;
  assign spare_valid_next = (spare_live && !out_load_spare) || push_to_spare;

  // Flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
      not_full_q    <= 1'b0;
    end else begin
      out_valid_q   <= out_valid_next;
      spare_valid_q <= spare_valid_next;
      not_full_q    <= !(out_valid_next && spare_valid_next);
    end
  end

  // Entries
  always_ff @(posedge clk) begin
    if (out_load_spare) begin
      out_data_q <= spare_data_q;
    end else if (push_to_out) begin
      out_data_q <= push_data;
    end
    if (push_to_spare) begin
      spare_data_q <= push_data;
    end
  end

  assign slice_not_full = not_full_q;
  assign slice_empty    = !out_valid_q && !spare_valid_q;
  assign out_valid      = out_valid_q;
  assign out_data       = out_data_q;

endmodule
