// Cover points of the top-level testbench
module tb_cover #(
    parameter int unsigned AXI_ID_W = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                irq,
    input logic                                apb_psel,
    input logic                                apb_penable,
    input logic                                apb_pwrite,
    input logic                 [         7:0] apb_paddr,
    input logic                 [        31:0] apb_pwdata,
    input logic                 [         3:0] apb_pstrb,
    input logic                 [        31:0] apb_prdata,
    input logic                                apb_pready,
    input logic                                apb_pslverr,
    input logic                                axi_arvalid,
    input logic                                axi_arready,
    input logic                 [AXI_ID_W-1:0] axi_arid,
    input logic                 [        39:0] axi_araddr,
    input logic                                axi_rvalid,
    input logic                                axi_rready,
    input logic                 [AXI_ID_W-1:0] axi_rid,
    input logic                 [         1:0] axi_rresp,
    input logic                                axi_rlast,
    input logic                                axi_awvalid,
    input logic                                axi_awready,
    input logic                 [        39:0] axi_awaddr,
    input logic                                axi_wvalid,
    input logic                                axi_wready,
    input logic                 [       127:0] axi_wdata,
    input logic                 [        15:0] axi_wstrb,
    input logic                                axi_wlast,
    input logic                                axi_bvalid,
    input logic                                axi_bready,
    input logic                 [         1:0] axi_bresp,
    // Internal nets, connected by hierarchical name
    input logic                                csr_push_take,
    input logic                 [         3:0] csr_job_level,
    input logic                 [         3:0] csr_done_level,
    input logic                                csr_busy,
    input logic                                csr_unit_start,
    input logic                 [         1:0] peak_wdma_valid,
    input logic                 [         1:0] wdma_peak_ready,
    input pst_pkg::pst_record_t                peak_wdma_record[2],
    // Testbench state
    input logic                                tb_write_error_last
);

  localparam logic [3:0] QUEUE_FULL = 4'd8;

  typedef struct packed {
    logic axial_plus;
    logic axial_minus;
    logic lateral_plus;
    logic lateral_minus;
    logic zero_energy;
  } record_flags_t;

  logic read_beat;
  logic read_error;
  logic write_beat;
  logic write_error;
  logic completion_read;
  logic apb_setup;
  logic apb_done;
  logic push_setup;
  logic push_done;
  logic completion_setup;
  logic irq_status_write;
  logic irq_enable_write;
  logic irq_status_read;
  logic unmapped;
  logic read_error_seen;
  logic write_error_seen;
  int reads_outstanding;
  int writes_outstanding;
  logic [7:0] read_high_q[2];
  logic [1:0] read_high_valid_q;
  logic [7:0] write_high_q;
  logic write_high_valid_q;
  record_flags_t write_flags;

  assign read_beat = axi_rvalid && axi_rready;
  assign read_error = read_beat && axi_rresp != 2'b00;
  assign write_beat = axi_wvalid && axi_wready;
  assign write_error = axi_bvalid && axi_bready && axi_bresp != 2'b00;
  assign completion_read = apb_psel && apb_penable && apb_pready && !apb_pwrite && apb_paddr[7:2] == 6'h11;
  assign apb_setup = apb_psel && !apb_penable;
  assign apb_done = apb_psel && apb_penable && apb_pready;
  assign push_setup = apb_setup && apb_pwrite && apb_paddr[7:2] == 6'h10;
  assign push_done = apb_done && apb_pwrite && apb_paddr[7:2] == 6'h10;
  assign completion_setup = apb_setup && !apb_pwrite && apb_paddr[7:2] == 6'h11;
  assign irq_status_write = apb_done && apb_pwrite && apb_paddr[7:2] == 6'h15;
  assign irq_status_read = apb_done && !apb_pwrite && apb_paddr[7:2] == 6'h15;
  assign irq_enable_write = apb_done && apb_pwrite && apb_paddr[7:2] == 6'h16;
  assign unmapped = apb_paddr[7:2] inside {6'h02, 6'h03, 6'h0F, [6'h17 : 6'h3F]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reads_outstanding <= 0;
    else
      reads_outstanding <= reads_outstanding + int'(axi_arvalid && axi_arready) - int'(read_beat && axi_rlast);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) writes_outstanding <= 0;
    else
      writes_outstanding <= writes_outstanding + int'(axi_awvalid && axi_awready) - int'(axi_bvalid && axi_bready);
  end

  // Address bits 39:32 of the last burst per ID and of the last write burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_high_valid_q  <= '0;
      write_high_valid_q <= 0;
    end else begin
      if (axi_arvalid && axi_arready && axi_arid <= 1) begin
        read_high_q[axi_arid[0]] <= axi_araddr[39:32];
        read_high_valid_q[axi_arid[0]] <= 1;
      end
      if (axi_awvalid && axi_awready) begin
        write_high_q <= axi_awaddr[39:32];
        write_high_valid_q <= 1;
      end
    end
  end

  // A read error earlier in the burst of each ID
  logic [1:0] read_error_in_burst_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_error_in_burst_q <= '0;
    else if (read_beat)
      read_error_in_burst_q[axi_rid[0]] <= !axi_rlast && (read_error || read_error_in_burst_q[axi_rid[0]]);
  end

  // Errors seen since the job started
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_error_seen  <= 0;
      write_error_seen <= 0;
    end else if (csr_unit_start) begin
      read_error_seen  <= 0;
      write_error_seen <= 0;
    end else begin
      if (read_error) read_error_seen <= 1;
      if (write_error) write_error_seen <= 1;
    end
  end

  // Edge and energy flags of a written record
  function automatic record_flags_t record_flags(input logic [63:0] record);
    record_flags_t flags;
    flags.axial_plus = record[49] && !record[15];
    flags.axial_minus = record[49] && record[15];
    flags.lateral_plus = record[50] && !record[31];
    flags.lateral_minus = record[50] && record[31];
    flags.zero_energy = record[51];
    return flags;
  endfunction

  assign write_flags = record_flags(
      axi_wdata[63:0]
  ) | (axi_wstrb[8] ? record_flags(
      axi_wdata[127:64]
  ) : '0);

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
  c_read_crosses_4g :
  cover property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid && axi_arready && axi_arid <= 1 && read_high_valid_q[axi_arid[0]] &&
      axi_araddr[39:32] == read_high_q[axi_arid[0]] + 8'd1);
  c_r_gap_in_burst :
  cover property (@(posedge clk) disable iff (!rst_n) read_beat && !axi_rlast ##1 !axi_rvalid);

  // Write channels
  c_aw_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) axi_awvalid && !axi_awready);
  c_write_crosses_4g :
  cover property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid && axi_awready && write_high_valid_q && axi_awaddr[39:32] == write_high_q + 8'd1);
  c_w_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready);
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
  c_read_error_ref :
  cover property (@(posedge clk) disable iff (!rst_n) read_error && axi_rid == 0);
  c_read_error_search :
  cover property (@(posedge clk) disable iff (!rst_n) read_error && axi_rid == 1);
  c_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) write_error);
  c_errors_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) read_error && write_error);
  c_read_error_aw_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) read_error && axi_awvalid && !axi_awready);
  c_write_error_after_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) write_error && read_error_seen && !read_error);
  c_read_error_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) read_beat && axi_rresp == 2'b11);
  c_read_error_exokay :
  cover property (@(posedge clk) disable iff (!rst_n) read_beat && axi_rresp == 2'b01);
  c_write_error_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) axi_bvalid && axi_bready && axi_bresp == 2'b11);
  c_write_error_exokay :
  cover property (@(posedge clk) disable iff (!rst_n) axi_bvalid && axi_bready && axi_bresp == 2'b01);
  c_read_errors_in_burst :
  cover property (@(posedge clk) disable iff (!rst_n) read_error && read_error_in_burst_q[axi_rid[0]]);
  c_read_error_after_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) read_error && write_error_seen && !write_error);
  c_read_error_ar_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) read_error && axi_arvalid && !axi_arready);
  c_write_error_aw_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) write_error && axi_awvalid && !axi_awready);
  c_write_error_last_block :
  cover property (@(posedge clk) disable iff (!rst_n) tb_write_error_last);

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
  c_reset_with_writes :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(writes_outstanding) != 0);
  c_reset_while_aborting :
  cover property (@(posedge clk)
      !rst_n && $past(rst_n) && $past(csr_busy) && $past(read_error_seen || write_error_seen));
  c_reset_mid_job :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(csr_busy));
  c_access_in_reset_release :
  cover property (@(posedge clk) $rose(rst_n) && apb_psel);

  // Registers
  c_unmapped_access :
  cover property (@(posedge clk) disable iff (!rst_n) apb_done && unmapped);
  c_status_busy_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_done && !apb_pwrite && apb_paddr[7:2] == 6'h13 && apb_prdata[0]);
  c_status_aborting_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_done && !apb_pwrite && apb_paddr[7:2] == 6'h13 && apb_prdata[1]);

  // Interrupt
  c_irq_masked :
  cover property (@(posedge clk) disable iff (!rst_n) irq_status_read && apb_prdata[2:0] != 0 && !irq);
  c_irq_rise_on_enable :
  cover property (@(posedge clk) disable iff (!rst_n) irq_enable_write ##1 $rose(irq));
  c_irq_fall_on_w1c :
  cover property (@(posedge clk) disable iff (!rst_n) irq_status_write ##1 $fell(irq));
  c_irq_fall_on_pop :
  cover property (@(posedge clk) disable iff (!rst_n) completion_read ##1 $fell(irq));
  c_w1c_meets_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_setup && apb_pwrite && apb_paddr[7:2] == 6'h15 && apb_pstrb[0] && apb_pwdata[1]
      ##1 !irq ##1 irq);
  c_w1c_strobe_gated :
  cover property (@(posedge clk) disable iff (!rst_n)
      irq_status_write && !apb_pstrb[0] && apb_pwdata[2:1] != 0 && irq);

  // Queues
  c_push_strobe_zero :
  cover property (@(posedge clk) disable iff (!rst_n) push_done && apb_pstrb == 0 && !apb_pslverr);
  c_push_refused_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) push_setup && csr_unit_start ##1 apb_pslverr);
  c_push_accepted_at_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      push_setup && csr_unit_start && csr_job_level < QUEUE_FULL ##1 push_done && !apb_pslverr);
  c_completion_post_on_pop :
  cover property (@(posedge clk) disable iff (!rst_n)
      completion_setup && csr_done_level != 0 ##1 csr_done_level == $past(csr_done_level));
  c_completion_post_on_empty_pop :
  cover property (@(posedge clk) disable iff (!rst_n) completion_setup && csr_done_level == 0 ##1 csr_done_level == 1);
  c_push_to_full_queue :
  cover property (@(posedge clk) disable iff (!rst_n) csr_push_take && csr_job_level == QUEUE_FULL);
  c_back_to_back_start :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(csr_busy) ##[0:3] csr_unit_start);
  c_start_blocked_by_completions :
  cover property (@(posedge clk) disable iff (!rst_n)
      csr_done_level == QUEUE_FULL && csr_job_level != 0 && !csr_busy);

  // Records
  c_edge_axial_plus :
  cover property (@(posedge clk) disable iff (!rst_n) write_beat && write_flags.axial_plus);
  c_edge_axial_minus :
  cover property (@(posedge clk) disable iff (!rst_n) write_beat && write_flags.axial_minus);
  c_edge_lateral_plus :
  cover property (@(posedge clk) disable iff (!rst_n) write_beat && write_flags.lateral_plus);
  c_edge_lateral_minus :
  cover property (@(posedge clk) disable iff (!rst_n) write_beat && write_flags.lateral_minus);
  c_zero_energy :
  cover property (@(posedge clk) disable iff (!rst_n) write_beat && write_flags.zero_energy);
  c_ncc_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_beat && (axi_wdata[47:32] == 16'h7FFF || axi_wstrb[8] && axi_wdata[111:96] == 16'h7FFF));

  // Record hand-over order of the two arrays
  // A record whose index is above the count handed over so far overtakes an earlier point, which
  // can only be on the other array because each array delivers in raster order.
  logic [1:0] handover;
  logic [1:0] overtakes;
  logic [pst_pkg::POINT_W:0] handed_q;

  assign handover = peak_wdma_valid & wdma_peak_ready;

  for (genvar array = 0; array < 2; array++) begin : g_order
    assign overtakes[array] = handover[array] &&
        (pst_pkg::POINT_W + 1)'(peak_wdma_record[array].index) > handed_q + (pst_pkg::POINT_W + 1)'(handover[1-array]);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) handed_q <= '0;
    else if (csr_unit_start) handed_q <= '0;
    else
      handed_q <= handed_q + (pst_pkg::POINT_W + 1)'(handover[0]) + (pst_pkg::POINT_W + 1)'(handover[1]);
  end

  c_array0_overtakes :
  cover property (@(posedge clk) disable iff (!rst_n) overtakes[0]);
  c_array1_overtakes :
  cover property (@(posedge clk) disable iff (!rst_n) overtakes[1]);

endmodule

// Equal lane values at one compare of the argmax, by the step of the tie rule that decides
module tb_cover_tie #(
    parameter int unsigned ARRAY_ROWS = pst_pkg::ARRAY_ROWS,
    parameter int unsigned ARRAY_COLS = pst_pkg::ARRAY_COLS,
    localparam int unsigned ROW_W = (ARRAY_ROWS > 1) ? $clog2(ARRAY_ROWS) : 1,
    localparam int unsigned COL_W = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       compare,
    input logic                       left_valid,
    input logic [pst_pkg::LANE_W-1:0] left_value,
    input logic [          ROW_W-1:0] left_row,
    input logic [          COL_W-1:0] left_col,
    input logic                       right_valid,
    input logic [pst_pkg::LANE_W-1:0] right_value,
    input logic [          ROW_W-1:0] right_row,
    input logic [          COL_W-1:0] right_col
);

  int   left_b;
  int   left_a;
  int   right_b;
  int   right_a;
  logic tie;

  assign left_b = int'(left_row) - int'(ARRAY_ROWS / 2);
  assign left_a = int'(left_col) - int'(ARRAY_COLS / 2);
  assign right_b = int'(right_row) - int'(ARRAY_ROWS / 2);
  assign right_a = int'(right_col) - int'(ARRAY_COLS / 2);
  assign tie = compare && left_valid && right_valid && left_value == right_value;

  c_tie_abs_b :
  cover property (@(posedge clk) disable iff (!rst_n)
      tie && (left_b < 0 ? -left_b : left_b) != (right_b < 0 ? -right_b : right_b));
  c_tie_abs_a :
  cover property (@(posedge clk) disable iff (!rst_n)
      tie && (left_b == right_b || left_b == -right_b)
      && (left_a < 0 ? -left_a : left_a) != (right_a < 0 ? -right_a : right_a));
  c_tie_sign_b :
  cover property (@(posedge clk) disable iff (!rst_n)
      tie && left_b == -right_b && left_b != 0 && (left_a == right_a || left_a == -right_a));
  c_tie_sign_a :
  cover property (@(posedge clk) disable iff (!rst_n)
      tie && left_b == right_b && left_a == -right_a && left_a != 0);

endmodule

// Ties inside a drain beat and against the running best of the point
bind pst_peak_argmax tb_cover_tie #(
    .ARRAY_ROWS(ARRAY_ROWS),
    .ARRAY_COLS(ARRAY_COLS)
) u_cover_tie_beat (
    .clk        (clk),
    .rst_n      (rst_n),
    .compare    (valid_s2),
    .left_valid (pair_s2[0].valid),
    .left_value (pair_s2[0].value),
    .left_row   (pair_s2[0].row),
    .left_col   (pair_s2[0].col),
    .right_valid(pair_s2[1].valid),
    .right_value(pair_s2[1].value),
    .right_row  (pair_s2[1].row),
    .right_col  (pair_s2[1].col)
);

bind pst_peak_argmax tb_cover_tie #(
    .ARRAY_ROWS(ARRAY_ROWS),
    .ARRAY_COLS(ARRAY_COLS)
) u_cover_tie_point (
    .clk        (clk),
    .rst_n      (rst_n),
    .compare    (valid_s3 && !first_s3),
    .left_valid (beat_best_s3.valid),
    .left_value (beat_best_s3.value),
    .left_row   (beat_best_s3.row),
    .left_col   (beat_best_s3.col),
    .right_valid(best_q.valid),
    .right_value(best_q.value),
    .right_row  (best_q.row),
    .right_col  (best_q.col)
);
