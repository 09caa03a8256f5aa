// Behavioural model of the RAM macro fakeram7_64x256 for gate-level simulation
module fakeram7_64x256 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] storage[64];

  // A read holds its word on rd_out until the next read, as the RAM wrapper expects. An unknown
  // enable makes the read port unknown, so an X on the controls shows.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      storage[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= storage[addr_in];
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
    end
  end

endmodule
