// Point dispatch and RAM read slots of the band
//
// A free-running counter makes the beat. Two cycles before a beat each array's plan moves to the
// next kernel line of its point, or, when the array is free and the next raster point has its
// lines resident, the plan is offered that point. The offer is taken in the beat's first cycle if
// the array's ready is high there, array 0 first, and one point is dispatched per beat at most.
// Array 0 reads in cycle 0 before the offer is decided, so those reads are speculative and the load
// pipeline drops them when the point was not taken. The read slot of each cycle, and whether its
// array reads, are decoded a cycle ahead and registered, so the read enables see only the plan and
// the mask.
module pst_band_dispatch
  import pst_pkg::LINES_W,
    pst_pkg::SAMPLES_W,
    pst_pkg::POINT_W,
    pst_pkg::GRID_X_W,
    pst_pkg::GRID_Y_W,
    pst_pkg::GRID_STEP_Y,
    pst_pkg::WORD_SAMPLES,
    pst_pkg::pst_point_t,
    pst_pkg::pst_line_t,
    pst_pkg::segment_words,
    pst_pkg::kernel_words,
    pst_pkg::segment_lead,
    pst_pkg::kernel_lead,
    pst_pkg::beat_cycles;
#(
    parameter  int unsigned ARRAY_ROWS     = pst_pkg::ARRAY_ROWS,
    parameter  int unsigned ARRAY_COLS     = pst_pkg::ARRAY_COLS,
    parameter  int unsigned KERNEL_SAMPLES = pst_pkg::KERNEL_SAMPLES,
    parameter  int unsigned KERNEL_LINES   = pst_pkg::KERNEL_LINES,
    parameter  int unsigned SEARCH_RAMS    = pst_pkg::SEARCH_RAMS,
    parameter  int unsigned REF_RAMS       = pst_pkg::REF_RAMS,
    parameter  int unsigned LINE_WORDS     = pst_pkg::LINE_WORDS,
    localparam int unsigned ARRAYS         = 2,
    localparam int unsigned SEG_WORDS      = segment_words(KERNEL_SAMPLES, ARRAY_COLS),
    localparam int unsigned KERN_WORDS     = kernel_words(KERNEL_SAMPLES),
    localparam int unsigned SEG_INDEX_W    = (SEG_WORDS > 1) ? $clog2(SEG_WORDS) : 1,
    localparam int unsigned KERN_INDEX_W   = (KERN_WORDS > 1) ? $clog2(KERN_WORDS) : 1,
    localparam int unsigned SRAM_W         = $clog2(SEARCH_RAMS),
    localparam int unsigned RRAM_W         = (REF_RAMS > 1) ? $clog2(REF_RAMS) : 1,
    localparam int unsigned ADDR_W         = (LINE_WORDS > 1) ? $clog2(LINE_WORDS) : 1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     band_dispatch_start,
    input  logic                                     band_dispatch_run,
    input  logic      [     LINES_W-1:0]             band_dispatch_lines,
    input  logic      [   SAMPLES_W-1:0]             band_dispatch_samples,
    input  logic      [     LINES_W-1:0]             window_dispatch_search_resident,
    input  logic      [     LINES_W-1:0]             window_dispatch_ref_resident,
    output logic      [     LINES_W-1:0]             dispatch_window_oldest_y,
    input  logic      [      ARRAYS-1:0]             corr_band_ready,
    output logic                                     band_corr_beat,
    output logic      [      ARRAYS-1:0]             dispatch_load_active,
    output logic                                     dispatch_band_points_left,
    output logic                                     dispatch_band_busy,
    output logic      [ SEARCH_RAMS-1:0]             dispatch_load_sram_read_s0,
    output logic      [      ADDR_W-1:0]             dispatch_load_sram_addr_s0,
    output logic      [    REF_RAMS-1:0]             dispatch_load_rram_read_s0,
    output logic      [      ADDR_W-1:0]             dispatch_load_rram_addr_s0,
    output logic                                     dispatch_load_seg_valid_s0,
    output logic                                     dispatch_load_seg_array_s0,
    output logic      [ SEG_INDEX_W-1:0]             dispatch_load_seg_index_s0,
    output logic      [  ARRAY_ROWS-1:0]             dispatch_load_seg_row_ok_s0,
    output logic      [  ARRAY_ROWS-1:0][SRAM_W-1:0] dispatch_load_seg_select_s0,
    output logic                                     dispatch_load_line_valid_s0,
    output pst_line_t                                dispatch_load_line_s0,
    output logic                                     dispatch_load_kern_valid_s0,
    output logic                                     dispatch_load_kern_array_s0,
    output logic      [KERN_INDEX_W-1:0]             dispatch_load_kern_index_s0,
    output logic                                     dispatch_load_kern_ok_s0,
    output logic      [      RRAM_W-1:0]             dispatch_load_kern_select_s0
);

  // Geometry
  localparam int unsigned BEAT = beat_cycles(KERNEL_SAMPLES, ARRAY_COLS);
  localparam int unsigned CYCLE_W = $clog2(BEAT);
  localparam int unsigned KLINE_W = (KERNEL_LINES > 1) ? $clog2(KERNEL_LINES) : 1;
  localparam int unsigned SEARCH_BELOW = ARRAY_ROWS / 2 + KERNEL_LINES / 2;
  localparam int unsigned SEARCH_ABOVE = (ARRAY_ROWS - 1 - ARRAY_ROWS / 2)
      + (KERNEL_LINES - 1 - KERNEL_LINES / 2);
  localparam int unsigned REF_BELOW = KERNEL_LINES / 2;
  localparam int unsigned REF_ABOVE = KERNEL_LINES - 1 - KERNEL_LINES / 2;
  localparam int unsigned X_BEFORE = ARRAY_COLS / 2 + KERNEL_SAMPLES / 2;
  localparam int unsigned X_AFTER = (ARRAY_COLS - 1 - ARRAY_COLS / 2)
      + (KERNEL_SAMPLES - 1 - KERNEL_SAMPLES / 2);
  localparam int unsigned SEG_WORD_BACK = segment_lead(KERNEL_SAMPLES, ARRAY_COLS) / WORD_SAMPLES;
  localparam int unsigned KERN_WORD_BACK = kernel_lead(KERNEL_SAMPLES) / WORD_SAMPLES;
  localparam int unsigned SRAM_START = (SEARCH_RAMS - SEARCH_BELOW % SEARCH_RAMS) % SEARCH_RAMS;
  localparam int unsigned RRAM_START = (REF_RAMS - REF_BELOW % REF_RAMS) % REF_RAMS;
  localparam int unsigned LINE_W = LINES_W + 2;
  localparam int unsigned WORD_W = SAMPLES_W;
  localparam int unsigned Y_W = GRID_Y_W + 1;
  localparam int unsigned X_W = GRID_X_W + 4;

  if (SEARCH_RAMS < SEARCH_BELOW + SEARCH_ABOVE + 1 || SEARCH_RAMS <= GRID_STEP_Y
      || SEARCH_RAMS < ARRAY_ROWS) begin : g_search_rams_check
    $error("pst_band_dispatch: %0d search RAMs cannot hold a point", SEARCH_RAMS);
  end
  if (REF_RAMS < REF_BELOW + REF_ABOVE + 1 || REF_RAMS <= GRID_STEP_Y) begin : g_ref_rams_check
    $error("pst_band_dispatch: %0d reference RAMs cannot hold a point", REF_RAMS);
  end

  // Load plan of one array for the current beat
  typedef struct packed {
    logic [KLINE_W-1:0] kline;
    pst_point_t         point;
    logic [LINE_W-1:0]  search_line;
    logic [LINE_W-1:0]  ref_line;
    logic [SRAM_W-1:0]  search_ram;
    logic [RRAM_W-1:0]  ref_ram;
    logic [WORD_W-1:0]  seg_word;
    logic [WORD_W-1:0]  kern_word;
  } plan_t;

  function automatic logic [SRAM_W-1:0] search_ram_add(input logic [SRAM_W-1:0] ram,
                                                       input logic [SRAM_W:0] step);
    logic [SRAM_W:0] sum;
    sum = {1'b0, ram} + step;
    if (sum >= (SRAM_W + 1)'(SEARCH_RAMS)) begin
      sum = sum - (SRAM_W + 1)'(SEARCH_RAMS);
    end
    return sum[SRAM_W-1:0];
  endfunction

  function automatic logic [RRAM_W-1:0] ref_ram_add(input logic [RRAM_W-1:0] ram,
                                                    input logic [RRAM_W:0] step);
    logic [RRAM_W:0] sum;
    sum = {1'b0, ram} + step;
    if (sum >= (RRAM_W + 1)'(REF_RAMS)) begin
      sum = sum - (RRAM_W + 1)'(REF_RAMS);
    end
    return sum[RRAM_W-1:0];
  endfunction

  function automatic logic line_inside(input logic [LINE_W-1:0] line,
                                       input logic [LINES_W-1:0] lines);
    return !line[LINE_W-1] && (line < LINE_W'(lines));
  endfunction

  // RAMs read by the rows of a plan whose first search line is first_line, held in first_ram
  function automatic logic [SEARCH_RAMS-1:0] search_mask(input logic [SRAM_W-1:0] first_ram,
                                                         input logic [LINE_W-1:0] first_line,
                                                         input logic [LINES_W-1:0] lines);
    logic [SEARCH_RAMS-1:0] mask;
    mask = '0;
    for (int row = 0; row < ARRAY_ROWS; row++) begin
      for (int ram = 0; ram < SEARCH_RAMS; ram++) begin
        if (line_inside(first_line + LINE_W'(row), lines)
            && (search_ram_add(first_ram, (SRAM_W + 1)'(row)) == SRAM_W'(ram))) begin
          mask[ram] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  function automatic logic word_inside(input logic [WORD_W-1:0] word,
                                       input logic [SAMPLES_W-1:0] samples);
    return !word[WORD_W-1] && (word < WORD_W'(samples >> 3));
  endfunction

  // Beat counter
  logic [CYCLE_W-1:0] cycle_q;
  logic [CYCLE_W-1:0] cycle_next;
  logic               beat_q;
  logic               plan_edge;

  assign cycle_next = (cycle_q == CYCLE_W'(BEAT - 1)) ? '0 : cycle_q + 1'b1;
  assign plan_edge  = (cycle_q == CYCLE_W'(BEAT - 2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= CYCLE_W'(BEAT - 1);
      beat_q  <= 1'b0;
    end else begin
      cycle_q <= cycle_next;
      beat_q  <= (cycle_next == '0);
    end
  end

  assign band_corr_beat = beat_q;

  // Read slot decode, one cycle ahead
  typedef struct packed {
    logic [SEG_INDEX_W-1:0]  seg_index;
    logic                    seg_first;
    logic [KERN_INDEX_W-1:0] kern_index;
  } slot_t;

  function automatic logic slot_array(input logic [CYCLE_W-1:0] cycle);
    return cycle >= CYCLE_W'(SEG_WORDS);
  endfunction

  function automatic logic [CYCLE_W-1:0] slot_offset(input logic [CYCLE_W-1:0] cycle);
    return slot_array(cycle) ? cycle - CYCLE_W'(SEG_WORDS) : cycle;
  endfunction

  function automatic logic slot_seg(input logic [CYCLE_W-1:0] cycle);
    return cycle < CYCLE_W'(2 * SEG_WORDS);
  endfunction

  function automatic logic slot_kern(input logic [CYCLE_W-1:0] cycle);
    return slot_seg(cycle) && (slot_offset(cycle) < CYCLE_W'(KERN_WORDS));
  endfunction

  function automatic slot_t slot_decode(input logic [CYCLE_W-1:0] cycle);
    slot_t slot;
    slot.seg_index  = SEG_INDEX_W'(slot_offset(cycle));
    slot.seg_first  = (slot_offset(cycle) == '0);
    slot.kern_index = KERN_INDEX_W'(slot_offset(cycle));
    return slot;
  endfunction

  logic [CYCLE_W-1:0] cycle_ahead;
  slot_t              slot_q;

  // Copies of the slot's array bit: the segment word and mask, the segment's other fields, and
  // the kernel. Each selects its own group of plan registers, so that no copy drives them all. The
  // copies must be kept, or synthesis joins them again.
  (* keep *)
  logic [2:0] slot_array_q;

  assign cycle_ahead = (cycle_next == CYCLE_W'(BEAT - 1)) ? '0 : cycle_next + 1'b1;

  // The reset value is the slot of cycle 0, the first cycle_next after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q       <= slot_decode('0);
      slot_array_q <= {3{slot_array('0)}};
    end else begin
      slot_q       <= slot_decode(cycle_ahead);
      slot_array_q <= {3{slot_array(cycle_ahead)}};
    end
  end

  // Grid of the job
  logic [GRID_X_W-1:0] grid_x_last;
  logic [GRID_Y_W-1:0] grid_y_last;
  logic [  GRID_Y_W:0] grid_rows;

  assign grid_x_last = GRID_X_W'((band_dispatch_samples >> 4) - 1'b1);
  assign grid_rows   = (GRID_Y_W + 1)'(({1'b0, band_dispatch_lines} + 1'b1) >> 1);
  assign grid_y_last = GRID_Y_W'(grid_rows - 1'b1);

  // Next point in raster order
  logic       [ POINT_W-1:0] next_index_q;
  logic       [GRID_X_W-1:0] next_i_q;
  logic       [GRID_Y_W-1:0] next_j_q;
  logic       [  SRAM_W-1:0] next_search_ram_q;
  logic       [  RRAM_W-1:0] next_ref_ram_q;
  logic                      next_left_q;
  logic                      next_en;
  logic       [  ARRAYS-1:0] take;
  logic                      advance;
  logic                      row_end;
  logic                      grid_end;
  logic       [     Y_W-1:0] next_y;
  logic       [     X_W-1:0] next_x;
  pst_point_t                next_point;
  plan_t                     next_plan;

  assign row_end  = (next_i_q == grid_x_last);
  assign grid_end = row_end && (next_j_q == grid_y_last);
  assign advance  = |take;
  assign next_en  = band_dispatch_start || advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index_q      <= '0;
      next_i_q          <= '0;
      next_j_q          <= '0;
      next_search_ram_q <= SRAM_W'(SRAM_START);
      next_ref_ram_q    <= RRAM_W'(RRAM_START);
      next_left_q       <= 1'b0;
    end else if (next_en) begin
      if (band_dispatch_start) begin
        next_index_q      <= '0;
        next_i_q          <= '0;
        next_j_q          <= '0;
        next_search_ram_q <= SRAM_W'(SRAM_START);
        next_ref_ram_q    <= RRAM_W'(RRAM_START);
        next_left_q       <= 1'b1;
      end else begin
        next_index_q <= next_index_q + 1'b1;
        next_i_q     <= row_end ? '0 : next_i_q + 1'b1;
        if (grid_end) begin
          next_left_q <= 1'b0;
        end else if (row_end) begin
          next_j_q          <= next_j_q + 1'b1;
          next_search_ram_q <= search_ram_add(next_search_ram_q, (SRAM_W + 1)'(GRID_STEP_Y));
          next_ref_ram_q    <= ref_ram_add(next_ref_ram_q, (RRAM_W + 1)'(GRID_STEP_Y));
        end
      end
    end
  end

  assign next_y = {next_j_q, 1'b0};
  assign next_x = {next_i_q, 4'b1000};

  always_comb begin
    next_point.index = next_index_q;
    next_point.grid_y = next_j_q;
    next_point.grid_x = next_i_q;
    next_point.out_of_frame = (next_y < Y_W'(SEARCH_BELOW))
        || ({1'b0, next_y} + (Y_W + 1)'(SEARCH_ABOVE) >= (Y_W + 1)'(band_dispatch_lines))
        || (next_x < X_W'(X_BEFORE))
        || ({1'b0, next_x} + (X_W + 1)'(X_AFTER) >= (X_W + 1)'(band_dispatch_samples));
    next_point.last = grid_end;

    next_plan.kline = '0;
    next_plan.point = next_point;
    next_plan.search_line = LINE_W'(next_y) - LINE_W'(SEARCH_BELOW);
    next_plan.ref_line = LINE_W'(next_y) - LINE_W'(REF_BELOW);
    next_plan.search_ram = next_search_ram_q;
    next_plan.ref_ram = next_ref_ram_q;
    next_plan.seg_word = WORD_W'({next_i_q, 1'b1}) - WORD_W'(SEG_WORD_BACK);
    next_plan.kern_word = WORD_W'({next_i_q, 1'b1}) - WORD_W'(KERN_WORD_BACK);
  end

  // Residency of the next point's lines
  logic [LINES_W:0] search_need;
  logic [LINES_W:0] ref_need;
  logic             search_ready;
  logic             ref_ready;
  logic             eligible_q;
  logic             eligible_d;

  assign search_need = (LINES_W + 1)'(next_y) + (LINES_W + 1)'(SEARCH_ABOVE);
  assign ref_need = (LINES_W + 1)'(next_y) + (LINES_W + 1)'(REF_ABOVE);
  assign search_ready = (search_need < {1'b0, window_dispatch_search_resident})
      || (window_dispatch_search_resident == band_dispatch_lines);
  assign ref_ready = (ref_need < {1'b0, window_dispatch_ref_resident})
      || (window_dispatch_ref_resident == band_dispatch_lines);
  assign eligible_d = band_dispatch_run && next_left_q && search_ready && ref_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_q <= 1'b0;
    end else begin
      eligible_q <= eligible_d;
    end
  end

  // Array plans
  plan_t                               plan_q       [ARRAYS];
  plan_t                               plan_d       [ARRAYS];
  logic  [ ARRAY_ROWS-1:0]             row_ok_q     [ARRAYS];
  logic  [ ARRAY_ROWS-1:0]             row_ok_d     [ARRAYS];
  logic  [ ARRAY_ROWS-1:0][SRAM_W-1:0] row_ram_q    [ARRAYS];
  logic  [ ARRAY_ROWS-1:0][SRAM_W-1:0] row_ram_d    [ARRAYS];
  logic  [SEARCH_RAMS-1:0]             search_mask_q[ARRAYS];
  logic  [SEARCH_RAMS-1:0]             search_mask_d[ARRAYS];
  logic  [SEARCH_RAMS-1:0]             continue_mask[ARRAYS];
  logic  [SEARCH_RAMS-1:0]             next_mask;
  logic                                ref_ok_q     [ARRAYS];
  logic                                ref_ok_d     [ARRAYS];
  logic  [     ARRAYS-1:0]             active_q;
  logic  [     ARRAYS-1:0]             active_d;
  logic  [     ARRAYS-1:0]             active_en;
  logic  [     ARRAYS-1:0]             continue_q;
  logic  [     ARRAYS-1:0]             continue_d;
  logic  [     ARRAYS-1:0]             offer_q;
  logic  [     ARRAYS-1:0]             offer_d;
  logic  [     ARRAYS-1:0]             offer_en;

  // The read mask is formed for both plans and chosen last, because continue_d selects every bit
  // of the plan and its buffer tree would otherwise sit in front of the mask decode.
  assign next_mask = search_mask(next_plan.search_ram, next_plan.search_line, band_dispatch_lines);

  assign take[0] = beat_q && offer_q[0] && corr_band_ready[0] && band_dispatch_run;
  assign take[1] = beat_q && offer_q[1] && corr_band_ready[1] && band_dispatch_run && !take[0];

  for (genvar array = 0; array < ARRAYS; array++) begin : g_plan

    assign continue_d[array] = active_q[array]
        && (plan_q[array].kline != KLINE_W'(KERNEL_LINES - 1));

    always_comb begin
      if (continue_d[array]) begin
        plan_d[array] = plan_q[array];
        plan_d[array].kline = plan_q[array].kline + 1'b1;
        plan_d[array].search_line = plan_q[array].search_line + 1'b1;
        plan_d[array].ref_line = plan_q[array].ref_line + 1'b1;
        plan_d[array].search_ram = search_ram_add(plan_q[array].search_ram, (SRAM_W + 1)'(1));
        plan_d[array].ref_ram = ref_ram_add(plan_q[array].ref_ram, (RRAM_W + 1)'(1));
      end else begin
        plan_d[array] = next_plan;
      end

      for (int row = 0; row < ARRAY_ROWS; row++) begin
        row_ok_d[array][row] =
            line_inside(plan_d[array].search_line + LINE_W'(row), band_dispatch_lines);
        row_ram_d[array][row] = search_ram_add(plan_d[array].search_ram, (SRAM_W + 1)'(row));
      end

      continue_mask[array] = search_mask(
          search_ram_add(plan_q[array].search_ram, (SRAM_W + 1)'(1)),
          plan_q[array].search_line + 1'b1, band_dispatch_lines);
      search_mask_d[array] = continue_d[array] ? continue_mask[array] : next_mask;

      ref_ok_d[array] = line_inside(plan_d[array].ref_line, band_dispatch_lines);
    end

    always_ff @(posedge clk) begin
      if (plan_edge) begin
        plan_q[array]        <= plan_d[array];
        row_ok_q[array]      <= row_ok_d[array];
        row_ram_q[array]     <= row_ram_d[array];
        search_mask_q[array] <= search_mask_d[array];
        ref_ok_q[array]      <= ref_ok_d[array];
      end
    end

    // The offer becomes the array's point, or nothing, in the first cycle of the beat
    assign active_en[array] = band_dispatch_start || plan_edge || beat_q;
    assign offer_en[array]  = active_en[array];
    always_comb begin
      if (band_dispatch_start) begin
        active_d[array] = 1'b0;
        offer_d[array]  = 1'b0;
      end else if (plan_edge) begin
        active_d[array] = continue_d[array] || eligible_q;
        offer_d[array]  = !continue_d[array] && eligible_q;
      end else begin
        active_d[array] = continue_q[array] || take[array];
        offer_d[array]  = 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[array]   <= 1'b0;
        offer_q[array]    <= 1'b0;
        continue_q[array] <= 1'b0;
      end else begin
        if (active_en[array]) begin
          active_q[array] <= active_d[array];
        end
        if (offer_en[array]) begin
          offer_q[array] <= offer_d[array];
        end
        if (plan_edge || band_dispatch_start) begin
          continue_q[array] <= continue_d[array] && !band_dispatch_start;
        end
      end
    end

  end

  assign dispatch_load_active      = active_q;
  assign dispatch_band_points_left = next_left_q;

  // Oldest point in flight or waiting
  logic [LINES_W-1:0] oldest_y_q;
  logic [LINES_W-1:0] oldest_y_d;
  logic [LINES_W-1:0] array_y    [ARRAYS];
  logic [LINES_W-1:0] waiting_y;

  always_comb begin
    for (int array = 0; array < ARRAYS; array++) begin
      array_y[array] = active_q[array] ? LINES_W'({plan_q[array].point.grid_y, 1'b0}) : '1;
    end
    waiting_y  = next_left_q ? LINES_W'(next_y) : '1;
    oldest_y_d = waiting_y;
    for (int array = 0; array < ARRAYS; array++) begin
      if (array_y[array] < oldest_y_d) begin
        oldest_y_d = array_y[array];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_y_q <= '0;
    end else if (band_dispatch_start) begin
      oldest_y_q <= '0;
    end else begin
      oldest_y_q <= oldest_y_d;
    end
  end

  assign dispatch_window_oldest_y = oldest_y_q;

  // Read slots of the next cycle
  logic                    seg_array;
  logic                    seg_field_array;
  logic [ SEG_INDEX_W-1:0] seg_index;
  logic                    seg_go;
  logic [      WORD_W-1:0] seg_word;
  logic                    seg_word_ok;
  logic                    kern_array;
  logic [KERN_INDEX_W-1:0] kern_index;
  logic                    kern_go;
  logic [      WORD_W-1:0] kern_word;
  logic                    kern_word_ok;
  logic [      ARRAYS-1:0] active_next;
  logic                    seg_go_q;
  logic                    kern_go_q;

  assign seg_array       = slot_array_q[0];
  assign seg_field_array = slot_array_q[1];
  assign kern_array      = slot_array_q[2];
  assign seg_index       = slot_q.seg_index;
  assign kern_index      = slot_q.kern_index;

  // Whether the slot's array reads is also decided a cycle ahead, from the array's next state,
  // because the go bits enable every load register of the slot.
  always_comb begin
    for (int array = 0; array < ARRAYS; array++) begin
      active_next[array] = active_en[array] ? active_d[array] : active_q[array];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_go_q  <= 1'b0;
      kern_go_q <= 1'b0;
    end else begin
      seg_go_q  <= slot_seg(cycle_ahead) && active_next[slot_array(cycle_ahead)];
      kern_go_q <= slot_kern(cycle_ahead) && active_next[slot_array(cycle_ahead)];
    end
  end

  assign seg_go = seg_go_q;
  assign seg_word = plan_q[seg_array].seg_word + WORD_W'(seg_index);
  assign seg_word_ok = word_inside(seg_word, band_dispatch_samples);
  assign kern_go = kern_go_q;
  assign kern_word = plan_q[kern_array].kern_word + WORD_W'(kern_index);
  assign kern_word_ok = word_inside(kern_word, band_dispatch_samples) && ref_ok_q[kern_array];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_load_sram_read_s0  <= '0;
      dispatch_load_rram_read_s0  <= '0;
      dispatch_load_seg_valid_s0  <= 1'b0;
      dispatch_load_line_valid_s0 <= 1'b0;
      dispatch_load_kern_valid_s0 <= 1'b0;
    end else begin
      dispatch_load_sram_read_s0 <= (seg_go && seg_word_ok) ? search_mask_q[seg_array] : '0;
      dispatch_load_rram_read_s0 <= '0;
      if (kern_go && kern_word_ok) begin
        dispatch_load_rram_read_s0[plan_q[kern_array].ref_ram] <= 1'b1;
      end
      dispatch_load_seg_valid_s0  <= seg_go;
      dispatch_load_line_valid_s0 <= seg_go && slot_q.seg_first;
      dispatch_load_kern_valid_s0 <= kern_go;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_go) begin
      dispatch_load_sram_addr_s0  <= ADDR_W'(seg_word);
      dispatch_load_seg_array_s0  <= seg_field_array;
      dispatch_load_seg_index_s0  <= seg_index;
      dispatch_load_seg_row_ok_s0 <= seg_word_ok ? row_ok_q[seg_array] : '0;
      dispatch_load_seg_select_s0 <= row_ram_q[seg_field_array];
      dispatch_load_line_s0.first <= (plan_q[seg_field_array].kline == '0);
      dispatch_load_line_s0.last  <= (plan_q[seg_field_array].kline == KLINE_W'(KERNEL_LINES - 1));
      dispatch_load_line_s0.point <= plan_q[seg_field_array].point;
    end
    if (kern_go) begin
      dispatch_load_rram_addr_s0   <= ADDR_W'(kern_word);
      dispatch_load_kern_array_s0  <= kern_array;
      dispatch_load_kern_index_s0  <= kern_index;
      dispatch_load_kern_ok_s0     <= kern_word_ok;
      dispatch_load_kern_select_s0 <= plan_q[kern_array].ref_ram;
    end
  end

  assign dispatch_band_busy = (|active_q) || dispatch_load_seg_valid_s0
      || dispatch_load_kern_valid_s0;

endmodule
