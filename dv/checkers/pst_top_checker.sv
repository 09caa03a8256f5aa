// Port-level protocol assertions on pst_top
// Reset is sampled by the clocked assertions as well as used by the model flops
/* verilator lint_off SYNCASYNCNET */
module pst_top_checker #(
    parameter int unsigned AXI_ID_W = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                irq,
    input logic                apb_psel,
    input logic                apb_penable,
    input logic                apb_pwrite,
    input logic [         7:0] apb_paddr,
    input logic [        31:0] apb_pwdata,
    input logic [         3:0] apb_pstrb,
    input logic [        31:0] apb_prdata,
    input logic                apb_pready,
    input logic                apb_pslverr,
    input logic                axi_arvalid,
    input logic                axi_arready,
    input logic [AXI_ID_W-1:0] axi_arid,
    input logic [        39:0] axi_araddr,
    input logic [         7:0] axi_arlen,
    input logic [         2:0] axi_arsize,
    input logic [         1:0] axi_arburst,
    input logic [         3:0] axi_arcache,
    input logic [         2:0] axi_arprot,
    input logic                axi_rvalid,
    input logic                axi_rready,
    input logic [AXI_ID_W-1:0] axi_rid,
    input logic [       127:0] axi_rdata,
    input logic [         1:0] axi_rresp,
    input logic                axi_rlast,
    input logic                axi_awvalid,
    input logic                axi_awready,
    input logic [AXI_ID_W-1:0] axi_awid,
    input logic [        39:0] axi_awaddr,
    input logic [         7:0] axi_awlen,
    input logic [         2:0] axi_awsize,
    input logic [         1:0] axi_awburst,
    input logic [         3:0] axi_awcache,
    input logic [         2:0] axi_awprot,
    input logic                axi_wvalid,
    input logic                axi_wready,
    input logic [       127:0] axi_wdata,
    input logic [        15:0] axi_wstrb,
    input logic                axi_wlast,
    input logic                axi_bvalid,
    input logic                axi_bready,
    input logic [AXI_ID_W-1:0] axi_bid,
    input logic [         1:0] axi_bresp
);

  localparam int MAX_READS = 8;
  localparam logic [5:0] PUSH_WORD = 6'h10;

  // Mirror of the reset synchronizer, one stage longer for PREADY. With a random start state the
  // internal reset may begin low without an edge, and its flops then clear only on the first clock
  // edge in reset, so the testbench turns the assertions on after that edge.
  logic [2:0] reset_release_q;
  logic       sync_reset;
  logic       settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_release_q <= '0;
    else reset_release_q <= {reset_release_q[1:0], 1'b1};
  end

  assign sync_reset = !reset_release_q[1];
  assign settled = reset_release_q[2];

  // Transfer counters
  int reads_outstanding_q;
  int aw_ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_outstanding_q <= 0;
      aw_ahead_q <= 0;
    end else begin
      reads_outstanding_q <= reads_outstanding_q + int'(axi_arvalid && axi_arready) -
          int'(axi_rvalid && axi_rready && axi_rlast);
      aw_ahead_q <= aw_ahead_q + int'(axi_awvalid && axi_awready) - int'(axi_wvalid && axi_wready && axi_wlast);
    end
  end

  // Quiet while the synchronized reset is asserted
  a_reset_quiet :
  assert property (@(posedge clk)
      sync_reset |-> !axi_arvalid && !axi_rready && !axi_awvalid && !axi_wvalid && !axi_bready &&
                     !apb_pready && !apb_pslverr && !irq)
  else $error("output valid, ready or irq high during reset");

  a_outputs_known :
  assert property (@(posedge clk) settled |-> !$isunknown(
      {irq, apb_pready, apb_pslverr, axi_arvalid, axi_rready, axi_awvalid, axi_wvalid, axi_bready}
  ))
  else $error("control output unknown after reset");

  // APB
  a_apb_ready :
  assert property (@(posedge clk) settled |-> apb_pready)
  else $error("apb_pready low outside reset");

  a_apb_error_push_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr |-> apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr[7:2] == PUSH_WORD)
  else $error("apb_pslverr outside the access phase of a push");

  a_apb_rdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && !(apb_psel && apb_penable && apb_pready && !apb_pwrite) |-> apb_prdata == '0)
  else $error("apb_prdata nonzero while no read completes");

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("APB setup phase not followed by an access phase");

  a_apb_enable_in_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel)
  else $error("apb_penable without apb_psel");

  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=>
          apb_psel && apb_penable && $stable(
      {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb}
  ))
  else $error("APB request changed during wait states");

  // AXI valid held until ready, payload stable
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid && !axi_arready |=>
          axi_arvalid && $stable(
      {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arcache, axi_arprot}
  ))
  else $error("AR dropped or changed before its handshake");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid && !axi_awready |=>
          axi_awvalid && $stable(
      {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awcache, axi_awprot}
  ))
  else $error("AW dropped or changed before its handshake");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ))
  else $error("W dropped or changed before its handshake");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_rvalid && !axi_rready |=> axi_rvalid && $stable(
      {axi_rid, axi_rdata, axi_rresp, axi_rlast}
  ))
  else $error("R dropped or changed before its handshake");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_bvalid && !axi_bready |=> axi_bvalid && $stable(
      {axi_bid, axi_bresp}
  ))
  else $error("B dropped or changed before its handshake");

  // Fixed request fields
  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> axi_arsize == 3'd4 && axi_arburst == 2'b01 && axi_arcache == 4'b0011 && axi_arprot == 3'b000 &&
                      axi_arlen <= 8'd15 && axi_araddr[3:0] == 4'h0 && axi_arid <= AXI_ID_W'(1))
  else $error("AR field out of range");

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid |-> axi_awsize == 3'd4 && axi_awburst == 2'b01 && axi_awcache == 4'b0011 && axi_awprot == 3'b000 &&
                      axi_awlen <= 8'd15 && axi_awaddr[3:0] == 4'h0 && axi_awid == '0)
  else $error("AW field out of range");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> {1'b0, axi_araddr[11:0]} + {1'b0, axi_arlen, 4'h0} + 13'd16 <= 13'h1000)
  else $error("read burst crosses a 4 KB boundary");

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid |-> {1'b0, axi_awaddr[11:0]} + {1'b0, axi_awlen, 4'h0} + 13'd16 <= 13'h1000)
  else $error("write burst crosses a 4 KB boundary");

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wvalid |-> axi_wstrb == 16'hFFFF || axi_wstrb == 16'h00FF && axi_wlast)
  else $error("WSTRB neither all ones nor 00FF on a last beat");

  // Ordering and limits
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wvalid |-> aw_ahead_q > 0 || aw_ahead_q == 0 && axi_awvalid)
  else $error("W beat offered before the AWVALID of its burst");

  a_reads_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads_outstanding_q <= MAX_READS)
  else $error("more than %0d read bursts outstanding", MAX_READS);

  a_r_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rvalid |-> reads_outstanding_q > 0)
  else $error("read data without an outstanding burst");

endmodule
/* verilator lint_on SYNCASYNCNET */
