// Cover points of the beamformer's top-level testbench, on ports and testbench state only
module pst_bf_tb_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         irq,
    input logic         apb_psel,
    input logic         apb_penable,
    input logic         apb_pwrite,
    input logic [  9:0] apb_paddr,
    input logic [ 31:0] apb_pwdata,
    input logic [  3:0] apb_pstrb,
    input logic [ 31:0] apb_prdata,
    input logic         apb_pready,
    input logic         apb_pslverr,
    input logic         axi_arvalid,
    input logic         axi_arready,
    input logic [ 39:0] axi_araddr,
    input logic [  7:0] axi_arlen,
    input logic         axi_rvalid,
    input logic         axi_rready,
    input logic [  1:0] axi_rresp,
    input logic         axi_rlast,
    input logic         axi_awvalid,
    input logic         axi_awready,
    input logic [ 39:0] axi_awaddr,
    input logic [  7:0] axi_awlen,
    input logic         axi_wvalid,
    input logic         axi_wready,
    input logic         axi_bvalid,
    input logic         axi_bready,
    input logic [  1:0] axi_bresp
);

  localparam logic [7:0] WORD_CONTROL = 8'h02;
  localparam logic [7:0] WORD_STATUS = 8'h03;
  localparam logic [7:0] WORD_COMPLETION = 8'h06;
  localparam logic [7:0] WORD_SATURATED = 8'h08;
  localparam logic [7:0] WORD_LINES = 8'h18;
  localparam logic [7:0] WORD_ANGLES = 8'h1A;
  localparam logic [7:0] WORD_ANGLE_TRIG = 8'h40;
  localparam logic signed [15:0] SIN_LIMIT = 16'sd11207;
  localparam logic [40:0] ADDRESS_TOP = 41'h100_0000_0000;

  logic [7:0] word;
  logic setup;
  logic done;
  logic setup_write;
  logic push_accepted;
  logic abort_setup;
  logic status_read;
  logic completion_read;
  logic completion_valid;
  logic saturated_read;
  logic read_beat;
  logic read_done;
  logic write_response;
  logic writes_stalled;
  int reads_outstanding;
  int writes_outstanding;
  int jobs_in_flight;

  // Shadow of the job fields the cover points look at
  logic [7:0] lines_q;
  logic [3:0] angles_q;
  logic signed [15:0] sin_q[8];
  logic [7:0] steer_plus;
  logic [7:0] steer_minus;

  assign word = apb_paddr[9:2];
  assign setup = apb_psel && !apb_penable;
  assign done = apb_psel && apb_penable && apb_pready;
  assign setup_write = setup && apb_pwrite;
  assign push_accepted = done && apb_pwrite && word == WORD_CONTROL && apb_pwdata[0] && !apb_pslverr;
  assign abort_setup = setup_write && word == WORD_CONTROL && apb_pwdata[1];
  assign status_read = done && !apb_pwrite && word == WORD_STATUS;
  assign completion_read = done && !apb_pwrite && word == WORD_COMPLETION;
  assign completion_valid = completion_read && apb_prdata[31];
  assign saturated_read = done && !apb_pwrite && word == WORD_SATURATED;
  assign read_beat = axi_rvalid && axi_rready;
  assign read_done = read_beat && axi_rlast;
  assign write_response = axi_bvalid && axi_bready;
  assign writes_stalled = axi_awvalid && !axi_awready || axi_wvalid && !axi_wready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_q  <= '0;
      angles_q <= '0;
      for (int a = 0; a < 8; a++) sin_q[a] <= '0;
    end else if (setup_write) begin
      if (word == WORD_LINES && apb_pstrb[0]) lines_q <= apb_pwdata[7:0];
      if (word == WORD_ANGLES && apb_pstrb[0]) angles_q <= apb_pwdata[3:0];
      for (int a = 0; a < 8; a++) begin
        if (word == WORD_ANGLE_TRIG + 8'(2 * a)) begin
          if (apb_pstrb[0]) sin_q[a][7:0] <= apb_pwdata[7:0];
          if (apb_pstrb[1]) sin_q[a][15:8] <= apb_pwdata[15:8];
        end
      end
    end
  end

  for (genvar a = 0; a < 8; a++) begin : g_steer
    assign steer_plus[a]  = 4'(a) < angles_q && sin_q[a] == SIN_LIMIT;
    assign steer_minus[a] = 4'(a) < angles_q && sin_q[a] == -SIN_LIMIT;
  end

  // Traffic in flight, and jobs pushed whose completion has not been read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_outstanding <= 0;
      writes_outstanding <= 0;
      jobs_in_flight <= 0;
    end else begin
      reads_outstanding <= reads_outstanding + int'(axi_arvalid && axi_arready) - int'(read_done);
      writes_outstanding <= writes_outstanding + int'(axi_awvalid && axi_awready) -
          int'(write_response);
      jobs_in_flight <= jobs_in_flight + int'(push_accepted) - int'(completion_valid);
    end
  end

  // Jobs
  c_bf_angles_1 :
  cover property (@(posedge clk) disable iff (!rst_n) push_accepted && angles_q == 1);
  c_bf_angles_2 :
  cover property (@(posedge clk) disable iff (!rst_n) push_accepted && angles_q == 2);
  c_bf_angles_3 :
  cover property (@(posedge clk) disable iff (!rst_n) push_accepted && angles_q == 3);
  c_bf_angles_4 :
  cover property (@(posedge clk) disable iff (!rst_n) push_accepted && angles_q == 4);
  c_bf_angles_5 :
  cover property (@(posedge clk) disable iff (!rst_n) push_accepted && angles_q == 5);
  c_bf_angles_6 :
  cover property (@(posedge clk) disable iff (!rst_n) push_accepted && angles_q == 6);
  c_bf_angles_7 :
  cover property (@(posedge clk) disable iff (!rst_n) push_accepted && angles_q == 7);
  c_bf_angles_8 :
  cover property (@(posedge clk) disable iff (!rst_n) push_accepted && angles_q == 8);
  c_bf_steer_plus_limit :
  cover property (@(posedge clk) disable iff (!rst_n) push_accepted && steer_plus != 0);
  c_bf_steer_minus_limit :
  cover property (@(posedge clk) disable iff (!rst_n) push_accepted && steer_minus != 0);
  c_bf_partial_group :
  cover property (@(posedge clk) disable iff (!rst_n) push_accepted && lines_q[1:0] != 0);
  c_bf_push_refused :
  cover property (@(posedge clk) disable iff (!rst_n) done && apb_pslverr);
  c_bf_write_after_push :
  cover property (@(posedge clk) disable iff (!rst_n)
      setup_write && word == WORD_CONTROL && apb_pwdata[0] ##2 setup_write && word != WORD_CONTROL);

  // Completions
  c_bf_window_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) completion_valid && apb_prdata[10]);
  c_bf_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) saturated_read && apb_prdata[23:0] != 0);
  c_bf_status_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) completion_valid && apb_prdata[9:8] == 2'd1);
  c_bf_status_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) completion_valid && apb_prdata[9:8] == 2'd2);
  c_bf_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) completion_valid && apb_prdata[9:8] == 2'd3);
  c_bf_rresp_error :
  cover property (@(posedge clk) disable iff (!rst_n) read_beat && axi_rresp != 2'b00);
  c_bf_bresp_error :
  cover property (@(posedge clk) disable iff (!rst_n) write_response && axi_bresp != 2'b00);

  // Abort by phase of the running job
  c_bf_abort_no_job :
  cover property (@(posedge clk) disable iff (!rst_n) abort_setup && jobs_in_flight == 0);
  c_bf_abort_reading :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_setup && reads_outstanding != 0 && writes_outstanding == 0);
  c_bf_abort_writing :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_setup && writes_outstanding != 0 && reads_outstanding == 0);
  c_bf_abort_reading_writing :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_setup && writes_outstanding != 0 && reads_outstanding != 0);
  c_bf_abort_on_last_response :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_setup && write_response && writes_outstanding == 1 && reads_outstanding == 0);
  c_bf_abort_with_push :
  cover property (@(posedge clk) disable iff (!rst_n) abort_setup && apb_pwdata[0]);

  // Queues
  c_bf_job_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) status_read && apb_prdata[6:4] == 3'd4);
  c_bf_job_queue_empty_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      status_read && apb_prdata[6:4] == 3'd0 && apb_prdata[0]);
  c_bf_completion_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) status_read && apb_prdata[10:8] == 3'd4);
  c_bf_completion_queue_empty :
  cover property (@(posedge clk) disable iff (!rst_n) completion_read && !apb_prdata[31]);
  c_bf_job_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) status_read && apb_prdata[2]);

  // Traffic
  c_bf_writes_stalled_reads_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) writes_stalled && reads_outstanding != 0);
  c_bf_read_ends_at_top :
  cover property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid && axi_arready && {1'b0, axi_araddr} + {28'd0, {1'b0, axi_arlen} + 9'd1, 4'd0} == ADDRESS_TOP);
  c_bf_write_ends_at_top :
  cover property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid && axi_awready && {1'b0, axi_awaddr} + {28'd0, {1'b0, axi_awlen} + 9'd1, 4'd0} == ADDRESS_TOP);

  // Reset and interrupt
  c_bf_reset_reads_in_flight :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(reads_outstanding) != 0);
  c_bf_reset_writes_in_flight :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(writes_outstanding) != 0);
  c_bf_access_at_release :
  cover property (@(posedge clk) $rose(rst_n) && apb_psel);
  c_bf_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

endmodule
