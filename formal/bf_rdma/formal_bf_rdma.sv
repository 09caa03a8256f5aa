// Proof harness of pst_bf_rdma: beats per burst, outstanding bursts, stop on error
//
// The harness plays the sequencer, with loads of any half, angle and window start, and a correct
// AXI subordinate that returns the beats of every accepted burst in order, with RLAST on the
// burst's last beat and any response. It counts the bursts outstanding at the port and the beats
// of the burst under way, and it remembers when the job stopped.
module formal_bf_rdma
  import pst_bf_pkg::AXI_ADDR_W;
  import pst_bf_pkg::AXI_DATA_W;
  import pst_bf_pkg::AXI_ID_W;
  import pst_bf_pkg::AXI_READ_OUTSTANDING;
  import pst_bf_pkg::bf_fill_t;
  import pst_bf_pkg::bf_job_t;
  import pst_bf_pkg::bf_load_t;
#(
    parameter int unsigned ELEMENTS = 4,
    parameter int unsigned WINDOW_WORDS = 2,
    parameter int unsigned ABORT = 0
) (
    input logic                  clk,
    input bf_job_t               any_job,
    input logic                  any_start,
    input logic                  any_abort,
    input logic                  seq_rdma_load_valid,
    input bf_load_t              seq_rdma_load,
    input logic                  axi_arready,
    input logic                  axi_rvalid,
    input logic [  AXI_ID_W-1:0] axi_rid,
    input logic [AXI_DATA_W-1:0] axi_rdata,
    input logic [           1:0] axi_rresp
);

  localparam int unsigned SLOTS = AXI_READ_OUTSTANDING + 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic                  rst_n;
  bf_job_t               csr_unit_job;
  logic                  csr_unit_start;
  logic                  seq_unit_abort;
  logic                  rdma_seq_load_ready;
  logic                  rdma_seq_load_done;
  logic                  rdma_seq_error;
  logic                  rdma_seq_idle;
  logic                  rdma_chbuf_fill_valid;
  bf_fill_t              rdma_chbuf_fill;
  logic                  axi_arvalid;
  logic [  AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [           7:0] axi_arlen;
  logic [           2:0] axi_arsize;
  logic [           1:0] axi_arburst;
  logic [           3:0] axi_arcache;
  logic [           2:0] axi_arprot;
  logic                  axi_rready;
  logic                  axi_rlast;

  pst_bf_rdma #(
      .ELEMENTS    (ELEMENTS),
      .WINDOW_WORDS(WINDOW_WORDS)
  ) u_rdma (
      .clk                  (clk),
      .rst_n                (rst_n),
      .csr_unit_job         (csr_unit_job),
      .csr_unit_start       (csr_unit_start),
      .seq_unit_abort       (seq_unit_abort),
      .seq_rdma_load_valid  (seq_rdma_load_valid),
      .rdma_seq_load_ready  (rdma_seq_load_ready),
      .seq_rdma_load        (seq_rdma_load),
      .rdma_seq_load_done   (rdma_seq_load_done),
      .rdma_seq_error       (rdma_seq_error),
      .rdma_seq_idle        (rdma_seq_idle),
      .rdma_chbuf_fill_valid(rdma_chbuf_fill_valid),
      .rdma_chbuf_fill      (rdma_chbuf_fill),
      .axi_arvalid          (axi_arvalid),
      .axi_arready          (axi_arready),
      .axi_arid             (axi_arid),
      .axi_araddr           (axi_araddr),
      .axi_arlen            (axi_arlen),
      .axi_arsize           (axi_arsize),
      .axi_arburst          (axi_arburst),
      .axi_arcache          (axi_arcache),
      .axi_arprot           (axi_arprot),
      .axi_rvalid           (axi_rvalid),
      .axi_rready           (axi_rready),
      .axi_rid              (axi_rid),
      .axi_rdata            (axi_rdata),
      .axi_rresp            (axi_rresp),
      .axi_rlast            (axi_rlast)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Jobs one at a time, each ending when the unit is idle after it stopped or after a while
  bf_job_t job_q;
  logic    busy_q;
  logic    stopped_q;

  assign csr_unit_start = any_start && !init_q && (!busy_q || rdma_seq_idle);
  assign csr_unit_job   = csr_unit_start ? any_job : job_q;

  always_comb begin
    if (csr_unit_start) begin
      assume (any_job.channel_base[4:0] == '0 && any_job.channel_pitch[4:0] == '0
              && any_job.angle_stride[4:0] == '0);
      assume (any_job.record_samples >= 16'd16 && any_job.record_samples[3:0] == '0
              && any_job.record_samples <= 16'd32768);
      assume (any_job.window >= 10'd32 && any_job.window[3:0] == '0
              && 32'(any_job.window) <= 16 * WINDOW_WORDS);
      assume (any_job.angles >= 4'd1 && any_job.angles <= 4'd8);
      // the push check keeps the records below 2^40, here with room to spare
      assume (any_job.channel_base[AXI_ADDR_W-1:AXI_ADDR_W-2] == '0
              && any_job.channel_pitch[31:28] == '0 && any_job.angle_stride[31:28] == '0);
    end
  end

  // The sequencer's abort: from a read error, or any cycle of the job in the abort task
  assign seq_unit_abort = busy_q && !csr_unit_start && (stopped_q || rdma_seq_error
                          || (ABORT != 0 && any_abort));

  always_ff @(posedge clk) begin
    if (init_q) begin
      busy_q    <= 1'b0;
      stopped_q <= 1'b0;
    end else if (csr_unit_start) begin
      job_q     <= any_job;
      busy_q    <= 1'b1;
      stopped_q <= 1'b0;
    end else if (seq_unit_abort) begin
      stopped_q <= 1'b1;
    end
  end

  always_comb begin
    if (seq_rdma_load_valid) begin
      assume (busy_q && !csr_unit_start);
      assume (seq_rdma_load.angle < 3'(job_q.angles));
    end
    if (ABORT == 0) begin
      assume (axi_rresp == RESP_OKAY);
    end
  end

  // Subordinate: accepted bursts in order, beats only for them, RLAST on each burst's last beat
  logic [SLOTS-1:0][3:0] length_q;
  logic [ SLOT_W-1:0]    head_q;
  logic [ SLOT_W-1:0]    tail_q;
  logic [ SLOT_W:0]      outstanding_q;
  logic [        3:0]    beat_q;
  logic                  ar_fire;
  logic                  r_fire;
  logic                  burst_end;

  assign ar_fire   = axi_arvalid && axi_arready;
  assign r_fire    = axi_rvalid && axi_rready;
  assign axi_rlast = beat_q == length_q[head_q];
  assign burst_end = r_fire && axi_rlast;

  always_comb begin
    assume (!axi_rvalid || (outstanding_q != '0 && axi_rready));
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      head_q        <= '0;
      tail_q        <= '0;
      outstanding_q <= '0;
      beat_q        <= '0;
    end else begin
      if (ar_fire) begin
        length_q[tail_q] <= axi_arlen[3:0];
        tail_q           <= (tail_q == SLOT_W'(SLOTS - 1)) ? '0 : tail_q + 1'b1;
      end
      if (burst_end) begin
        head_q <= (head_q == SLOT_W'(SLOTS - 1)) ? '0 : head_q + 1'b1;
        beat_q <= '0;
      end else if (r_fire) begin
        beat_q <= beat_q + 1'b1;
      end
      outstanding_q <= outstanding_q + (SLOT_W + 1)'(ar_fire) - (SLOT_W + 1)'(burst_end);
    end
  end

  // Words taken from the beats, and beats received, since reset
  logic [7:0] words_q;
  logic [7:0] beats_q;
  logic [7:0] beats_d1_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      words_q    <= '0;
      beats_q    <= '0;
      beats_d1_q <= '0;
    end else begin
      words_q    <= words_q + 8'(u_rdma.word_ready);
      beats_q    <= beats_q + 8'(r_fire);
      beats_d1_q <= beats_q;
    end
  end

  // New addresses and the stop
  logic ar_waiting_q;
  logic error_beat_q;
  logic error_late_q;
  logic abort_seen_q;
  logic ar_new;

  assign ar_new = axi_arvalid && !ar_waiting_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      ar_waiting_q <= 1'b0;
      error_beat_q <= 1'b0;
      error_late_q <= 1'b0;
      abort_seen_q <= 1'b0;
    end else begin
      ar_waiting_q <= axi_arvalid && !axi_arready;
      error_beat_q <= !csr_unit_start && (error_beat_q || (r_fire && axi_rresp != RESP_OKAY));
      error_late_q <= !csr_unit_start && error_beat_q;
      abort_seen_q <= !csr_unit_start && (abort_seen_q || seq_unit_abort);
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // bursts of an even number of beats, at most 16
      if (axi_arvalid) begin
        assert (axi_arlen[0] && axi_arlen <= 8'd15 && axi_araddr[4:0] == '0);
      end
      // at most 16 bursts outstanding
      assert (outstanding_q <= (SLOT_W + 1)'(AXI_READ_OUTSTANDING));
      // no new address from the second cycle after an error beat or the cycle after an abort
      if (ar_new) begin
        assert (!error_late_q && !abort_seen_q);
      end
      // beats are paired into words burst by burst
      if (ABORT == 0) begin
        assert (beats_d1_q == {words_q[6:0], 1'b0} + 8'(u_rdma.beat_odd_q));
        if (burst_end) begin
          assert (beats_q[0]);
        end
      end
    end
  end

  // Helper invariants for the induction
  logic       beat_d1_q;
  logic       last_d1_q;
  logic [1:0] resp_d1_q;
  logic [1:0] slice_entries;
  logic [4:0] inflight;
  logic       spare_valid;
  logic       out_valid;

  always_ff @(posedge clk) begin
    beat_d1_q <= !init_q && r_fire;
    last_d1_q <= burst_end;
    resp_d1_q <= axi_rresp;
  end

  assign spare_valid   = u_rdma.u_ar_slice.spare_valid_q;
  assign out_valid     = u_rdma.u_ar_slice.out_valid_q;
  assign slice_entries = 2'(out_valid) + 2'(spare_valid);
  assign inflight      = 5'(u_rdma.inflight_q);

  always_comb begin
    if (rst_n) begin
      // read beats as the unit registered them
      assert (u_rdma.r_valid_s1 == beat_d1_q);
      if (beat_d1_q) begin
        assert (u_rdma.r_last_s1 == last_d1_q && u_rdma.r_resp_s1 == resp_d1_q);
      end
      if (!init_q && u_rdma.rready_q == 1'b0) begin
        assert (!beat_d1_q);
      end
      // the subordinate's queue
      assert (outstanding_q == ((tail_q >= head_q) ? (SLOT_W + 1)'(tail_q - head_q)
                                : (SLOT_W + 1)'(32'(tail_q) + SLOTS - 32'(head_q))));
      assert (head_q < SLOT_W'(SLOTS) && tail_q < SLOT_W'(SLOTS));
      if (outstanding_q != '0) begin
        assert (beat_q <= length_q[head_q] && length_q[head_q][0]);
      end else begin
        assert (beat_q == '0);
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        assert (length_q[slot][0] || 32'(((32'(slot) + SLOTS - 32'(head_q)) % SLOTS))
                                     >= 32'(outstanding_q));
      end
      // bursts in flight, from the slice to the registered last beat
      assert (inflight == 5'(slice_entries) + 5'(outstanding_q) + 5'(beat_d1_q && last_d1_q));
      assert (inflight <= 5'(AXI_READ_OUTSTANDING));
      if (u_rdma.inflight_room_q) begin
        assert (inflight < 5'(AXI_READ_OUTSTANDING));
      end
      if (spare_valid) begin
        assert (out_valid);
      end
      // the stop holds back every new address
      if (u_rdma.u_stop.stop_q) begin
        assert (!spare_valid);
        if (axi_arvalid) begin
          assert (ar_waiting_q);
        end
      end
      if (error_late_q || abort_seen_q) begin
        assert (u_rdma.u_stop.stop_q);
      end
      assert (beats_q[0] == beat_q[0]);
      assert (beats_d1_q == beats_q - 8'(beat_d1_q));
      if (error_beat_q && !u_rdma.u_stop.stop_q) begin
        assert (beat_d1_q && resp_d1_q != RESP_OKAY);
      end
      if (ABORT == 0) begin
        assert (!u_rdma.u_stop.stop_q && !error_beat_q && !abort_seen_q);
      end
    end
  end

endmodule
