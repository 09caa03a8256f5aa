// Pomfret-STE beamformer parameters, job and unit interface types
package pst_bf_pkg;

  // Array, groups and buffers (pst_bf_top may override the sizes for a reduced build)
  localparam int unsigned ELEMENTS = 128;
  localparam int unsigned GROUP_LINES = 4;
  localparam int unsigned BAND_SAMPLES = 256;
  localparam int unsigned WORD_SAMPLES = 16;
  localparam int unsigned WINDOW_WORDS = 32;
  localparam int unsigned LANES_PER_RAM = 8;
  localparam int unsigned LANE_WORDS = 3;
  localparam int unsigned SEGMENT_SAMPLES = 16;
  localparam int unsigned BAND_SEGMENTS = BAND_SAMPLES / SEGMENT_SAMPLES;

  // Frame and job limits
  localparam int unsigned MAX_LINES = 192;
  localparam int unsigned MAX_SAMPLES = 2048;
  localparam int unsigned MAX_ANGLES = 8;
  localparam int unsigned MAX_RECORD_SAMPLES = 32768;
  localparam int unsigned MAX_SHIFT = 23;
  localparam int unsigned WEIGHTS = 32;
  localparam int unsigned JOB_QUEUE_DEPTH = 4;
  localparam int unsigned DONE_QUEUE_DEPTH = 4;

  // Register limits, in the registers' own units
  localparam int unsigned MIN_Z0 = 1024;
  localparam int unsigned MIN_FNUM = 32;
  localparam int unsigned MAX_LINE_PITCH = 224;
  localparam int unsigned MAX_SIN = 11207;
  localparam int unsigned MIN_COS = 30792;

  // Buses
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_MAX_BURST_BEATS = 16;
  localparam int unsigned AXI_READ_OUTSTANDING = 16;
  localparam int unsigned APB_ADDR_W = 10;
  localparam int unsigned APB_DATA_W = 32;

  // Register field widths
  localparam int unsigned ELEM_PITCH_W = 10;
  localparam int unsigned LINE_PITCH_W = 8;
  localparam int unsigned X0_W = 18;
  localparam int unsigned Z0_W = 17;
  localparam int unsigned FNUM_W = 8;
  localparam int unsigned TRIG_W = 16;
  localparam int unsigned TIME_W = 22;
  localparam int unsigned LINES_W = 8;
  localparam int unsigned SAMPLES_W = 12;
  localparam int unsigned ANGLES_W = 4;
  localparam int unsigned ANGLE_INDEX_W = 3;
  localparam int unsigned WINDOW_W = 10;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned RECORD_W = 16;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned COUNT_W = 24;
  localparam int unsigned WEIGHT_INDEX_W = 5;

  // Datapath widths
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned WEIGHT_W = 12;
  localparam int unsigned PRODUCT_W = SAMPLE_W + WEIGHT_W;
  localparam int unsigned PIXEL_SUM_W = 31;
  localparam int unsigned COMPOUND_W = 34;
  localparam int unsigned OUT_W = 12;
  localparam int unsigned TX_ACC_W = 40;
  localparam int unsigned TX_ACC_FRAC = 15;
  localparam int unsigned DELAY_W = 25;
  localparam int unsigned RX_W = 19;
  localparam int unsigned RADICAND_W = 39;
  localparam int unsigned RESIDUAL_W = 22;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned T_STEP_W = 27;
  localparam int unsigned APERTURE_W = 27;
  localparam int unsigned RECIP_W = 17;
  localparam int unsigned RECIP_SHIFT = 26;
  localparam int unsigned INDEX_W = 18;
  localparam int unsigned WORD_INDEX_W = 5;
  localparam int unsigned DEPTH_W = 8;
  localparam int unsigned GROUP_W = 6;
  localparam int unsigned BAND_W = 3;
  localparam int unsigned SAMPLE_BITS = 16;
  localparam int unsigned CHBUF_WORD_W = WORD_SAMPLES * SAMPLE_BITS;

  // Fixed unit latencies, in cycles
  localparam int unsigned LANE_LATENCY = 12;
  localparam int unsigned CHBUF_READ_LATENCY = 3;
  // Earliest start of an angle's first group after the previous angle's first group
  localparam int unsigned ANGLE_MIN_CYCLES = 32;

  // Array distribution
  // A group's register stage drives the lanes of two channel buffer RAMs, and its ready reduction
  // returns one bit per group to the sequencer.
  localparam int unsigned DIST_GROUP_LANES = 2 * LANES_PER_RAM;
  localparam int unsigned DIST_LATENCY = 1;
  localparam int unsigned READY_LATENCY = 1;
  // Products reach the sum unit this many cycles after the sequencer's token
  localparam int unsigned ARRAY_LATENCY = DIST_LATENCY + LANE_LATENCY;

  // Job status codes
  typedef enum logic [1:0] {
    STATUS_DONE        = 2'd0,
    STATUS_READ_ERROR  = 2'd1,
    STATUS_WRITE_ERROR = 2'd2,
    STATUS_ABORTED     = 2'd3
  } bf_status_e;

  // Geometry registers, copied into a job at its push
  typedef struct packed {
    logic [ELEM_PITCH_W-1:0]  elem_pitch;
    logic [LINE_PITCH_W-1:0]  line_pitch;
    logic signed [X0_W-1:0]   x0;
    logic [Z0_W-1:0]          z0;
    logic [FNUM_W-1:0]        fnum;
  } bf_geometry_t;

  typedef struct packed {
    logic signed [TRIG_W-1:0] sin;
    logic signed [TRIG_W-1:0] cos;
    logic signed [TIME_W-1:0] time_offset;
  } bf_angle_t;

  // One job: parameters, geometry and both tables as checked at the push
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]             channel_base;
    logic [31:0]                       channel_pitch;
    logic [31:0]                       angle_stride;
    logic [RECORD_W-1:0]               record_samples;
    logic [AXI_ADDR_W-1:0]             out_base;
    logic [31:0]                       out_pitch;
    logic [LINES_W-1:0]                lines;
    logic [SAMPLES_W-1:0]              samples;
    logic [ANGLES_W-1:0]               angles;
    logic [WINDOW_W-1:0]               window;
    logic [SHIFT_W-1:0]                shift;
    logic [TAG_W-1:0]                  tag;
    bf_geometry_t                      geometry;
    bf_angle_t [MAX_ANGLES-1:0]        angle_table;
    logic [WEIGHTS-1:0][WEIGHT_W-1:0]  weight_table;
  } bf_job_t;

  // Completion entry
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    bf_status_e         status;
    logic               overflow;
    logic [COUNT_W-1:0] overflow_count;
    logic [COUNT_W-1:0] saturated_count;
  } bf_completion_t;

  // Window load of one band and angle into one channel buffer half
  typedef struct packed {
    logic                      half;
    logic [ANGLE_INDEX_W-1:0]  angle;
    logic signed [INDEX_W-1:0] window_start;
  } bf_load_t;

  // Group command to the seed unit
  typedef struct packed {
    logic [BAND_W-1:0]         band;
    logic [ANGLE_INDEX_W-1:0]  angle;
    logic [LINES_W-1:0]        first_line;
    logic [GROUP_LINES-1:0]    line_mask;
  } bf_group_t;

  // Per line seed of one element, at the group's first depth k0
  typedef struct packed {
    logic [RX_W-1:0]       rx;
    logic [RESIDUAL_W-1:0] residual;
    logic [STEP_W-1:0]     step;
    logic [APERTURE_W-1:0] aperture;
  } bf_seed_t;

  // Group setup from the seed unit to the sequencer
  typedef struct packed {
    logic signed [GROUP_LINES-1:0][TX_ACC_W-1:0] tx_acc;
    logic signed [TX_ACC_W-1:0]                  tx_step;
    logic [BAND_SEGMENTS-1:0][RECIP_W-1:0]       recip;
  } bf_setup_t;

  // Next group as the lanes see it before it starts
  typedef struct packed {
    logic                                       half;
    logic signed [INDEX_W-1:0]                  window_start;
    logic [GROUP_LINES-1:0]                     line_mask;
    logic signed [GROUP_LINES-1:0][DELAY_W-1:0] tx_first;
    logic [RECIP_W-1:0]                         recip_first;
  } bf_lane_group_t;

  // One depth of the running group, broadcast to every lane
  typedef struct packed {
    logic                                       valid;
    logic                                       first;
    logic                                       last;
    logic signed [GROUP_LINES-1:0][DELAY_W-1:0] tx;
    logic [T_STEP_W-1:0]                        t_step;
    logic                                       segment_first;
    logic [RECIP_W-1:0]                         recip_next;
  } bf_token_t;

  // The same depth as the sum unit sees it, before the lane latency
  typedef struct packed {
    logic                   valid;
    logic [GROUP_LINES-1:0] line_mask;
    logic [DEPTH_W-1:0]     depth;
    logic [GROUP_W-1:0]     group;
    logic [LINES_W-1:0]     first_line;
    logic [BAND_W-1:0]      band;
    logic                   acc_read;
    logic                   acc_write;
    logic                   acc_output;
    logic                   group_last;
  } bf_sum_token_t;

  // Output pixels of one depth of a group
  typedef struct packed {
    logic                                        valid;
    logic [GROUP_LINES-1:0]                      line_mask;
    logic [DEPTH_W-1:0]                          depth;
    logic [LINES_W-1:0]                          first_line;
    logic [BAND_W-1:0]                           band;
    logic                                        group_last;
    logic signed [GROUP_LINES-1:0][OUT_W-1:0]    sample;
  } bf_out_t;

  // Channel buffer fill word
  typedef struct packed {
    logic                    half;
    logic [3:0]              ram;
    logic [7:0]              addr;
    logic [CHBUF_WORD_W-1:0] data;
  } bf_fill_t;

endpackage
