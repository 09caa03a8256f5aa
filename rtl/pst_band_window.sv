// Line window of one band stream: requests, fill pointer and residency
module pst_band_window
  import pst_pkg::LINES_W;
#(
    parameter  int unsigned RAMS        = pst_pkg::SEARCH_RAMS,
    parameter  int unsigned LINES_BELOW = 5,
    parameter  int unsigned LINE_WORDS  = pst_pkg::LINE_WORDS,
    localparam int unsigned RAM_W       = (RAMS > 1) ? $clog2(RAMS) : 1,
    localparam int unsigned ADDR_W      = (LINE_WORDS > 1) ? $clog2(LINE_WORDS) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               band_window_start,
    input  logic               band_window_run,
    input  logic [LINES_W-1:0] band_window_lines,
    input  logic [LINES_W-1:0] dispatch_window_oldest_y,
    output logic               window_band_req_pending,
    output logic [LINES_W-1:0] window_band_req_line,
    input  logic               band_window_req_take,
    input  logic               band_window_fill_take,
    input  logic               band_window_fill_last,
    output logic [  RAM_W-1:0] window_band_fill_ram,
    output logic [ ADDR_W-1:0] window_band_fill_word,
    input  logic               band_window_line_written_s1,
    output logic [LINES_W-1:0] window_dispatch_resident,
    output logic               window_band_fill_expected,
    output logic               window_band_all_requested
);

  logic [LINES_W-1:0] req_line_q;
  logic               req_line_en;
  logic [LINES_W-1:0] req_line_d;
  logic [  LINES_W:0] req_reach;
  logic [  LINES_W:0] req_limit;

  logic [  RAM_W-1:0] fill_ram_q;
  logic               fill_ram_en;
  logic [  RAM_W-1:0] fill_ram_d;
  logic [ ADDR_W-1:0] fill_word_q;
  logic               fill_word_en;
  logic [ ADDR_W-1:0] fill_word_d;

  logic [LINES_W-1:0] resident_q;
  logic               resident_en;
  logic [LINES_W-1:0] resident_d;

  // Request window
  // Line n may be requested once n - RAMS has retired, that is when n + LINES_BELOW is below
  // the oldest point's y + RAMS.
  assign req_reach = {1'b0, req_line_q} + (LINES_W + 1)'(LINES_BELOW);
  assign req_limit = {1'b0, dispatch_window_oldest_y} + (LINES_W + 1)'(RAMS);
  assign window_band_req_pending = band_window_run && (req_line_q < band_window_lines)
      && (req_reach < req_limit);
  assign window_band_req_line = req_line_q;

  assign req_line_en = band_window_start || band_window_req_take;
  assign req_line_d = band_window_start ? '0 : req_line_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_line_q <= '0;
    end else if (req_line_en) begin
      req_line_q <= req_line_d;
    end
  end

  // Fill pointer
  assign fill_word_en = band_window_start || band_window_fill_take;
  assign fill_word_d  = (band_window_start || band_window_fill_last) ? '0 : fill_word_q + 1'b1;

  assign fill_ram_en  = band_window_start || (band_window_fill_take && band_window_fill_last);
  always_comb begin
    if (band_window_start || (fill_ram_q == RAM_W'(RAMS - 1))) begin
      fill_ram_d = '0;
    end else begin
      fill_ram_d = fill_ram_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_word_q <= '0;
    end else if (fill_word_en) begin
      fill_word_q <= fill_word_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ram_q <= '0;
    end else if (fill_ram_en) begin
      fill_ram_q <= fill_ram_d;
    end
  end

  assign window_band_fill_ram = fill_ram_q;
  assign window_band_fill_word = fill_word_q;

  // Residency
  assign resident_en = band_window_start || band_window_line_written_s1;
  assign resident_d = band_window_start ? '0 : resident_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resident_q <= '0;
    end else if (resident_en) begin
      resident_q <= resident_d;
    end
  end

  assign window_dispatch_resident  = resident_q;
  assign window_band_fill_expected = (req_line_q != resident_q);
  assign window_band_all_requested = (req_line_q == band_window_lines);

endmodule
