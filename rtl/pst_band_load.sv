// Band line RAMs and the registered load path to the arrays
//
// Each line RAM is written by fills and read in the slots that pst_band_dispatch schedules. The
// read data of the search RAMs goes through a rotation crossbar to the array rows, is zeroed for
// rows and words outside the frame and reaches the array ports LOAD_LATENCY cycles after the read.
// The word and index registers are shared by both arrays, since their slots never overlap.
module pst_band_load
  import pst_pkg::AXI_DATA_W, pst_pkg::pst_line_t, pst_pkg::segment_words, pst_pkg::kernel_words;
#(
    parameter  int unsigned ARRAY_ROWS     = pst_pkg::ARRAY_ROWS,
    parameter  int unsigned ARRAY_COLS     = pst_pkg::ARRAY_COLS,
    parameter  int unsigned KERNEL_SAMPLES = pst_pkg::KERNEL_SAMPLES,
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
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic      [ SEARCH_RAMS-1:0]                 band_load_sram_write_s1,
    input  logic      [    REF_RAMS-1:0]                 band_load_rram_write_s1,
    input  logic      [      ADDR_W-1:0]                 band_load_write_addr_s1,
    input  logic      [  AXI_DATA_W-1:0]                 band_load_write_data_s1,
    input  logic      [ SEARCH_RAMS-1:0]                 dispatch_load_sram_read_s0,
    input  logic      [      ADDR_W-1:0]                 dispatch_load_sram_addr_s0,
    input  logic      [    REF_RAMS-1:0]                 dispatch_load_rram_read_s0,
    input  logic      [      ADDR_W-1:0]                 dispatch_load_rram_addr_s0,
    input  logic      [      ARRAYS-1:0]                 dispatch_load_active,
    input  logic                                         dispatch_load_seg_valid_s0,
    input  logic                                         dispatch_load_seg_array_s0,
    input  logic      [ SEG_INDEX_W-1:0]                 dispatch_load_seg_index_s0,
    input  logic      [  ARRAY_ROWS-1:0]                 dispatch_load_seg_row_ok_s0,
    input  logic      [  ARRAY_ROWS-1:0][    SRAM_W-1:0] dispatch_load_seg_select_s0,
    input  logic                                         dispatch_load_line_valid_s0,
    input  pst_line_t                                    dispatch_load_line_s0,
    input  logic                                         dispatch_load_kern_valid_s0,
    input  logic                                         dispatch_load_kern_array_s0,
    input  logic      [KERN_INDEX_W-1:0]                 dispatch_load_kern_index_s0,
    input  logic                                         dispatch_load_kern_ok_s0,
    input  logic      [      RRAM_W-1:0]                 dispatch_load_kern_select_s0,
    output logic                                         load_band_busy,
    output logic                                         band_corr_line_valid        [ARRAYS],
    output pst_line_t                                    band_corr_line              [ARRAYS],
    output logic                                         band_corr_seg_valid         [ARRAYS],
    output logic      [ SEG_INDEX_W-1:0]                 band_corr_seg_index         [ARRAYS],
    output logic      [  ARRAY_ROWS-1:0][AXI_DATA_W-1:0] band_corr_seg_word          [ARRAYS],
    output logic                                         band_corr_kern_valid        [ARRAYS],
    output logic      [KERN_INDEX_W-1:0]                 band_corr_kern_index        [ARRAYS],
    output logic      [  AXI_DATA_W-1:0]                 band_corr_kern_word         [ARRAYS]
);

  // Line RAMs
  logic [AXI_DATA_W-1:0] sram_rdata[SEARCH_RAMS];
  logic [AXI_DATA_W-1:0] rram_rdata[REF_RAMS];

  // Crossbar inputs padded to a power of two, so that no select can read past the RAMs
  logic [AXI_DATA_W-1:0] sram_rdata_pad[2**SRAM_W];
  logic [AXI_DATA_W-1:0] rram_rdata_pad[2**RRAM_W];

  always_comb begin
    for (int ram = 0; ram < 2 ** SRAM_W; ram++) begin
      sram_rdata_pad[ram] = (ram < SEARCH_RAMS) ? sram_rdata[ram] : '0;
    end
    for (int ram = 0; ram < 2 ** RRAM_W; ram++) begin
      rram_rdata_pad[ram] = (ram < REF_RAMS) ? rram_rdata[ram] : '0;
    end
  end

  for (genvar ram = 0; ram < SEARCH_RAMS; ram++) begin : g_search_ram
    pst_ram_sp #(
        .DEPTH(LINE_WORDS),
        .WIDTH(AXI_DATA_W)
    ) u_ram (
        .clk(clk),
        .ram_enable(band_load_sram_write_s1[ram] || dispatch_load_sram_read_s0[ram]),
        .ram_write(band_load_sram_write_s1[ram]),
        .ram_addr  (band_load_sram_write_s1[ram] ? band_load_write_addr_s1
                                                  : dispatch_load_sram_addr_s0),
        .ram_wdata(band_load_write_data_s1),
        .ram_rdata(sram_rdata[ram])
    );
  end

  for (genvar ram = 0; ram < REF_RAMS; ram++) begin : g_ref_ram
    pst_ram_sp #(
        .DEPTH(LINE_WORDS),
        .WIDTH(AXI_DATA_W)
    ) u_ram (
        .clk(clk),
        .ram_enable(band_load_rram_write_s1[ram] || dispatch_load_rram_read_s0[ram]),
        .ram_write(band_load_rram_write_s1[ram]),
        .ram_addr  (band_load_rram_write_s1[ram] ? band_load_write_addr_s1
                                                  : dispatch_load_rram_addr_s0),
        .ram_wdata(band_load_write_data_s1),
        .ram_rdata(rram_rdata[ram])
    );
  end

  // Slot data at the RAM outputs
  logic                                     seg_valid_s1;
  logic                                     seg_array_s1;
  logic      [ SEG_INDEX_W-1:0]             seg_index_s1;
  logic      [  ARRAY_ROWS-1:0]             seg_row_ok_s1;
  logic      [  ARRAY_ROWS-1:0][SRAM_W-1:0] seg_select_s1;
  logic                                     line_valid_s1;
  pst_line_t                                line_s1;
  logic                                     kern_valid_s1;
  logic                                     kern_array_s1;
  logic      [KERN_INDEX_W-1:0]             kern_index_s1;
  logic                                     kern_ok_s1;
  logic      [      RRAM_W-1:0]             kern_select_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_s1  <= 1'b0;
      line_valid_s1 <= 1'b0;
      kern_valid_s1 <= 1'b0;
    end else begin
      seg_valid_s1  <= dispatch_load_seg_valid_s0;
      line_valid_s1 <= dispatch_load_line_valid_s0;
      kern_valid_s1 <= dispatch_load_kern_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_load_seg_valid_s0) begin
      seg_array_s1  <= dispatch_load_seg_array_s0;
      seg_index_s1  <= dispatch_load_seg_index_s0;
      seg_row_ok_s1 <= dispatch_load_seg_row_ok_s0;
      seg_select_s1 <= dispatch_load_seg_select_s0;
      line_s1       <= dispatch_load_line_s0;
    end
    if (dispatch_load_kern_valid_s0) begin
      kern_array_s1  <= dispatch_load_kern_array_s0;
      kern_index_s1  <= dispatch_load_kern_index_s0;
      kern_ok_s1     <= dispatch_load_kern_ok_s0;
      kern_select_s1 <= dispatch_load_kern_select_s0;
    end
  end

  // Crossbar
  // Speculative reads for an offer that was not taken are dropped here, one cycle after the
  // dispatch decision.
  logic                                         seg_valid_s2;
  logic                                         seg_array_s2;
  logic      [ SEG_INDEX_W-1:0]                 seg_index_s2;
  logic      [  ARRAY_ROWS-1:0]                 seg_row_ok_s2;
  logic      [  ARRAY_ROWS-1:0][AXI_DATA_W-1:0] seg_data_s2;
  logic                                         line_valid_s2;
  pst_line_t                                    line_s2;
  logic                                         kern_valid_s2;
  logic                                         kern_array_s2;
  logic      [KERN_INDEX_W-1:0]                 kern_index_s2;
  logic                                         kern_ok_s2;
  logic      [  AXI_DATA_W-1:0]                 kern_data_s2;
  logic                                         seg_taken_s1;
  logic                                         kern_taken_s1;

  assign seg_taken_s1  = seg_valid_s1 && dispatch_load_active[seg_array_s1];
  assign kern_taken_s1 = kern_valid_s1 && dispatch_load_active[kern_array_s1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_s2  <= 1'b0;
      line_valid_s2 <= 1'b0;
      kern_valid_s2 <= 1'b0;
    end else begin
      seg_valid_s2  <= seg_taken_s1;
      line_valid_s2 <= line_valid_s1 && seg_taken_s1;
      kern_valid_s2 <= kern_taken_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_taken_s1) begin
      seg_array_s2  <= seg_array_s1;
      seg_index_s2  <= seg_index_s1;
      seg_row_ok_s2 <= seg_row_ok_s1;
      line_s2       <= line_s1;
      for (int row = 0; row < ARRAY_ROWS; row++) begin
        seg_data_s2[row] <= sram_rdata_pad[seg_select_s1[row]];
      end
    end
    if (kern_taken_s1) begin
      kern_array_s2 <= kern_array_s1;
      kern_index_s2 <= kern_index_s1;
      kern_ok_s2    <= kern_ok_s1;
      kern_data_s2  <= rram_rdata_pad[kern_select_s1];
    end
  end

  // Zero outside the frame
  logic                                         seg_valid_s3;
  logic                                         seg_array_s3;
  logic      [ SEG_INDEX_W-1:0]                 seg_index_s3;
  logic      [  ARRAY_ROWS-1:0][AXI_DATA_W-1:0] seg_data_s3;
  logic                                         line_valid_s3;
  pst_line_t                                    line_s3;
  logic                                         kern_valid_s3;
  logic                                         kern_array_s3;
  logic      [KERN_INDEX_W-1:0]                 kern_index_s3;
  logic      [  AXI_DATA_W-1:0]                 kern_data_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_s3  <= 1'b0;
      line_valid_s3 <= 1'b0;
      kern_valid_s3 <= 1'b0;
    end else begin
      seg_valid_s3  <= seg_valid_s2;
      line_valid_s3 <= line_valid_s2;
      kern_valid_s3 <= kern_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_valid_s2) begin
      seg_array_s3 <= seg_array_s2;
      seg_index_s3 <= seg_index_s2;
      line_s3      <= line_s2;
      for (int row = 0; row < ARRAY_ROWS; row++) begin
        seg_data_s3[row] <= seg_row_ok_s2[row] ? seg_data_s2[row] : '0;
      end
    end
    if (kern_valid_s2) begin
      kern_array_s3 <= kern_array_s2;
      kern_index_s3 <= kern_index_s2;
      kern_data_s3  <= kern_ok_s2 ? kern_data_s2 : '0;
    end
  end

  // Array ports
  logic      [      ARRAYS-1:0]                 seg_valid_q;
  logic      [      ARRAYS-1:0]                 line_valid_q;
  logic      [      ARRAYS-1:0]                 kern_valid_q;
  logic      [ SEG_INDEX_W-1:0]                 seg_index_q;
  logic      [  ARRAY_ROWS-1:0][AXI_DATA_W-1:0] seg_word_q;
  logic      [KERN_INDEX_W-1:0]                 kern_index_q;
  logic      [  AXI_DATA_W-1:0]                 kern_word_q;
  pst_line_t                                    line_q       [ARRAYS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q  <= '0;
      line_valid_q <= '0;
      kern_valid_q <= '0;
    end else begin
      for (int array = 0; array < ARRAYS; array++) begin
        seg_valid_q[array]  <= seg_valid_s3 && (seg_array_s3 == 1'(array));
        line_valid_q[array] <= line_valid_s3 && (seg_array_s3 == 1'(array));
        kern_valid_q[array] <= kern_valid_s3 && (kern_array_s3 == 1'(array));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seg_valid_s3) begin
      seg_index_q <= seg_index_s3;
      seg_word_q  <= seg_data_s3;
    end
    if (kern_valid_s3) begin
      kern_index_q <= kern_index_s3;
      kern_word_q  <= kern_data_s3;
    end
    for (int array = 0; array < ARRAYS; array++) begin
      if (line_valid_s3 && (seg_array_s3 == 1'(array))) begin
        line_q[array] <= line_s3;
      end
    end
  end

  for (genvar array = 0; array < ARRAYS; array++) begin : g_port
    assign band_corr_line_valid[array] = line_valid_q[array];
    assign band_corr_line[array]       = line_q[array];
    assign band_corr_seg_valid[array]  = seg_valid_q[array];
    assign band_corr_seg_index[array]  = seg_index_q;
    assign band_corr_seg_word[array]   = seg_word_q;
    assign band_corr_kern_valid[array] = kern_valid_q[array];
    assign band_corr_kern_index[array] = kern_index_q;
    assign band_corr_kern_word[array]  = kern_word_q;
  end

  assign load_band_busy = seg_valid_s1 || kern_valid_s1 || seg_valid_s2 || kern_valid_s2
      || seg_valid_s3 || kern_valid_s3 || (|seg_valid_q) || (|kern_valid_q);

endmodule
