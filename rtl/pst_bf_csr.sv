// Beamformer registers, job queue and completion queue
//
// Every APB access is decoded in its setup phase and its read data and PSLVERR are registered
// there, so the access phase has no wait states. A push checks the staged job, geometry and tables
// and copies all of them into a queue entry, and the head job moves into the running copy when no
// job runs and a completion entry is free for it. The sequencer's done pulse posts the completion.
// The push check is a two-stage pipeline that runs on the staging registers all the time, so a
// push that follows a staging write back to back waits one cycle for it.
module pst_bf_csr
  import pst_bf_pkg::bf_job_t;
  import pst_bf_pkg::bf_completion_t;
  import pst_bf_pkg::bf_status_e;
#(
    parameter int unsigned ELEMENTS     = pst_bf_pkg::ELEMENTS,
    parameter int unsigned BAND_SAMPLES = pst_bf_pkg::BAND_SAMPLES,
    parameter int unsigned WINDOW_WORDS = pst_bf_pkg::WINDOW_WORDS,
    parameter int unsigned MAX_LINES    = pst_bf_pkg::MAX_LINES,
    parameter int unsigned MAX_SAMPLES  = pst_bf_pkg::MAX_SAMPLES
) (
    input logic clk,
    input logic rst_n,

    // APB4 subordinate
    input  logic                              apb_psel,
    input  logic                              apb_penable,
    input  logic                              apb_pwrite,
    input  logic [pst_bf_pkg::APB_ADDR_W-1:0] apb_paddr,
    input  logic [pst_bf_pkg::APB_DATA_W-1:0] apb_pwdata,
    input  logic [                       3:0] apb_pstrb,
    input  logic [                       2:0] apb_pprot,
    output logic [pst_bf_pkg::APB_DATA_W-1:0] apb_prdata,
    output logic                              apb_pready,
    output logic                              apb_pslverr,

    // Job control
    output bf_job_t                              csr_unit_job,
    output logic                                 csr_unit_start,
    output logic                                 csr_seq_abort,
    input  logic                                 seq_csr_aborting,
    input  logic                                 seq_csr_done,
    input  bf_status_e                           seq_csr_status,
    input  logic       [pst_bf_pkg::COUNT_W-1:0] sum_csr_overflow_count,
    input  logic       [pst_bf_pkg::COUNT_W-1:0] sum_csr_saturated_count,

    output logic irq
);

  import pst_bf_pkg::*;

  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned JOB_LEVEL_W = $clog2(JOB_QUEUE_DEPTH + 1);
  localparam int unsigned DONE_LEVEL_W = $clog2(DONE_QUEUE_DEPTH + 1);
  localparam int unsigned MAX_WINDOW = WINDOW_WORDS * WORD_SAMPLES;
  localparam int unsigned SPAN_W = AXI_ADDR_W + 4;
  localparam logic [SPAN_W-1:0] ADDRESS_END = SPAN_W'(1) << AXI_ADDR_W;

  // Register words
  localparam logic [WORD_W-1:0] REG_ID = 8'h00;
  localparam logic [WORD_W-1:0] REG_CONFIG = 8'h01;
  localparam logic [WORD_W-1:0] REG_CONTROL = 8'h02;
  localparam logic [WORD_W-1:0] REG_STATUS = 8'h03;
  localparam logic [WORD_W-1:0] REG_IRQ_STATUS = 8'h04;
  localparam logic [WORD_W-1:0] REG_IRQ_ENABLE = 8'h05;
  localparam logic [WORD_W-1:0] REG_COMPLETION = 8'h06;
  localparam logic [WORD_W-1:0] REG_COMPLETION_OVERFLOW = 8'h07;
  localparam logic [WORD_W-1:0] REG_COMPLETION_SATURATED = 8'h08;
  localparam logic [WORD_W-1:0] REG_CH_BASE_LO = 8'h10;
  localparam logic [WORD_W-1:0] REG_CH_BASE_HI = 8'h11;
  localparam logic [WORD_W-1:0] REG_CH_PITCH = 8'h12;
  localparam logic [WORD_W-1:0] REG_ANGLE_STRIDE = 8'h13;
  localparam logic [WORD_W-1:0] REG_RECORD_SAMPLES = 8'h14;
  localparam logic [WORD_W-1:0] REG_OUT_BASE_LO = 8'h15;
  localparam logic [WORD_W-1:0] REG_OUT_BASE_HI = 8'h16;
  localparam logic [WORD_W-1:0] REG_OUT_PITCH = 8'h17;
  localparam logic [WORD_W-1:0] REG_LINES = 8'h18;
  localparam logic [WORD_W-1:0] REG_SAMPLES = 8'h19;
  localparam logic [WORD_W-1:0] REG_ANGLES = 8'h1A;
  localparam logic [WORD_W-1:0] REG_WINDOW = 8'h1B;
  localparam logic [WORD_W-1:0] REG_SHIFT = 8'h1C;
  localparam logic [WORD_W-1:0] REG_TAG = 8'h1D;
  localparam logic [WORD_W-1:0] REG_ELEM_PITCH = 8'h20;
  localparam logic [WORD_W-1:0] REG_LINE_PITCH = 8'h21;
  localparam logic [WORD_W-1:0] REG_X0 = 8'h22;
  localparam logic [WORD_W-1:0] REG_Z0 = 8'h23;
  localparam logic [WORD_W-1:0] REG_FNUM = 8'h24;
  localparam logic [3:0] ANGLE_BLOCK = 4'h4;
  localparam logic [2:0] WEIGHT_BLOCK = 3'h4;

  localparam logic [APB_DATA_W-1:0] BLOCK_ID = 32'h5042_0100;
  localparam logic [APB_DATA_W-1:0] BLOCK_CONFIG = {
    8'(WINDOW_WORDS), 10'(BAND_SAMPLES), 4'(GROUP_LINES), 10'(ELEMENTS)
  };

  typedef struct packed {
    logic push_refused;
    logic completion_pending;
  } bf_irq_t;

  // APB decode
  logic                                access_take;
  logic                                write_take;
  logic                                read_take;
  logic           [        WORD_W-1:0] access_word;
  logic                                angle_word;
  logic                                weight_word;
  logic           [ ANGLE_INDEX_W-1:0] angle_index;
  logic           [WEIGHT_INDEX_W-1:0] weight_index;
  logic           [    APB_DATA_W-1:0] read_value;
  logic                                released_q;
  logic                                apb_pready_q;
  logic           [    APB_DATA_W-1:0] apb_prdata_q;
  logic                                apb_pslverr_q;
  logic                                unused_apb;

  // Staging registers
  bf_job_t                             staged_job_q;
  logic           [    APB_DATA_W-1:0] staged_write_value;
  logic           [    APB_DATA_W-1:0] staged_read_value;
  logic                                staged_write;
  logic           [    MAX_ANGLES-1:0] angle_trig_write;
  logic           [    MAX_ANGLES-1:0] angle_time_write;
  logic           [       WEIGHTS-1:0] weight_write;

  // Push check
  logic                                staged_address_valid;
  logic                                staged_frame_valid;
  logic                                staged_geometry_valid;
  logic           [    MAX_ANGLES-1:0] angle_valid;
  logic                                fields_valid_c1;
  logic           [        SPAN_W-1:0] channel_first_c1;
  logic           [        SPAN_W-1:0] channel_angle_span_c1;
  logic           [        SPAN_W-1:0] channel_element_span_c1;
  logic           [        SPAN_W-1:0] frame_first_c1;
  logic           [        SPAN_W-1:0] frame_line_span_c1;
  logic           [        SPAN_W-1:0] channel_end;
  logic           [        SPAN_W-1:0] frame_end;
  logic                                staged_valid_q;
  logic                                check_write;
  logic           [               1:0] check_write_q;
  logic                                check_stale;

  // Push
  logic                                push_take;
  logic                                push_now;
  logic                                push_hold_q;
  logic                                push_decide;
  logic                                job_push;
  logic                                push_refused;
  logic                                abort_take;

  // Queues
  bf_job_t                             job_head;
  logic           [   JOB_LEVEL_W-1:0] job_level;
  bf_completion_t                      done_entry;
  bf_completion_t                      done_head;
  bf_completion_t                      done_shown;
  logic           [  DONE_LEVEL_W-1:0] done_level;
  logic                                done_pop;
  logic                                done_room;

  // Job start and completion
  logic                                job_start;
  logic                                job_waiting;
  logic                                csr_unit_start_q;
  bf_job_t                             csr_unit_job_q;
  logic                                csr_seq_abort_q;
  logic                                busy_q;

  // Interrupt
  bf_irq_t                             irq_status;
  bf_irq_t                             irq_enable_q;
  logic                                clear_refused;
  logic                                push_refused_q;
  logic                                irq_q;

  function automatic logic [APB_DATA_W-1:0] merge_bytes(input logic [APB_DATA_W-1:0] old_value,
                                                        input logic [APB_DATA_W-1:0] new_value,
                                                        input logic [3:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      merged[8*byte_index+:8] = strobe[byte_index] ? new_value[8*byte_index+:8]
                                                   : old_value[8*byte_index+:8];
    end
    return merged;
  endfunction

  // APB decode
  // PREADY is low in reset and in the first cycle after it. An access phase seen in that cycle is
  // decoded then, because its setup phase was lost in reset.
  assign access_take  = apb_psel && (!apb_penable || !released_q);
  assign write_take   = access_take && apb_pwrite;
  assign read_take    = access_take && !apb_pwrite;
  assign access_word  = apb_paddr[APB_ADDR_W-1:2];
  assign angle_word   = access_word[WORD_W-1:4] == ANGLE_BLOCK;
  assign weight_word  = access_word[WORD_W-1:5] == WEIGHT_BLOCK;
  assign angle_index  = access_word[ANGLE_INDEX_W:1];
  assign weight_index = access_word[WEIGHT_INDEX_W-1:0];
  assign unused_apb   = ^{apb_pprot, apb_paddr[1:0]};

  // Staging read mux
  always_comb begin
    staged_read_value = '0;
    unique case (access_word)
      REG_CH_BASE_LO:     staged_read_value = staged_job_q.channel_base[31:0];
      REG_CH_BASE_HI:     staged_read_value[7:0] = staged_job_q.channel_base[AXI_ADDR_W-1:32];
      REG_CH_PITCH:       staged_read_value = staged_job_q.channel_pitch;
      REG_ANGLE_STRIDE:   staged_read_value = staged_job_q.angle_stride;
      REG_RECORD_SAMPLES: staged_read_value[RECORD_W-1:0] = staged_job_q.record_samples;
      REG_OUT_BASE_LO:    staged_read_value = staged_job_q.out_base[31:0];
      REG_OUT_BASE_HI:    staged_read_value[7:0] = staged_job_q.out_base[AXI_ADDR_W-1:32];
      REG_OUT_PITCH:      staged_read_value = staged_job_q.out_pitch;
      REG_LINES:          staged_read_value[LINES_W-1:0] = staged_job_q.lines;
      REG_SAMPLES:        staged_read_value[SAMPLES_W-1:0] = staged_job_q.samples;
      REG_ANGLES:         staged_read_value[ANGLES_W-1:0] = staged_job_q.angles;
      REG_WINDOW:         staged_read_value[WINDOW_W-1:0] = staged_job_q.window;
      REG_SHIFT:          staged_read_value[SHIFT_W-1:0] = staged_job_q.shift;
      REG_TAG:            staged_read_value[TAG_W-1:0] = staged_job_q.tag;
      REG_ELEM_PITCH:     staged_read_value[ELEM_PITCH_W-1:0] = staged_job_q.geometry.elem_pitch;
      REG_LINE_PITCH:     staged_read_value[LINE_PITCH_W-1:0] = staged_job_q.geometry.line_pitch;
      REG_X0:             staged_read_value[X0_W-1:0] = staged_job_q.geometry.x0;
      REG_Z0:             staged_read_value[Z0_W-1:0] = staged_job_q.geometry.z0;
      REG_FNUM:           staged_read_value[FNUM_W-1:0] = staged_job_q.geometry.fnum;
      default: begin
        if (angle_word && !access_word[0]) begin
          staged_read_value = {
            staged_job_q.angle_table[angle_index].cos, staged_job_q.angle_table[angle_index].sin
          };
        end else if (angle_word) begin
          staged_read_value[TIME_W-1:0] = staged_job_q.angle_table[angle_index].time_offset;
        end else if (weight_word) begin
          staged_read_value[WEIGHT_W-1:0] = staged_job_q.weight_table[weight_index];
        end
      end
    endcase
  end

  // Register read mux
  always_comb begin
    read_value = staged_read_value;
    unique case (access_word)
      REG_ID:     read_value = BLOCK_ID;
      REG_CONFIG: read_value = BLOCK_CONFIG;
      REG_STATUS: begin
        read_value        = '0;
        read_value[0]     = busy_q;
        read_value[1]     = seq_csr_aborting;
        read_value[2]     = job_waiting;
        read_value[6:4]   = 3'(job_level);
        read_value[10:8]  = 3'(done_level);
        read_value[23:16] = csr_unit_job_q.tag;
      end
      REG_IRQ_STATUS: begin
        read_value      = '0;
        read_value[1:0] = irq_status;
      end
      REG_IRQ_ENABLE: begin
        read_value      = '0;
        read_value[1:0] = irq_enable_q;
      end
      REG_COMPLETION: begin
        read_value = '0;
        if (done_level != '0) begin
          read_value[31]        = 1'b1;
          read_value[TAG_W-1:0] = done_shown.tag;
          read_value[9:8]       = done_shown.status;
          read_value[10]        = done_shown.overflow;
        end
      end
      REG_COMPLETION_OVERFLOW: begin
        read_value              = '0;
        read_value[COUNT_W-1:0] = done_shown.overflow_count;
      end
      REG_COMPLETION_SATURATED: begin
        read_value              = '0;
        read_value[COUNT_W-1:0] = done_shown.saturated_count;
      end
      default:    ;
    endcase
  end

  // Staging writes
  // The byte merge uses the staged value of the addressed register only, which keeps the status
  // and queue logic off the path from PADDR to the staging flops.
  assign staged_write_value = merge_bytes(staged_read_value, apb_pwdata, apb_pstrb);
  assign staged_write = write_take && !apb_paddr[APB_ADDR_W-1] && !angle_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_job_q.channel_base   <= '0;
      staged_job_q.channel_pitch  <= '0;
      staged_job_q.angle_stride   <= '0;
      staged_job_q.record_samples <= '0;
      staged_job_q.out_base       <= '0;
      staged_job_q.out_pitch      <= '0;
      staged_job_q.lines          <= '0;
      staged_job_q.samples        <= '0;
      staged_job_q.angles         <= '0;
      staged_job_q.window         <= '0;
      staged_job_q.shift          <= '0;
      staged_job_q.tag            <= '0;
      staged_job_q.geometry       <= '0;
    end else if (staged_write) begin
      unique case (access_word)
        REG_CH_BASE_LO: staged_job_q.channel_base[31:0] <= staged_write_value;
        REG_CH_BASE_HI: staged_job_q.channel_base[AXI_ADDR_W-1:32] <= staged_write_value[7:0];
        REG_CH_PITCH: staged_job_q.channel_pitch <= staged_write_value;
        REG_ANGLE_STRIDE: staged_job_q.angle_stride <= staged_write_value;
        REG_RECORD_SAMPLES: staged_job_q.record_samples <= staged_write_value[RECORD_W-1:0];
        REG_OUT_BASE_LO: staged_job_q.out_base[31:0] <= staged_write_value;
        REG_OUT_BASE_HI: staged_job_q.out_base[AXI_ADDR_W-1:32] <= staged_write_value[7:0];
        REG_OUT_PITCH: staged_job_q.out_pitch <= staged_write_value;
        REG_LINES: staged_job_q.lines <= staged_write_value[LINES_W-1:0];
        REG_SAMPLES: staged_job_q.samples <= staged_write_value[SAMPLES_W-1:0];
        REG_ANGLES: staged_job_q.angles <= staged_write_value[ANGLES_W-1:0];
        REG_WINDOW: staged_job_q.window <= staged_write_value[WINDOW_W-1:0];
        REG_SHIFT: staged_job_q.shift <= staged_write_value[SHIFT_W-1:0];
        REG_TAG: staged_job_q.tag <= staged_write_value[TAG_W-1:0];
        REG_ELEM_PITCH: staged_job_q.geometry.elem_pitch <= staged_write_value[ELEM_PITCH_W-1:0];
        REG_LINE_PITCH: staged_job_q.geometry.line_pitch <= staged_write_value[LINE_PITCH_W-1:0];
        REG_X0: staged_job_q.geometry.x0 <= staged_write_value[X0_W-1:0];
        REG_Z0: staged_job_q.geometry.z0 <= staged_write_value[Z0_W-1:0];
        REG_FNUM: staged_job_q.geometry.fnum <= staged_write_value[FNUM_W-1:0];
        default: ;
      endcase
    end
  end

  // Angle table
  for (genvar angle = 0; angle < MAX_ANGLES; angle++) begin : g_angle
    assign angle_trig_write[angle] = write_take && angle_word
                                  && angle_index == ANGLE_INDEX_W'(angle) && !access_word[0];
    assign angle_time_write[angle] = write_take && angle_word
                                  && angle_index == ANGLE_INDEX_W'(angle) && access_word[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        staged_job_q.angle_table[angle].sin <= '0;
        staged_job_q.angle_table[angle].cos <= '0;
      end else if (angle_trig_write[angle]) begin
        staged_job_q.angle_table[angle].sin <= staged_write_value[TRIG_W-1:0];
        staged_job_q.angle_table[angle].cos <= staged_write_value[2*TRIG_W-1:TRIG_W];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        staged_job_q.angle_table[angle].time_offset <= '0;
      end else if (angle_time_write[angle]) begin
        staged_job_q.angle_table[angle].time_offset <= staged_write_value[TIME_W-1:0];
      end
    end
  end

  // Weight table
  for (genvar weight = 0; weight < WEIGHTS; weight++) begin : g_weight
    assign weight_write[weight] = write_take && weight_word
                               && weight_index == WEIGHT_INDEX_W'(weight);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        staged_job_q.weight_table[weight] <= '0;
      end else if (weight_write[weight]) begin
        staged_job_q.weight_table[weight] <= staged_write_value[WEIGHT_W-1:0];
      end
    end
  end

  // Push check
  assign staged_address_valid = staged_job_q.channel_base[4:0] == '0
                             && staged_job_q.channel_pitch[4:0] == '0
                             && staged_job_q.angle_stride[4:0] == '0
                             && staged_job_q.out_base[7:0] == '0
                             && staged_job_q.out_pitch[7:0] == '0
                             && staged_job_q.out_pitch >= 32'({staged_job_q.samples, 1'b0});

  assign staged_frame_valid = staged_job_q.record_samples >= RECORD_W'(WORD_SAMPLES)
                           && 32'(staged_job_q.record_samples) <= MAX_RECORD_SAMPLES
                           && staged_job_q.record_samples[3:0] == '0
                           && staged_job_q.lines != '0
                           && 32'(staged_job_q.lines) <= MAX_LINES
                           && staged_job_q.samples >= SAMPLES_W'(WORD_SAMPLES)
                           && 32'(staged_job_q.samples) <= MAX_SAMPLES
                           && staged_job_q.samples[3:0] == '0
                           && staged_job_q.angles != '0
                           && 32'(staged_job_q.angles) <= MAX_ANGLES
                           && staged_job_q.window >= WINDOW_W'(2 * WORD_SAMPLES)
                           && 32'(staged_job_q.window) <= MAX_WINDOW
                           && staged_job_q.window[3:0] == '0
                           && 32'(staged_job_q.shift) <= MAX_SHIFT;

  assign staged_geometry_valid = staged_job_q.geometry.elem_pitch != '0
                              && staged_job_q.geometry.line_pitch != '0
                              && 32'(staged_job_q.geometry.line_pitch) <= MAX_LINE_PITCH
                              && 32'(staged_job_q.geometry.z0) >= MIN_Z0
                              && 32'(staged_job_q.geometry.fnum) >= MIN_FNUM;

  for (genvar angle = 0; angle < MAX_ANGLES; angle++) begin : g_angle_check
    assign angle_valid[angle] = 32'(angle) >= 32'(staged_job_q.angles)
        || (staged_job_q.angle_table[angle].sin <= $signed(
        TRIG_W'(MAX_SIN)
    ) && staged_job_q.angle_table[angle].sin >= -$signed(
        TRIG_W'(MAX_SIN)
    ) && staged_job_q.angle_table[angle].cos >= $signed(
        TRIG_W'(MIN_COS)
    ));
  end

  // Address ranges, first stage
  // The products take a stage of their own and the sums and compares the next one. Both run on
  // the staging registers in every cycle, so a push sees them current three cycles after the
  // last write that changed them. N and L of zero wrap here, which is harmless because the field
  // checks refuse them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_valid_c1         <= 1'b0;
      channel_first_c1        <= '0;
      channel_angle_span_c1   <= '0;
      channel_element_span_c1 <= '0;
      frame_first_c1          <= '0;
      frame_line_span_c1      <= '0;
    end else begin
      fields_valid_c1 <= staged_address_valid && staged_frame_valid && staged_geometry_valid
                      && (&angle_valid);
      channel_first_c1 <= SPAN_W'(staged_job_q.channel_base)
                       + SPAN_W'({staged_job_q.record_samples, 1'b0});
      channel_angle_span_c1 <= SPAN_W'(ANGLES_W'(staged_job_q.angles - 1'b1))
                            * SPAN_W'(staged_job_q.angle_stride);
      channel_element_span_c1 <= SPAN_W'(ELEMENTS - 1) * SPAN_W'(staged_job_q.channel_pitch);
      frame_first_c1 <= SPAN_W'(staged_job_q.out_base) + SPAN_W'({staged_job_q.samples, 1'b0});
      frame_line_span_c1 <= SPAN_W'(LINES_W'(staged_job_q.lines - 1'b1))
                         * SPAN_W'(staged_job_q.out_pitch);
    end
  end

  // Address ranges, second stage
  assign channel_end = channel_first_c1 + channel_angle_span_c1 + channel_element_span_c1;
  assign frame_end   = frame_first_c1 + frame_line_span_c1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_valid_q <= 1'b0;
    end else begin
      staged_valid_q <= fields_valid_c1 && channel_end <= ADDRESS_END && frame_end <= ADDRESS_END;
    end
  end

  // Check age
  // Every write at word 0x10 and above may change the check. A push set up two cycles after such
  // a write sees the check one stage short, so its access phase is held one cycle and the push
  // decided then.
  assign check_write = write_take && access_word[WORD_W-1:4] != '0;
  assign check_stale = |check_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_write_q <= '0;
    end else begin
      check_write_q <= {check_write_q[0], check_write};
    end
  end

  // Push and abort
  assign push_take    = write_take && access_word == REG_CONTROL && apb_pwdata[0];
  assign push_now     = push_take && !check_stale;
  assign push_decide  = push_now || push_hold_q;
  assign abort_take   = write_take && access_word == REG_CONTROL && apb_pwdata[1];
  assign job_push     = push_decide && staged_valid_q
                     && job_level < JOB_LEVEL_W'(JOB_QUEUE_DEPTH);
  assign push_refused = push_decide && !job_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_hold_q <= 1'b0;
    end else begin
      push_hold_q <= push_take && check_stale;
    end
  end

  // Job queue
  pst_bf_csr_queue #(
      .WIDTH($bits(bf_job_t)),
      .DEPTH(JOB_QUEUE_DEPTH)
  ) u_job_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_push     (job_push),
      .queue_push_data(staged_job_q),
      .queue_pop      (job_start),
      .queue_head_data(job_head),
      .queue_level    (job_level)
  );

  // Completion queue
  always_comb begin
    done_entry                 = '0;
    done_entry.tag             = csr_unit_job_q.tag;
    done_entry.status          = seq_csr_status;
    done_entry.overflow        = sum_csr_overflow_count != '0;
    done_entry.overflow_count  = sum_csr_overflow_count;
    done_entry.saturated_count = sum_csr_saturated_count;
  end

  assign done_pop   = read_take && access_word == REG_COMPLETION && done_level != '0;
  assign done_shown = (done_level != '0) ? done_head : '0;

  pst_bf_csr_queue #(
      .WIDTH($bits(bf_completion_t)),
      .DEPTH(DONE_QUEUE_DEPTH)
  ) u_done_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_push     (seq_csr_done),
      .queue_push_data(done_entry),
      .queue_pop      (done_pop),
      .queue_head_data(done_head),
      .queue_level    (done_level)
  );

  // Start
  // The done pulse frees the sequencer, so the next job can start in the cycle after the post. A
  // completion posted in that cycle counts against the room, and a pop in it does not.
  assign done_room = seq_csr_done ? done_level < DONE_LEVEL_W'(DONE_QUEUE_DEPTH - 1)
                                  : done_level < DONE_LEVEL_W'(DONE_QUEUE_DEPTH);
  assign job_start = (!busy_q || seq_csr_done) && job_level != '0 && done_room;
  assign job_waiting = !busy_q && job_level != '0 && done_level == DONE_LEVEL_W'(DONE_QUEUE_DEPTH);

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
    end else if (job_start || seq_csr_done) begin
      busy_q <= job_start;
    end
  end

  // Abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_seq_abort_q <= 1'b0;
    end else begin
      csr_seq_abort_q <= abort_take && busy_q && !seq_csr_done;
    end
  end

  // Interrupt causes
  assign clear_refused = write_take && access_word == REG_IRQ_STATUS && apb_pstrb[0]
                      && apb_pwdata[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_refused_q <= 1'b0;
    end else if (clear_refused || push_refused) begin
      push_refused_q <= push_refused;
    end
  end

  assign irq_status = '{push_refused: push_refused_q, completion_pending: done_level != '0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_take && access_word == REG_IRQ_ENABLE && apb_pstrb[0]) begin
      irq_enable_q <= apb_pwdata[1:0];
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
      released_q   <= 1'b0;
      apb_pready_q <= 1'b0;
    end else begin
      released_q   <= 1'b1;
      apb_pready_q <= !(push_take && check_stale);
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
  assign csr_seq_abort  = csr_seq_abort_q;
  assign irq            = irq_q;

endmodule
