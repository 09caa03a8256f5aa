// Proof harness of pst_bf_sum_acc: compound sums and the order of reads and writes
//
// The harness plays the sum unit's token stream: groups of 16 consecutive depths, each with its
// own read and write flags and line mask, and a group index that starts again at the earliest
// SPACING cycles after its previous start. The sequencer keeps ANGLE_MIN_CYCLES there, and the
// proof holds with none, because a group of 16 depths already separates two visits of a pixel. Every
// token's read is followed two cycles later by the advance, and three cycles later by its write,
// whose data the cycle after is the value read plus a free per-angle pixel sum. One watched pixel
// keeps a shadow of the sum written to it, which every read of it must return.
module formal_bf_sum_acc
  import pst_bf_pkg::COMPOUND_W;
  import pst_bf_pkg::DEPTH_W;
  import pst_bf_pkg::GROUP_LINES;
  import pst_bf_pkg::GROUP_W;
#(
    parameter int unsigned BAND_SAMPLES = 16,
    parameter int unsigned MAX_LINES = 8,
    parameter int unsigned SPACING = 0
) (
    input logic                                    clk,
    input logic                                    any_clear,
    input logic                                    any_begin,
    input logic [GROUP_W-1:0]                      any_group,
    input logic                                    any_read,
    input logic                                    any_write,
    input logic [GROUP_LINES-1:0]                  any_mask,
    input logic [GROUP_LINES-1:0][COMPOUND_W-1:0]  any_pixel,
    input logic [GROUP_W-1:0]                      watch_group,
    input logic [DEPTH_W-1:0]                      watch_depth,
    input logic [1:0]                              watch_line
);

  localparam int unsigned GROUPS = (MAX_LINES + GROUP_LINES - 1) / GROUP_LINES;
  localparam int unsigned DELAY = 4;

  typedef struct packed {
    logic                   valid;
    logic [GROUP_W-1:0]     group;
    logic [DEPTH_W-1:0]     depth;
    logic                   read;
    logic                   write;
    logic [GROUP_LINES-1:0] mask;
  } token_t;

  logic                                   rst_n;
  logic                                   sum_acc_clear;
  logic [GROUP_LINES-1:0]                 sum_acc_read_valid;
  logic [GROUP_LINES-1:0][COMPOUND_W-1:0] acc_sum_value;
  logic [GROUP_LINES-1:0]                 sum_acc_write_valid;
  logic [GROUP_LINES-1:0][COMPOUND_W-1:0] sum_acc_write_data;
  token_t                                 token;
  token_t                                 token_q [DELAY+1];

  pst_bf_sum_acc #(
      .BAND_SAMPLES(BAND_SAMPLES),
      .MAX_LINES   (MAX_LINES)
  ) u_acc (
      .clk                (clk),
      .rst_n              (rst_n),
      .sum_acc_clear      (sum_acc_clear),
      .sum_acc_read_valid (sum_acc_read_valid),
      .sum_acc_read_group (token.group),
      .sum_acc_read_depth (token.depth),
      .sum_acc_advance    (token_q[2].valid),
      .acc_sum_value      (acc_sum_value),
      .sum_acc_write_valid(sum_acc_write_valid),
      .sum_acc_write_group(token_q[3].group),
      .sum_acc_write_depth(token_q[3].depth),
      .sum_acc_write_data (sum_acc_write_data)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Job start: clears the accumulator's pending requests, with no token in flight
  logic clear_ok;
  logic running_q;

  assign clear_ok      = !running_q && !token_q[1].valid && !token_q[2].valid && !token_q[3].valid
                      && !token_q[4].valid;
  assign sum_acc_clear = any_clear && clear_ok;

  // Groups of 16 consecutive depths
  logic [DEPTH_W-1:0]            depth_q;
  token_t                        group_q;
  logic [GROUPS-1:0][5:0]        since_q;
  logic [GROUPS-1:0]             written_q;
  logic                          group_start;

  assign group_start = !running_q && any_begin && !any_clear && 32'(any_group) < GROUPS
                    && since_q[any_group] == 6'(SPACING) && (!any_read || written_q[any_group]);

  always_comb begin
    token = '0;
    if (group_start) begin
      token = '{valid: 1'b1, group: any_group, depth: '0, read: any_read, write: any_write,
                mask: any_mask};
    end else if (running_q) begin
      token       = group_q;
      token.depth = depth_q;
    end
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      running_q <= 1'b0;
      depth_q   <= '0;
      since_q   <= '{default: 6'(SPACING)};
      written_q <= '0;
    end else begin
      if (group_start) begin
        running_q <= 1'b1;
        depth_q   <= 8'd1;
        group_q   <= token;
      end else if (running_q) begin
        running_q <= 32'(depth_q) != BAND_SAMPLES - 1;
        depth_q   <= depth_q + 1'b1;
      end
      for (int group = 0; group < GROUPS; group++) begin
        if (group_start && any_group == GROUP_W'(group)) begin
          since_q[group] <= '0;
        end else if (since_q[group] != 6'(SPACING)) begin
          since_q[group] <= since_q[group] + 1'b1;
        end
      end
      if (sum_acc_clear) begin
        written_q <= '0;
      end else if (group_start && any_write) begin
        written_q[any_group] <= 1'b1;
      end
    end
  end

  // Token pipeline, as the sum unit delays its tokens
  always_ff @(posedge clk) begin
    for (int stage = 1; stage <= DELAY; stage++) begin
      token_q[stage] <= init_q ? '0 : token_q[stage-1];
    end
  end

  assign token_q[0] = token;

  assign sum_acc_read_valid  = token.valid && token.read ? token.mask : '0;
  assign sum_acc_write_valid = token_q[3].valid && token_q[3].write ? token_q[3].mask : '0;

  // Compound sum: the value read, or zero, plus the pixel sum of this angle
  logic [GROUP_LINES-1:0][COMPOUND_W-1:0] sum_q;

  always_ff @(posedge clk) begin
    if (token_q[3].valid) begin
      for (int line = 0; line < GROUP_LINES; line++) begin
        sum_q[line] <= acc_sum_value[line] + any_pixel[line];
      end
    end
  end

  assign sum_acc_write_data = sum_q;

  // Watched pixel
  logic [COMPOUND_W-1:0] shadow_q;
  logic                  shadow_valid_q;
  logic                  watch_write;
  logic                  watch_read;

  logic [GROUP_W-1:0] watch_group_q;
  logic [DEPTH_W-1:0] watch_depth_q;
  logic [1:0]         watch_line_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      watch_group_q <= watch_group;
      watch_depth_q <= watch_depth;
      watch_line_q  <= watch_line;
    end
  end

  logic watch_read_stage2;
  logic watch_held;

  assign watch_read_stage2 = token_q[2].valid && token_q[2].read && token_q[2].mask[watch_line_q]
                          && token_q[2].group == watch_group_q && token_q[2].depth == watch_depth_q;

  assign watch_write = token_q[4].valid && token_q[4].write && token_q[4].mask[watch_line_q]
                    && token_q[4].group == watch_group_q && token_q[4].depth == watch_depth_q;
  assign watch_read  = token_q[3].valid && token_q[3].read && token_q[3].mask[watch_line_q]
                    && token_q[3].group == watch_group_q && token_q[3].depth == watch_depth_q;

  always_ff @(posedge clk) begin
    if (init_q || sum_acc_clear) begin
      shadow_valid_q <= 1'b0;
    end else if (watch_write) begin
      shadow_valid_q <= 1'b1;
      shadow_q       <= sum_acc_write_data[watch_line_q];
    end
  end

  // Properties
  logic watch_read_request;
  logic watch_write_pending;

  assign watch_read_request = token.valid && token.read && token.mask[watch_line_q]
                           && token.group == watch_group_q && token.depth == watch_depth_q;

  always_comb begin
    watch_write_pending = watch_held;
    for (int stage = 1; stage <= DELAY; stage++) begin
      if (token_q[stage].valid && token_q[stage].write && token_q[stage].mask[watch_line_q]
          && token_q[stage].group == watch_group_q && token_q[stage].depth == watch_depth_q) begin
        watch_write_pending = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // the compound sum read back is the sum written by the angle before
      if (watch_read && shadow_valid_q) begin
        assert (acc_sum_value[watch_line_q] == shadow_q);
      end
      // no read of a pixel while the previous angle's write to it is still on its way
      if (watch_read_request) begin
        assert (!watch_write_pending);
      end
    end
  end

  // Helper invariants for the induction
  localparam int unsigned HALF = BAND_SAMPLES / 2;

  logic [GROUP_LINES-1:0][1:0][COMPOUND_W-1:0] bank_word;
  logic [GROUP_LINES-1:0][1:0][COMPOUND_W-1:0] bank_rdata;
  logic [GROUP_LINES-1:0]                      hold_valid;
  logic [GROUP_LINES-1:0][COMPOUND_W-1:0]      hold_data;
  logic [GROUP_LINES-1:0][4:0]                 hold_word;
  logic [GROUP_LINES-1:0]                      hold_parity;
  logic [3:0]                                  watch_word;
  logic                                        watch_parity;

  assign watch_word   = 4'(32'(watch_group_q) * HALF + 32'(watch_depth_q >> 1));
  assign watch_parity = watch_depth_q[0];

  for (genvar line = 0; line < GROUP_LINES; line++) begin : g_line
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      assign bank_word[line][parity]  = u_acc.g_line[line].g_bank[parity].g_ram[0].u_ram.mem_q[
          watch_word];
      assign bank_rdata[line][parity] = u_acc.g_line[line].g_bank[parity].g_ram[0].u_ram.rdata_q;
    end
    assign hold_valid[line]  = u_acc.g_line[line].hold_valid_q;
    assign hold_data[line]   = u_acc.g_line[line].hold_data_q;
    assign hold_word[line]   = 5'(u_acc.g_line[line].hold_location_q.addr);
    assign hold_parity[line] = u_acc.g_line[line].hold_location_q.parity;
  end

  assign watch_held = hold_valid[watch_line_q] && hold_word[watch_line_q] == 5'(watch_word)
                   && hold_parity[watch_line_q] == watch_parity;

  function automatic logic [3:0] word_of(input token_t item);
    return 4'(32'(item.group) * HALF + 32'(item.depth >> 1));
  endfunction

  always_comb begin
    if (init_q) begin
      assume (32'(watch_group) < GROUPS && 32'(watch_depth) < BAND_SAMPLES);
    end
    if (rst_n) begin
      assert (32'(watch_group_q) < GROUPS && 32'(watch_depth_q) < BAND_SAMPLES);
      // the token stream: one group at a time, depths in order
      for (int stage = 0; stage < DELAY; stage++) begin
        if (token_q[stage].valid && token_q[stage+1].valid) begin
          assert (token_q[stage].depth[0] != token_q[stage+1].depth[0]);
        end
      end
      if (running_q) begin
        assert (token_q[1].valid && token_q[1].depth + 1'b1 == depth_q
                && token_q[1].group == group_q.group && token_q[1].read == group_q.read
                && token_q[1].write == group_q.write && token_q[1].mask == group_q.mask);
        assert (32'(depth_q) < BAND_SAMPLES && depth_q != '0);
        assert (32'(group_q.group) < GROUPS);
      end else begin
        assert (!token_q[1].valid || 32'(token_q[1].depth) == BAND_SAMPLES - 1);
      end
      for (int stage = 1; stage <= DELAY; stage++) begin
        if (token_q[stage].valid) begin
          assert (32'(token_q[stage].depth) < BAND_SAMPLES && 32'(token_q[stage].group) < GROUPS);
        end
      end
      // the unit's requests follow the tokens
      assert (u_acc.read_valid_q == (token_q[1].valid && token_q[1].read ? token_q[1].mask : '0));
      if (token_q[1].valid && token_q[1].read && token_q[1].mask != '0) begin
        assert (4'(u_acc.read_location_q.addr) == word_of(token_q[1])
                && u_acc.read_location_q.parity == token_q[1].depth[0]);
      end
      assert (u_acc.read_valid_data_q == (token_q[2].valid && token_q[2].read ? token_q[2].mask
                                          : '0));
      if (token_q[2].valid && token_q[2].read && token_q[2].mask != '0) begin
        assert (u_acc.read_parity_data_q == token_q[2].depth[0]);
      end
      assert (u_acc.write_valid_q == (token_q[4].valid && token_q[4].write ? token_q[4].mask : '0));
      if (token_q[4].valid && token_q[4].write && token_q[4].mask != '0) begin
        assert (4'(u_acc.write_location_q.addr) == word_of(token_q[4])
                && u_acc.write_location_q.parity == token_q[4].depth[0]);
      end
      // a held write is the write of the token before
      for (int line = 0; line < GROUP_LINES; line++) begin
        if (hold_valid[line]) begin
          assert (!token_q[4].valid || token_q[4].depth[0] != hold_parity[line]);
          assert (token_q[2].valid && token_q[2].read && token_q[2].mask[line]
                  && token_q[2].depth[0] == hold_parity[line]);
        end
      end
      // the watched word holds the shadow, in the RAM or in the holding register
      if (shadow_valid_q && !watch_held) begin
        assert (bank_word[watch_line_q][watch_parity] == shadow_q);
      end
      if (watch_held) begin
        assert (shadow_valid_q && hold_data[watch_line_q] == shadow_q);
      end
      if (watch_read_stage2 && shadow_valid_q) begin
        assert (bank_rdata[watch_line_q][watch_parity] == shadow_q);
      end
    end
  end

endmodule
