// Lateral offset |DX| = |2 XL - XE| of one element from the group's four lines, in two stages
module pst_bf_seed_offset #(
    parameter  int unsigned ELEMENTS   = pst_bf_pkg::ELEMENTS,
    parameter  int unsigned LINE_POS_W = 19,
    parameter  int unsigned OFFSET_W   = 19,
    localparam int unsigned ELEMENT_W  = (ELEMENTS > 1) ? $clog2(ELEMENTS) : 1
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       offset_clear,
    input  logic        [pst_bf_pkg::ELEM_PITCH_W-1:0]                 job_elem_pitch,
    input  logic signed [ pst_bf_pkg::GROUP_LINES-1:0][LINE_POS_W-1:0] seed_offset_line_pos,
    input  logic                                                       seed_offset_valid,
    input  logic        [               ELEMENT_W-1:0]                 seed_offset_element,
    output logic                                                       offset_seed_valid,
    output logic        [ pst_bf_pkg::GROUP_LINES-1:0][  OFFSET_W-1:0] offset_seed_offset
);

  import pst_bf_pkg::*;

  localparam int unsigned POSITION_W = ELEMENT_W + 2;
  localparam int unsigned ELEMENT_POS_W = POSITION_W + ELEM_PITCH_W + 1;
  localparam int unsigned DIFFERENCE_W = ((LINE_POS_W + 1 > ELEMENT_POS_W) ?
      LINE_POS_W + 1 : ELEMENT_POS_W) + 1;

  logic signed [   POSITION_W-1:0]               position;
  logic                                          valid_s1;
  logic                                          valid_s2;
  logic signed [ELEMENT_POS_W-1:0]               element_pos_s1;
  logic        [  GROUP_LINES-1:0][OFFSET_W-1:0] offset_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else if (offset_clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= seed_offset_valid;
      valid_s2 <= valid_s1;
    end
  end

  // Element position XE in Q7
  assign position = $signed({1'b0, seed_offset_element, 1'b0}) - POSITION_W'(ELEMENTS - 1);

  always_ff @(posedge clk) begin
    if (seed_offset_valid) begin
      element_pos_s1 <= ELEMENT_POS_W'(position) * $signed(ELEMENT_POS_W'(job_elem_pitch));
    end
  end

  // Both signs of the difference, then the positive one
  for (genvar line = 0; line < GROUP_LINES; line++) begin : g_line
    logic signed [DIFFERENCE_W-1:0] line_pos;
    logic signed [DIFFERENCE_W-1:0] element_pos;
    // |DX| is below 2^OFFSET_W for any geometry a push accepts, so the top bits are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [DIFFERENCE_W-1:0] forward;
    logic signed [DIFFERENCE_W-1:0] backward;
    /* verilator lint_on UNUSEDSIGNAL */

    assign line_pos = DIFFERENCE_W'($signed(seed_offset_line_pos[line])) <<< 1;
    assign element_pos = DIFFERENCE_W'(element_pos_s1);
    assign forward = line_pos - element_pos;
    assign backward = element_pos - line_pos;

    logic [OFFSET_W-1:0] offset_line_s2;

    always_ff @(posedge clk) begin
      if (valid_s1) begin
        offset_line_s2 <= forward[DIFFERENCE_W-1] ? OFFSET_W'(backward) : OFFSET_W'(forward);
      end
    end

    assign offset_s2[line] = offset_line_s2;
  end

  assign offset_seed_valid  = valid_s2;
  assign offset_seed_offset = offset_s2;

endmodule
