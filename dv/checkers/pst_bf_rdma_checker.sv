// Assertions for pst_bf_rdma: AXI read rules, burst shape, outstanding limit, fills and abort
// Reset is sampled by the clocked assertions as well as used by the model flops
/* verilator lint_off SYNCASYNCNET */
module pst_bf_rdma_checker #(
    parameter int unsigned ELEMENTS = pst_bf_pkg::ELEMENTS,
    parameter int unsigned WINDOW_WORDS = pst_bf_pkg::WINDOW_WORDS,
    parameter int unsigned AXI_ID_W = pst_bf_pkg::AXI_ID_W
) (
    input logic                                              clk,
    input logic                                              rst_n,
    // Only the window length is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input pst_bf_pkg::bf_job_t                               csr_unit_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                              csr_unit_start,
    input logic                                              seq_unit_abort,
    input logic                                              seq_rdma_load_valid,
    input logic                                              rdma_seq_load_ready,
    // Only the half of a load and the place of a fill are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input pst_bf_pkg::bf_load_t                              seq_rdma_load,
    input logic                                              rdma_seq_load_done,
    input logic                                              rdma_seq_error,
    input logic                                              rdma_seq_idle,
    input logic                                              rdma_chbuf_fill_valid,
    input pst_bf_pkg::bf_fill_t                              rdma_chbuf_fill,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                              axi_arvalid,
    input logic                                              axi_arready,
    input logic                 [              AXI_ID_W-1:0] axi_arid,
    input logic                 [pst_bf_pkg::AXI_ADDR_W-1:0] axi_araddr,
    input logic                 [                       7:0] axi_arlen,
    input logic                 [                       2:0] axi_arsize,
    input logic                 [                       1:0] axi_arburst,
    input logic                 [                       3:0] axi_arcache,
    input logic                 [                       2:0] axi_arprot,
    input logic                                              axi_rvalid,
    input logic                                              axi_rready,
    input logic                 [pst_bf_pkg::AXI_DATA_W-1:0] axi_rdata,
    input logic                 [                       1:0] axi_rresp,
    input logic                                              axi_rlast,
    input logic                                              stop_now,
    input logic                                              word_ready,
    input logic                                              fetch_active_q,
    input logic                                              issue_push,
    input logic                                              ar_not_full
);

  import pst_bf_pkg::AXI_READ_OUTSTANDING;
  import pst_bf_pkg::LANES_PER_RAM;

  localparam int unsigned SLOTS = 32;

  logic ar_fire;
  logic r_fire;
  logic ar_new;
  logic error_beat_q;
  logic error_late_q;
  logic abort_seen_q;
  logic ar_pending_q;
  logic stopped_q;
  logic error_seen_q;
  logic released_q;
  int unsigned outstanding_q;
  int unsigned burst_len_q[SLOTS];
  int unsigned burst_head_q;
  int unsigned burst_tail_q;
  int unsigned beat_index_q;
  int unsigned loads_q;
  logic load_half_q[2];
  int unsigned fill_element;
  int unsigned fill_word;
  logic fill_half_known;
  logic load_fire;

  assign ar_fire = axi_arvalid && axi_arready;
  assign r_fire = axi_rvalid && axi_rready;
  assign ar_new = axi_arvalid && !ar_pending_q;
  assign load_fire = seq_rdma_load_valid && rdma_seq_load_ready;
  assign fill_element = 32'(rdma_chbuf_fill.ram) * LANES_PER_RAM
      + 32'(rdma_chbuf_fill.addr) / WINDOW_WORDS;
  assign fill_word = 32'(rdma_chbuf_fill.addr) % WINDOW_WORDS;
  assign fill_half_known = (loads_q >= 1 && load_half_q[0] == rdma_chbuf_fill.half)
      || (loads_q >= 2 && load_half_q[1] == rdma_chbuf_fill.half);

  // Reference bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_pending_q  <= 1'b0;
      error_beat_q  <= 1'b0;
      error_late_q  <= 1'b0;
      abort_seen_q  <= 1'b0;
      stopped_q     <= 1'b0;
      error_seen_q  <= 1'b0;
      released_q    <= 1'b0;
      outstanding_q <= 0;
      burst_head_q  <= 0;
      burst_tail_q  <= 0;
      beat_index_q  <= 0;
      loads_q       <= 0;
    end else begin
      released_q   <= 1'b1;
      ar_pending_q <= axi_arvalid && !axi_arready;
      error_beat_q <= !csr_unit_start && (error_beat_q || (r_fire && axi_rresp != 2'b00));
      error_late_q <= !csr_unit_start && error_beat_q;
      abort_seen_q <= !csr_unit_start && (abort_seen_q || seq_unit_abort);
      if (csr_unit_start) begin
        stopped_q <= 1'b0;
      end else if (stop_now) begin
        stopped_q <= 1'b1;
      end
      if (csr_unit_start) begin
        error_seen_q <= 1'b0;
      end else if (rdma_seq_error) begin
        error_seen_q <= 1'b1;
      end
      if (ar_fire) begin
        burst_len_q[burst_tail_q] <= 32'(axi_arlen);
        burst_tail_q <= (burst_tail_q + 1) % SLOTS;
      end
      if (r_fire) begin
        if (beat_index_q == burst_len_q[burst_head_q]) begin
          beat_index_q <= 0;
          burst_head_q <= (burst_head_q + 1) % SLOTS;
        end else begin
          beat_index_q <= beat_index_q + 1;
        end
      end
      outstanding_q <= outstanding_q + 32'(ar_fire)
          - 32'(r_fire && beat_index_q == burst_len_q[burst_head_q]);
      if (csr_unit_start || stop_now) begin
        loads_q <= 0;
      end else begin
        if (load_fire && !rdma_seq_load_done) begin
          load_half_q[loads_q] <= seq_rdma_load.half;
          loads_q <= loads_q + 1;
        end else if (rdma_seq_load_done && !load_fire) begin
          load_half_q[0] <= load_half_q[1];
          loads_q <= loads_q - 1;
        end else if (rdma_seq_load_done && load_fire) begin
          load_half_q[0] <= (loads_q == 2) ? load_half_q[1] : seq_rdma_load.half;
          load_half_q[1] <= seq_rdma_load.half;
        end
      end
    end
  end

  // Reset and the ready outputs
  assert property (@(posedge clk) !rst_n |-> !axi_arvalid && !axi_rready && !rdma_chbuf_fill_valid
      && !rdma_seq_load_ready)
  else $error("pst_bf_rdma: valid or ready high in reset");

  assert property (@(posedge clk) disable iff (!rst_n) released_q |-> axi_rready)
  else $error("pst_bf_rdma: RREADY low after reset");

  // Address channel
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready |=> axi_arvalid
      && $stable(
      axi_arid
  ) && $stable(
      axi_araddr
  ) && $stable(
      axi_arlen
  ))
  else $error("pst_bf_rdma: AR dropped or changed before ARREADY");

  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> axi_arid == '0
      && axi_arsize == 3'd4 && axi_arburst == 2'b01 && axi_arcache == 4'b0011
      && axi_arprot == 3'b000 && axi_arlen <= 8'd15 && axi_arlen[0] && axi_araddr[4:0] == 5'd0)
  else $error("pst_bf_rdma: bad AR attributes, address %h length %0d", axi_araddr, axi_arlen);

  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid
      |-> 32'(axi_araddr[7:0]) + 16 * (32'(axi_arlen) + 1) <= 256)
  else $error("pst_bf_rdma: burst at %h of %0d beats crosses 256 bytes", axi_araddr, axi_arlen + 1);

  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= AXI_READ_OUTSTANDING)
  else $error("pst_bf_rdma: more than %0d read bursts outstanding", AXI_READ_OUTSTANDING);

  assert property (@(posedge clk) disable iff (!rst_n) issue_push |-> ar_not_full)
  else $error("pst_bf_rdma: request pushed into a full address slice");

  // Nothing new on AR once the job stops
  assert property (@(posedge clk) disable iff (!rst_n) ar_new |-> !stopped_q)
  else $error("pst_bf_rdma: read address %h issued after an error or abort", axi_araddr);

  // At the port: no new burst from the second cycle after an error beat or the cycle after an abort
  assert property (@(posedge clk) disable iff (!rst_n) ar_new |-> !error_late_q && !abort_seen_q)
  else $error("pst_bf_rdma: read address %h first presented after the stop", axi_araddr);

  // Read data channel, from the subordinate
  assert property (@(posedge clk) disable iff (!rst_n) axi_rvalid && !axi_rready |=> axi_rvalid
      && $stable(
      axi_rdata
  ) && $stable(
      axi_rresp
  ) && $stable(
      axi_rlast
  ))
  else $error("pst_bf_rdma: R beat dropped or changed before RREADY");

  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> outstanding_q != 0)
  else $error("pst_bf_rdma: read beat with no burst outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) r_fire
      |-> axi_rlast == (beat_index_q == burst_len_q[burst_head_q]))
  else
    $error(
        "pst_bf_rdma: RLAST at beat %0d of a %0d-beat burst",
        beat_index_q,
        burst_len_q[burst_head_q] + 1
    );

  // Loads and fills
  assert property (@(posedge clk) disable iff (!rst_n) loads_q <= 2)
  else $error("pst_bf_rdma: more than two loads in flight");

  assert property (@(posedge clk) disable iff (!rst_n) rdma_seq_load_done |-> loads_q != 0)
  else $error("pst_bf_rdma: load done with no load in flight");

  assert property (@(posedge clk) disable iff (!rst_n) rdma_chbuf_fill_valid
      |-> !stopped_q && fill_half_known)
  else
    $error("pst_bf_rdma: fill to half %0d, which no load in progress owns", rdma_chbuf_fill.half);

  assert property (@(posedge clk) disable iff (!rst_n) rdma_chbuf_fill_valid
      |-> fill_element < ELEMENTS
      && fill_word < 32'(csr_unit_job.window[pst_bf_pkg::WINDOW_W-1:4]))
  else $error("pst_bf_rdma: fill to element %0d word %0d", fill_element, fill_word);

  assert property (@(posedge clk) disable iff (!rst_n) word_ready |-> fetch_active_q)
  else $error("pst_bf_rdma: read word completed with no load to take it");

  // Error and idle
  assert property (@(posedge clk) disable iff (!rst_n) r_fire && axi_rresp != 2'b00 && !error_seen_q
      && !csr_unit_start |=> rdma_seq_error || error_seen_q)
  else $error("pst_bf_rdma: read error not reported");

  assert property (@(posedge clk) disable iff (!rst_n) rdma_seq_error |-> !error_seen_q)
  else $error("pst_bf_rdma: second error pulse in one job");

  assert property (@(posedge clk) disable iff (!rst_n) rdma_seq_idle
      |-> !axi_arvalid && outstanding_q == 0)
  else $error("pst_bf_rdma: idle with a read burst outstanding");

endmodule
