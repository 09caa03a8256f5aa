// Pomfret-STE shared parameters, types and geometry functions
package pst_pkg;

  // Correlator array and kernel
  localparam int unsigned ARRAY_ROWS = 7;
  localparam int unsigned ARRAY_COLS = 31;
  localparam int unsigned KERNEL_SAMPLES = 24;
  localparam int unsigned KERNEL_LINES = 5;
  localparam int unsigned NORM_LANES = 4;
  localparam int unsigned WINDOW_SIZE = 120;

  // Band buffer
  localparam int unsigned SEARCH_RAMS = 13;
  localparam int unsigned REF_RAMS = 7;
  localparam int unsigned LINE_WORDS = 256;
  localparam int unsigned LINE_ADDR_W = 8;

  // Frame and grid limits
  localparam int unsigned MAX_LINES = 192;
  localparam int unsigned MAX_SAMPLES = 2048;
  localparam int unsigned GRID_STEP_X = 16;
  localparam int unsigned GRID_STEP_Y = 2;
  localparam int unsigned MAX_GRID_X = MAX_SAMPLES / GRID_STEP_X;
  localparam int unsigned MAX_GRID_Y = (MAX_LINES + GRID_STEP_Y - 1) / GRID_STEP_Y;
  localparam int unsigned MAX_POINTS = MAX_GRID_X * MAX_GRID_Y;
  localparam int unsigned JOB_QUEUE_DEPTH = 8;
  localparam int unsigned DONE_QUEUE_DEPTH = 8;

  // Buses
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_MAX_BURST_BEATS = 16;
  localparam int unsigned AXI_READ_OUTSTANDING = 8;
  localparam int unsigned APB_ADDR_W = 8;
  localparam int unsigned APB_DATA_W = 32;

  // Field widths
  localparam int unsigned WORD_SAMPLES = AXI_DATA_W / 16;
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned LINES_W = 8;
  localparam int unsigned SAMPLES_W = 12;
  localparam int unsigned PITCH_W = 32;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned POINT_W = $clog2(MAX_POINTS);
  localparam int unsigned POINT_COUNT_W = $clog2(MAX_POINTS + 1);
  localparam int unsigned GRID_X_W = $clog2(MAX_GRID_X);
  localparam int unsigned GRID_Y_W = $clog2(MAX_GRID_Y);
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned SKS_W = 30;
  localparam int unsigned SUM_W = 19;
  localparam int unsigned SQUARE_SUM_W = 29;
  localparam int unsigned NUM_W = 38;
  localparam int unsigned ENERGY_W = 36;
  localparam int unsigned LANE_W = 22;
  localparam int unsigned LANE_FRAC = 20;
  localparam int unsigned NCC_W = 16;
  localparam int unsigned DISP_W = 16;
  localparam int unsigned DISP_FRAC = 10;
  localparam int unsigned RECORD_W = 64;

  // Inverse square root table
  localparam int unsigned RSQRT_INDEX_W = 11;
  localparam int unsigned RSQRT_ENTRIES = 1536;
  localparam int unsigned RSQRT_W = 17;

  // Geometry of a point, in samples relative to x and lines relative to y
  function automatic int row_offset(input int unsigned rows);
    return rows / 2;
  endfunction

  function automatic int col_offset(input int unsigned cols);
    return cols / 2;
  endfunction

  function automatic int segment_samples(input int unsigned kernel_samples, input int unsigned cols);
    return kernel_samples + cols - 1;
  endfunction

  function automatic int segment_lead(input int unsigned kernel_samples, input int unsigned cols);
    return WORD_SAMPLES * ((kernel_samples / 2 + cols / 2 + WORD_SAMPLES - 1) / WORD_SAMPLES);
  endfunction

  function automatic int segment_skip(input int unsigned kernel_samples, input int unsigned cols);
    return segment_lead(kernel_samples, cols) - (kernel_samples / 2 + cols / 2);
  endfunction

  function automatic int segment_words(input int unsigned kernel_samples, input int unsigned cols);
    return (segment_skip(kernel_samples, cols) + segment_samples(kernel_samples, cols)
            + WORD_SAMPLES - 1) / WORD_SAMPLES;
  endfunction

  function automatic int kernel_lead(input int unsigned kernel_samples);
    return WORD_SAMPLES * ((kernel_samples / 2 + WORD_SAMPLES - 1) / WORD_SAMPLES);
  endfunction

  function automatic int kernel_skip(input int unsigned kernel_samples);
    return kernel_lead(kernel_samples) - kernel_samples / 2;
  endfunction

  function automatic int kernel_words(input int unsigned kernel_samples);
    return (kernel_skip(kernel_samples) + kernel_samples + WORD_SAMPLES - 1) / WORD_SAMPLES;
  endfunction

  // Load latency from a RAM read slot to the array's load register
  localparam int unsigned LOAD_LATENCY = 4;

  function automatic int beat_cycles(input int unsigned kernel_samples, input int unsigned cols);
    int unsigned slots;
    slots = 2 * segment_words(kernel_samples, cols) + LOAD_LATENCY;
    return (slots > kernel_samples) ? slots : kernel_samples;
  endfunction

  localparam int unsigned SEGMENT_SAMPLES = segment_samples(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned SEGMENT_WORDS = segment_words(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned SEGMENT_SKIP = segment_skip(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned KERNEL_WORDS = kernel_words(KERNEL_SAMPLES);
  localparam int unsigned KERNEL_SKIP = kernel_skip(KERNEL_SAMPLES);
  localparam int unsigned BEAT_CYCLES = beat_cycles(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned CANDIDATES = ARRAY_ROWS * ARRAY_COLS;
  localparam int unsigned DRAIN_CYCLES = (CANDIDATES + NORM_LANES - 1) / NORM_LANES;

  // Cycles from a drain beat entering a norm lane to its candidate beat leaving it
  localparam int unsigned NORM_LATENCY = 26;

  // Streams of the read port
  typedef enum logic {
    STREAM_REF    = 1'b0,
    STREAM_SEARCH = 1'b1
  } pst_stream_e;

  // Completion status
  typedef enum logic [1:0] {
    JOB_DONE        = 2'd0,
    JOB_READ_ERROR  = 2'd1,
    JOB_WRITE_ERROR = 2'd2
  } pst_job_status_e;

  // Active job parameters
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]    ref_base;
    logic [AXI_ADDR_W-1:0]    search_base;
    logic [AXI_ADDR_W-1:0]    out_base;
    logic [PITCH_W-1:0]       pitch;
    logic [LINES_W-1:0]       lines;
    logic [SAMPLES_W-1:0]     samples;
    logic signed [NCC_W-1:0]  threshold;
    logic [TAG_W-1:0]         tag;
  } pst_job_t;

  // Point descriptor, carried from dispatch to the record
  typedef struct packed {
    logic [POINT_W-1:0]  index;
    logic [GRID_Y_W-1:0] grid_y;
    logic [GRID_X_W-1:0] grid_x;
    logic                out_of_frame;
    logic                last;
  } pst_point_t;

  // Line announcement on an array's load port
  typedef struct packed {
    logic       first;
    logic       last;
    pst_point_t point;
  } pst_line_t;

  // Drain beat of one array: corr part
  typedef struct packed {
    logic                                first;
    logic                                last;
    logic [NORM_LANES-1:0]               valid;
    logic [NORM_LANES-1:0][SKS_W-1:0]    sks;
    pst_point_t                          point;
  } pst_corr_beat_t;

  // Drain beat of one array: window statistics part
  typedef struct packed {
    logic [NORM_LANES-1:0][SUM_W-1:0]        ss;
    logic [NORM_LANES-1:0][SQUARE_SUM_W-1:0] sss;
    logic [SUM_W-1:0]                        sk;
    logic [SQUARE_SUM_W-1:0]                 skk;
  } pst_wstat_beat_t;

  // Candidate beat from the norm lanes to the peak unit
  typedef struct packed {
    logic                                first;
    logic                                last;
    logic [NORM_LANES-1:0]               valid;
    logic [NORM_LANES-1:0][LANE_W-1:0]   lane;
    logic [NORM_LANES-1:0]               es_zero;
    logic                                ek_zero;
    pst_point_t                          point;
  } pst_lane_beat_t;

  // Output record
  typedef struct packed {
    logic [10:0]        reserved;
    logic               out_of_frame;
    logic               zero_energy;
    logic               lateral_edge;
    logic               axial_edge;
    logic               valid;
    logic [NCC_W-1:0]   ncc;
    logic [DISP_W-1:0]  lateral;
    logic [DISP_W-1:0]  axial;
  } pst_record_data_t;

  typedef struct packed {
    logic [POINT_W-1:0] index;
    logic               last;
    pst_record_data_t   data;
  } pst_record_t;

endpackage
