// Window loads of the running job and the two channel buffer halves they fill
module pst_bf_seq_load
  import pst_bf_pkg::*;
#(
    parameter int unsigned BAND_SAMPLES = pst_bf_pkg::BAND_SAMPLES,
    parameter int unsigned BANDS_W      = 4,
    parameter int unsigned TOP_DEPTH_W  = 19,
    parameter int unsigned X_LAST_W     = 20
) (
    input logic clk,
    input logic rst_n,
    input logic load_clear,
    input logic load_begin,
    input logic load_halt,

    // Job
    input bf_angle_t   [   MAX_ANGLES-1:0] load_angle_table,
    input logic signed [         X0_W-1:0] load_x_first,
    input logic signed [     X_LAST_W-1:0] load_x_last,
    input logic        [  TOP_DEPTH_W-1:0] load_top_first,
    input logic        [ANGLE_INDEX_W-1:0] load_last_angle,
    input logic        [      BANDS_W-1:0] load_last_band,

    // Release after the last group of a band and angle
    input logic load_release,
    input logic load_release_half,

    // RDMA
    output logic     load_valid,
    input  logic     load_ready,
    output bf_load_t load_request,
    input  logic     load_done,

    // Halves
    output logic        [1:0]              half_loaded,
    output logic signed [1:0][INDEX_W-1:0] half_window
);

  localparam int unsigned HALF_RELEASE = 16 + DIST_LATENCY;
  localparam int unsigned RELEASE_W = $clog2(HALF_RELEASE);
  localparam logic [TOP_DEPTH_W-1:0] BAND_DEPTH_STEP = TOP_DEPTH_W'(32 * BAND_SAMPLES);

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_PREPARE,
    LOAD_START,
    LOAD_COMPUTE,
    LOAD_WAIT,
    LOAD_ISSUE
  } load_state_e;

  load_state_e                                    load_state_q;
  logic        [      BANDS_W-1:0]                load_band_q;
  logic        [ANGLE_INDEX_W-1:0]                load_angle_q;
  logic                                           load_half_q;
  logic        [  TOP_DEPTH_W-1:0]                load_top_q;
  logic                                           load_last;
  logic                                           load_issue;
  logic                                           load_take;
  logic                                           window_start;
  logic                                           window_done;
  logic signed [      INDEX_W-1:0]                window_index;
  logic signed [      INDEX_W-1:0]                window_index_q;
  logic                                           load_valid_q;
  bf_load_t                                       load_request_q;
  logic        [              1:0]                half_free_q;
  logic        [              1:0]                half_loaded_q;
  logic        [              1:0]                half_releasing_q;
  logic        [              1:0][RELEASE_W-1:0] half_release_count_q;
  logic signed [              1:0][  INDEX_W-1:0] half_window_q;
  logic                                           done_half_q;

  // Window start pipeline
  pst_bf_seq_window #(
      .TOP_DEPTH_W(TOP_DEPTH_W),
      .X_LAST_W   (X_LAST_W)
  ) u_window (
      .clk               (clk),
      .rst_n             (rst_n),
      .window_clear      (load_clear),
      .window_start      (window_start),
      .window_time_offset(load_angle_table[load_angle_q].time_offset),
      .window_cos        (load_angle_table[load_angle_q].cos),
      .window_sin        (load_angle_table[load_angle_q].sin),
      .window_x_first    (load_x_first),
      .window_x_last     (load_x_last),
      .window_depth      (load_top_q),
      .window_done       (window_done),
      .window_index      (window_index)
  );

  // Window loads
  assign window_start = load_state_q == LOAD_START;
  assign load_last = load_band_q == load_last_band && load_angle_q == load_last_angle;
  assign load_issue = load_state_q == LOAD_WAIT && half_free_q[load_half_q] && !load_halt;
  assign load_take = load_valid_q && load_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state_q <= LOAD_IDLE;
    end else if (load_clear) begin
      load_state_q <= LOAD_PREPARE;
    end else if (load_halt) begin
      load_state_q <= LOAD_IDLE;
    end else begin
      unique case (load_state_q)
        LOAD_PREPARE: if (load_begin) load_state_q <= LOAD_START;
        LOAD_START:   load_state_q <= LOAD_COMPUTE;
        LOAD_COMPUTE: if (window_done) load_state_q <= LOAD_WAIT;
        LOAD_WAIT:    if (load_issue) load_state_q <= LOAD_ISSUE;
        LOAD_ISSUE: begin
          if (load_take) begin
            load_state_q <= load_last ? LOAD_IDLE : LOAD_START;
          end
        end
        default:      load_state_q <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (load_clear) begin
      load_band_q  <= '0;
      load_angle_q <= '0;
      load_half_q  <= 1'b0;
      load_top_q   <= load_top_first;
    end else if (load_take) begin
      load_half_q <= !load_half_q;
      if (load_angle_q == load_last_angle) begin
        load_angle_q <= '0;
        load_band_q  <= load_band_q + 1'b1;
        load_top_q   <= load_top_q + BAND_DEPTH_STEP;
      end else begin
        load_angle_q <= load_angle_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (window_done) begin
      window_index_q <= window_index;
    end
  end

  // A load waiting for RDMA is withdrawn at an abort, because the read side takes no new load then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
    end else if (load_clear || load_take || load_halt) begin
      load_valid_q <= 1'b0;
    end else if (load_issue) begin
      load_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_issue) begin
      load_request_q.half         <= load_half_q;
      load_request_q.angle        <= load_angle_q;
      load_request_q.window_start <= window_index_q;
    end
  end

  // Channel buffer halves
  // A half is released HALF_RELEASE cycles after the last token of its last group. A lane drops
  // its last prefetch of the group when that token leaves its stage 9, so with the distribution
  // stage and the read latency the last read is back well before the fill can start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_half_q <= 1'b0;
    end else if (load_clear || load_done) begin
      done_half_q <= !load_clear && !done_half_q;
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    logic half_issue;
    logic half_done;
    logic half_release;
    logic half_freed;

    assign half_issue   = load_issue && load_half_q == 1'(half);
    assign half_done    = load_done && done_half_q == 1'(half);
    assign half_release = load_release && load_release_half == 1'(half);
    assign half_freed   = half_releasing_q[half] && half_release_count_q[half] == RELEASE_W'(1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_free_q[half] <= 1'b0;
      end else if (load_clear || half_issue || half_freed) begin
        half_free_q[half] <= !half_issue;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_loaded_q[half] <= 1'b0;
      end else if (load_clear || half_done || half_release) begin
        half_loaded_q[half] <= !load_clear && half_done;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_releasing_q[half] <= 1'b0;
      end else if (load_clear || half_release || half_freed) begin
        half_releasing_q[half] <= !load_clear && half_release;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half_release_count_q[half] <= '0;
      end else if (half_release) begin
        half_release_count_q[half] <= RELEASE_W'(HALF_RELEASE - 1);
      end else if (half_releasing_q[half]) begin
        half_release_count_q[half] <= half_release_count_q[half] - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (half_issue) begin
        half_window_q[half] <= window_index_q;
      end
    end
  end

  assign load_valid   = load_valid_q;
  assign load_request = load_request_q;
  assign half_loaded  = half_loaded_q;
  assign half_window  = half_window_q;

endmodule
