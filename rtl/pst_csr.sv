// Control and status registers, job queue and job sequencer
//
// Every APB access is decoded in its setup phase: writes, pushes, pops and W1C take effect at the
// end of the setup phase, and the read data and PSLVERR are registered there, so the access phase
// completes without wait states. The sequencer moves the head of the job queue into the active job,
// pulses start, raises abort after the first error, and posts the tag and status into the
// completion queue once every unit is idle and the job has either finished or failed.
module pst_csr
  import pst_pkg::*;
#(
    localparam int unsigned ARRAYS = 2
) (
    input logic clk,
    input logic rst_n,

    // APB4 subordinate
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // Job control
    output pst_job_t                     csr_unit_job,
    output logic                         csr_unit_start,
    output logic                         csr_unit_abort,
    input  logic                         rdma_csr_error,
    input  logic                         rdma_csr_idle,
    input  logic                         band_csr_idle,
    input  logic                         wdma_csr_error,
    input  logic                         wdma_csr_done,
    input  logic                         wdma_csr_idle,
    input  logic     [POINT_COUNT_W-1:0] wdma_csr_records,
    input  logic     [       ARRAYS-1:0] corr_csr_idle,
    input  logic     [       ARRAYS-1:0] norm_csr_idle,
    input  logic     [       ARRAYS-1:0] peak_csr_idle,

    output logic irq
);

  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned JOB_LEVEL_W = $clog2(JOB_QUEUE_DEPTH + 1);
  localparam int unsigned DONE_LEVEL_W = $clog2(DONE_QUEUE_DEPTH + 1);

  // Register words
  localparam logic [WORD_W-1:0] REG_ID = 6'h00;
  localparam logic [WORD_W-1:0] REG_CONFIG = 6'h01;
  localparam logic [WORD_W-1:0] REG_REF_BASE_LO = 6'h04;
  localparam logic [WORD_W-1:0] REG_REF_BASE_HI = 6'h05;
  localparam logic [WORD_W-1:0] REG_SEARCH_BASE_LO = 6'h06;
  localparam logic [WORD_W-1:0] REG_SEARCH_BASE_HI = 6'h07;
  localparam logic [WORD_W-1:0] REG_OUT_BASE_LO = 6'h08;
  localparam logic [WORD_W-1:0] REG_OUT_BASE_HI = 6'h09;
  localparam logic [WORD_W-1:0] REG_PITCH = 6'h0A;
  localparam logic [WORD_W-1:0] REG_LINES = 6'h0B;
  localparam logic [WORD_W-1:0] REG_SAMPLES = 6'h0C;
  localparam logic [WORD_W-1:0] REG_THRESHOLD = 6'h0D;
  localparam logic [WORD_W-1:0] REG_TAG = 6'h0E;
  localparam logic [WORD_W-1:0] REG_PUSH = 6'h10;
  localparam logic [WORD_W-1:0] REG_COMPLETION = 6'h11;
  localparam logic [WORD_W-1:0] REG_LEVELS = 6'h12;
  localparam logic [WORD_W-1:0] REG_STATUS = 6'h13;
  localparam logic [WORD_W-1:0] REG_RECORDS = 6'h14;
  localparam logic [WORD_W-1:0] REG_IRQ_STATUS = 6'h15;
  localparam logic [WORD_W-1:0] REG_IRQ_ENABLE = 6'h16;

  localparam logic [APB_DATA_W-1:0] BLOCK_ID = 32'h5053_0100;
  localparam logic [APB_DATA_W-1:0] BLOCK_CONFIG = {
    8'(KERNEL_LINES), 8'(KERNEL_SAMPLES), 8'(ARRAY_COLS), 8'(ARRAY_ROWS)
  };

  typedef struct packed {
    pst_job_status_e  status;
    logic [TAG_W-1:0] tag;
  } pst_completion_t;

  typedef struct packed {
    logic push_refused;
    logic job_aborted;
    logic completion_pending;
  } pst_irq_t;

  // APB decode
  logic                                access_take;
  logic                                write_take;
  logic                                read_take;
  logic            [       WORD_W-1:0] access_word;
  logic            [   APB_DATA_W-1:0] write_mask;
  logic            [   APB_DATA_W-1:0] read_value;
  logic            [   APB_DATA_W-1:0] write_value;
  logic                                apb_pready_q;
  logic            [   APB_DATA_W-1:0] apb_prdata_q;
  logic                                apb_pslverr_q;
  logic                                unused_apb;

  // Staging and push
  pst_job_t                            staged_job_q;
  pst_job_t                            staged_job_next;
  logic                                staged_write;
  logic                                staged_valid;
  logic                                staged_valid_q;
  logic                                push_take;
  logic                                job_push;
  logic                                push_refused;

  // Queues
  pst_job_t                            job_head;
  logic            [  JOB_LEVEL_W-1:0] job_level;
  pst_completion_t                     done_entry;
  pst_completion_t                     done_head;
  logic            [ DONE_LEVEL_W-1:0] done_level;
  logic                                done_pop;

  // Sequencer
  logic                                job_start;
  logic                                job_post;
  logic                                units_idle;
  logic                                unit_error;
  logic                                error_first;
  logic                                csr_unit_start_q;
  pst_job_t                            csr_unit_job_q;
  logic                                busy_q;
  logic                                aborting_q;
  logic                                done_seen_q;
  pst_job_status_e                     status_q;
  logic            [              1:0] settle_q;
  logic            [POINT_COUNT_W-1:0] records_q;

  // Interrupt
  pst_irq_t                            irq_status;
  pst_irq_t                            irq_enable_q;
  logic                                clear_aborted;
  logic                                clear_refused;
  logic                                job_aborted_q;
  logic                                push_refused_q;
  logic                                irq_q;

  // APB decode
  // PREADY is low only in reset and the first cycle after it, and an access phase seen in that
  // cycle is decoded then, because its setup phase was lost in reset.
  assign access_take = apb_psel && (!apb_penable || !apb_pready_q);
  assign write_take  = access_take && apb_pwrite;
  assign read_take   = access_take && !apb_pwrite;
  assign access_word = apb_paddr[APB_ADDR_W-1:2];
  assign unused_apb  = ^{apb_pprot, apb_paddr[1:0]};

  for (genvar lane = 0; lane < 4; lane++) begin : g_write_mask
    assign write_mask[8*lane+:8] = {8{apb_pstrb[lane]}};
  end

  // Read mux
  always_comb begin
    read_value = '0;
    unique case (access_word)
      REG_ID:             read_value = BLOCK_ID;
      REG_CONFIG:         read_value = BLOCK_CONFIG;
      REG_REF_BASE_LO:    read_value = staged_job_q.ref_base[31:0];
      REG_REF_BASE_HI:    read_value[7:0] = staged_job_q.ref_base[AXI_ADDR_W-1:32];
      REG_SEARCH_BASE_LO: read_value = staged_job_q.search_base[31:0];
      REG_SEARCH_BASE_HI: read_value[7:0] = staged_job_q.search_base[AXI_ADDR_W-1:32];
      REG_OUT_BASE_LO:    read_value = staged_job_q.out_base[31:0];
      REG_OUT_BASE_HI:    read_value[7:0] = staged_job_q.out_base[AXI_ADDR_W-1:32];
      REG_PITCH:          read_value = staged_job_q.pitch;
      REG_LINES:          read_value[LINES_W-1:0] = staged_job_q.lines;
      REG_SAMPLES:        read_value[SAMPLES_W-1:0] = staged_job_q.samples;
      REG_THRESHOLD:      read_value[NCC_W-1:0] = staged_job_q.threshold;
      REG_TAG:            read_value[TAG_W-1:0] = staged_job_q.tag;
      REG_COMPLETION: begin
        if (done_level != '0) begin
          read_value[31]  = 1'b1;
          read_value[9:0] = done_head;
        end
      end
      REG_LEVELS: begin
        read_value[3:0]  = job_level;
        read_value[11:8] = done_level;
      end
      REG_STATUS: begin
        read_value[0]    = busy_q;
        read_value[1]    = aborting_q;
        read_value[15:8] = csr_unit_job_q.tag;
      end
      REG_RECORDS:        read_value[POINT_COUNT_W-1:0] = records_q;
      REG_IRQ_STATUS:     read_value[2:0] = irq_status;
      REG_IRQ_ENABLE:     read_value[2:0] = irq_enable_q;
      default:            read_value = '0;
    endcase
  end

  assign write_value = (read_value & ~write_mask) | (apb_pwdata & write_mask);

  // Staging registers
  always_comb begin
    staged_job_next = staged_job_q;
    unique case (access_word)
      REG_REF_BASE_LO:    staged_job_next.ref_base[31:0] = write_value;
      REG_REF_BASE_HI:    staged_job_next.ref_base[AXI_ADDR_W-1:32] = write_value[7:0];
      REG_SEARCH_BASE_LO: staged_job_next.search_base[31:0] = write_value;
      REG_SEARCH_BASE_HI: staged_job_next.search_base[AXI_ADDR_W-1:32] = write_value[7:0];
      REG_OUT_BASE_LO:    staged_job_next.out_base[31:0] = write_value;
      REG_OUT_BASE_HI:    staged_job_next.out_base[AXI_ADDR_W-1:32] = write_value[7:0];
      REG_PITCH:          staged_job_next.pitch = write_value;
      REG_LINES:          staged_job_next.lines = write_value[LINES_W-1:0];
      REG_SAMPLES:        staged_job_next.samples = write_value[SAMPLES_W-1:0];
      REG_THRESHOLD:      staged_job_next.threshold = write_value[NCC_W-1:0];
      REG_TAG:            staged_job_next.tag = write_value[TAG_W-1:0];
      default:            staged_job_next = staged_job_q;
    endcase
  end

  assign staged_write = write_take && access_word >= REG_REF_BASE_LO && access_word <= REG_TAG;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_job_q <= '0;
    end else if (staged_write) begin
      staged_job_q <= staged_job_next;
    end
  end

  // Parameter check
  assign staged_valid = staged_job_q.ref_base[7:0] == '0
                     && staged_job_q.search_base[7:0] == '0
                     && staged_job_q.out_base[7:0] == '0
                     && staged_job_q.pitch[7:0] == '0
                     && staged_job_q.pitch >= PITCH_W'({staged_job_q.samples, 1'b0})
                     && staged_job_q.lines != '0
                     && staged_job_q.lines <= LINES_W'(MAX_LINES)
                     && staged_job_q.samples[3:0] == '0
                     && staged_job_q.samples >= SAMPLES_W'(GRID_STEP_X)
                     && staged_job_q.samples <= SAMPLES_W'(MAX_SAMPLES);

  // The check result is registered to keep the compare off the queue write path. APB puts at least
  // one cycle between the take of a staging write and the take of the next push, so it is current.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_valid_q <= 1'b0;
    end else begin
      staged_valid_q <= staged_valid;
    end
  end

  // Push
  assign push_take    = write_take && access_word == REG_PUSH;
  assign job_push     = push_take && staged_valid_q && job_level < JOB_LEVEL_W'(JOB_QUEUE_DEPTH);
  assign push_refused = push_take && !job_push;

  // Job queue
  // The head leaves the queue at the end of the start pulse, so a push in that cycle still sees
  // the job counted.
  pst_csr_queue #(
      .WIDTH($bits(pst_job_t)),
      .DEPTH(JOB_QUEUE_DEPTH)
  ) u_job_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_push     (job_push),
      .queue_push_data(staged_job_q),
      .queue_pop      (csr_unit_start_q),
      .queue_head_data(job_head),
      .queue_level    (job_level)
  );

  // Completion queue
  assign done_entry = '{status: status_q, tag: csr_unit_job_q.tag};
  assign done_pop   = read_take && access_word == REG_COMPLETION && done_level != '0;

  pst_csr_queue #(
      .WIDTH($bits(pst_completion_t)),
      .DEPTH(DONE_QUEUE_DEPTH)
  ) u_done_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_push     (job_post),
      .queue_push_data(done_entry),
      .queue_pop      (done_pop),
      .queue_head_data(done_head),
      .queue_level    (done_level)
  );

  // Start
  assign job_start = !busy_q && job_level != '0 && done_level < DONE_LEVEL_W'(DONE_QUEUE_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_unit_start_q <= 1'b0;
    end else begin
      csr_unit_start_q <= job_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_unit_job_q <= '0;
    end else if (job_start) begin
      csr_unit_job_q <= job_head;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (job_start || job_post) begin
      busy_q <= job_start;
    end
  end

  // Idle sampling holdoff
  // Units leave idle only in the cycle after the start pulse, so the idle inputs are ignored in
  // the start cycle and the one after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (job_start || settle_q != '0) begin
      settle_q <= job_start ? 2'd2 : settle_q - 1'b1;
    end
  end

  // Errors and done
  assign unit_error  = rdma_csr_error || wdma_csr_error;
  assign error_first = busy_q && !aborting_q && unit_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborting_q <= 1'b0;
    end else if (error_first || job_post) begin
      aborting_q <= error_first;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= JOB_DONE;
    end else if (job_start || error_first) begin
      if (job_start) begin
        status_q <= JOB_DONE;
      end else begin
        status_q <= rdma_csr_error ? JOB_READ_ERROR : JOB_WRITE_ERROR;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen_q <= 1'b0;
    end else if (job_start || (busy_q && wdma_csr_done)) begin
      done_seen_q <= !job_start;
    end
  end

  // Post
  // An error in the cycle the job would end holds the post back, so the error decides the status
  // and abort is raised for at least one cycle.
  assign units_idle = rdma_csr_idle && band_csr_idle && wdma_csr_idle
                   && (&corr_csr_idle) && (&norm_csr_idle) && (&peak_csr_idle);
  assign job_post = busy_q && settle_q == '0 && units_idle && !unit_error
                 && (done_seen_q || aborting_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_q <= '0;
    end else begin
      records_q <= wdma_csr_records;
    end
  end

  // Interrupt causes
  assign clear_aborted = write_take && access_word == REG_IRQ_STATUS && apb_pstrb[0] && apb_pwdata[1];
  assign clear_refused = write_take && access_word == REG_IRQ_STATUS && apb_pstrb[0] && apb_pwdata[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_aborted_q <= 1'b0;
    end else if (clear_aborted || (job_post && aborting_q)) begin
      job_aborted_q <= job_post && aborting_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_refused_q <= 1'b0;
    end else if (clear_refused || push_refused) begin
      push_refused_q <= push_refused;
    end
  end

  assign irq_status = '{
          push_refused: push_refused_q,
          job_aborted: job_aborted_q,
          completion_pending: done_level != '0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_take && access_word == REG_IRQ_ENABLE) begin
      irq_enable_q <= write_value[2:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  // APB response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready_q <= 1'b0;
    end else begin
      apb_pready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata_q  <= '0;
      apb_pslverr_q <= 1'b0;
    end else begin
      apb_prdata_q  <= read_take ? read_value : '0;
      apb_pslverr_q <= push_refused;
    end
  end

  // Outputs
  assign apb_prdata     = apb_prdata_q;
  assign apb_pready     = apb_pready_q;
  assign apb_pslverr    = apb_pslverr_q;
  assign csr_unit_job   = csr_unit_job_q;
  assign csr_unit_start = csr_unit_start_q;
  assign csr_unit_abort = aborting_q;
  assign irq            = irq_q;

endmodule
