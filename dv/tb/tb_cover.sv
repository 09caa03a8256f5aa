// Cover points seen at the ports of pst_top
module tb_cover #(
    parameter int unsigned AXI_ID_W = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                irq,
    input logic                apb_psel,
    input logic                apb_penable,
    input logic                apb_pwrite,
    input logic [         7:0] apb_paddr,
    input logic [        31:0] apb_prdata,
    input logic                apb_pready,
    input logic                apb_pslverr,
    input logic                axi_arvalid,
    input logic                axi_arready,
    input logic                axi_rvalid,
    input logic                axi_rready,
    input logic [AXI_ID_W-1:0] axi_rid,
    input logic [         1:0] axi_rresp,
    input logic                axi_rlast,
    input logic                axi_awvalid,
    input logic                axi_awready,
    input logic                axi_wvalid,
    input logic                axi_wready,
    input logic [        15:0] axi_wstrb,
    input logic                axi_wlast,
    input logic                axi_bvalid,
    input logic                axi_bready,
    input logic [         1:0] axi_bresp
);

  logic read_beat;
  logic read_error;
  logic write_error;
  logic completion_read;
  int   reads_outstanding;

  assign read_beat = axi_rvalid && axi_rready;
  assign read_error = read_beat && axi_rresp != 2'b00;
  assign write_error = axi_bvalid && axi_bready && axi_bresp != 2'b00;
  assign completion_read = apb_psel && apb_penable && apb_pready && !apb_pwrite && apb_paddr[7:2] == 6'h11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reads_outstanding <= 0;
    else
      reads_outstanding <= reads_outstanding + int'(axi_arvalid && axi_arready) - int'(read_beat && axi_rlast);
  end

  // Read channel
  c_read_interleave :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_beat && !axi_rlast ##1 read_beat && axi_rid != $past(
      axi_rid
  ));
  c_read_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) axi_rvalid && !axi_rready);
  c_reads_eight :
  cover property (@(posedge clk) disable iff (!rst_n) reads_outstanding == 8);
  c_ar_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready);

  // Write channels
  c_w_before_aw_handshake :
  cover property (@(posedge clk) disable iff (!rst_n)
      axi_wvalid && axi_wready && axi_awvalid && !axi_awready);
  c_odd_last_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
      axi_wvalid && axi_wready && axi_wlast && axi_wstrb == 16'h00FF);
  c_write_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) axi_bvalid && !axi_bready);

  // Errors
  c_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) read_error);
  c_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) write_error);
  c_errors_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) read_error && write_error);
  c_read_error_aw_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) read_error && axi_awvalid && !axi_awready);

  // APB, irq and reset
  c_push_refused :
  cover property (@(posedge clk) disable iff (!rst_n) apb_pslverr);
  c_completion_empty :
  cover property (@(posedge clk) disable iff (!rst_n) completion_read && !apb_prdata[31]);
  c_completion_valid :
  cover property (@(posedge clk) disable iff (!rst_n) completion_read && apb_prdata[31]);
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));
  c_reset_with_reads :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(reads_outstanding) != 0);
  c_access_in_reset_release :
  cover property (@(posedge clk) $rose(rst_n) && apb_psel);

endmodule
