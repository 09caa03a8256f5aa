// Single-port synchronous RAM wrapper
//
// One access per cycle, read data registered and held until the next read. In synthesis the
// shapes that the ASAP7 platform provides map to its fake RAM macros. Other shapes stay
// behavioural and must remain under 4,096 bits.
module pst_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ram_enable,
    input  logic              ram_write,
    input  logic [ADDR_W-1:0] ram_addr,
    input  logic [ WIDTH-1:0] ram_wdata,
    output logic [ WIDTH-1:0] ram_rdata
);

`ifdef PST_SYNTHESIS
  if (DEPTH == 256 && WIDTH == 128) begin : g_macro_256x128
    fakeram_256x128 u_macro (
        .clk    (clk),
        .ce_in  (ram_enable),
        .we_in  (ram_write),
        .addr_in(ram_addr),
        .wd_in  (ram_wdata),
        .rd_out (ram_rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 22) begin : g_macro_64x22
    fakeram_64x22 u_macro (
        .clk    (clk),
        .ce_in  (ram_enable),
        .we_in  (ram_write),
        .addr_in(ram_addr),
        .wd_in  (ram_wdata),
        .rd_out (ram_rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 256) begin : g_macro_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (ram_enable),
        .we_in  (ram_write),
        .addr_in(ram_addr),
        .wd_in  (ram_wdata),
        .rd_out (ram_rdata)
    );
  end else if (DEPTH == 2048 && WIDTH == 39) begin : g_macro_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (ram_enable),
        .we_in  (ram_write),
        .addr_in(ram_addr),
        .wd_in  (ram_wdata),
        .rd_out (ram_rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 256) begin : g_macro_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (ram_enable),
        .we_in  (ram_write),
        .addr_in(ram_addr),
        .wd_in  (ram_wdata),
        .rd_out (ram_rdata)
    );
  end else begin : g_flops
    if (DEPTH * WIDTH > 4096) begin : g_too_large
      $error("pst_ram_sp: no macro for %0d x %0d", DEPTH, WIDTH);
    end
`endif

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Storage has no reset, the way a RAM macro has none
    always_ff @(posedge clk) begin
      if (ram_enable && ram_write) begin
        mem_q[ram_addr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_enable && !ram_write) begin
        rdata_q <= mem_q[ram_addr];
      end
    end

    assign ram_rdata = rdata_q;

`ifdef PST_SYNTHESIS
  end
`endif

endmodule
