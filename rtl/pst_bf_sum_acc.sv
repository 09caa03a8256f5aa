// Band accumulator of compound sums
//
// Each line of a group has two banks, one per depth parity, and a pixel lives at group × B/2 +
// depth/2 of its bank. A read is issued three cycles before the write of the same token, so with
// tokens back to back the read and the write of a cycle always meet different banks. A gap in the
// token stream can line them up on one bank, and then the write waits one cycle in a holding
// register. It always leaves in the next cycle because consecutive reads alternate banks.
module pst_bf_sum_acc #(
    parameter int unsigned BAND_SAMPLES = pst_bf_pkg::BAND_SAMPLES,
    parameter int unsigned MAX_LINES = pst_bf_pkg::MAX_LINES
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           sum_acc_clear,
    input  logic [pst_bf_pkg::GROUP_LINES-1:0]                             sum_acc_read_valid,
    input  logic [    pst_bf_pkg::GROUP_W-1:0]                             sum_acc_read_group,
    input  logic [    pst_bf_pkg::DEPTH_W-1:0]                             sum_acc_read_depth,
    input  logic                                                           sum_acc_advance,
    output logic [pst_bf_pkg::GROUP_LINES-1:0][pst_bf_pkg::COMPOUND_W-1:0] acc_sum_value,
    input  logic [pst_bf_pkg::GROUP_LINES-1:0]                             sum_acc_write_valid,
    input  logic [    pst_bf_pkg::GROUP_W-1:0]                             sum_acc_write_group,
    input  logic [    pst_bf_pkg::DEPTH_W-1:0]                             sum_acc_write_depth,
    input  logic [pst_bf_pkg::GROUP_LINES-1:0][pst_bf_pkg::COMPOUND_W-1:0] sum_acc_write_data
);

  import pst_bf_pkg::*;

  localparam int unsigned PARITIES = 2;
  localparam int unsigned GROUPS = (MAX_LINES + GROUP_LINES - 1) / GROUP_LINES;
  localparam int unsigned BANK_WORDS = GROUPS * (BAND_SAMPLES / PARITIES);
  localparam int unsigned ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned FLOP_RAM_BITS = 4096;
  localparam bit USE_MACRO = BANK_WORDS * COMPOUND_W > FLOP_RAM_BITS;
  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned RAM_DEPTH = USE_MACRO ? MACRO_WORDS : BANK_WORDS;
  localparam int unsigned RAM_WIDTH = USE_MACRO ? MACRO_WIDTH : COMPOUND_W;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned RAMS = (BANK_WORDS + RAM_DEPTH - 1) / RAM_DEPTH;
  localparam int unsigned RAM_INDEX_W = RAMS > 1 ? $clog2(RAMS) : 1;

  typedef struct packed {
    logic [RAM_INDEX_W-1:0] ram;
    logic [RAM_ADDR_W-1:0]  addr;
    logic                   parity;
  } location_t;

  function automatic location_t locate(logic [GROUP_W-1:0] group, logic [DEPTH_W-1:0] depth);
    logic      [ADDR_W-1:0] word;
    location_t              location;
    word = ADDR_W'(32'(group) * (BAND_SAMPLES / PARITIES) + 32'(depth >> 1));
    location.ram = RAMS > 1 ? RAM_INDEX_W'(word >> RAM_ADDR_W) : '0;
    location.addr = RAM_ADDR_W'(word);
    location.parity = depth[0];
    return location;
  endfunction

  // Requests, registered for the RAM pins
  logic      [GROUP_LINES-1:0] read_valid_q;
  location_t                   read_location_q;
  logic      [GROUP_LINES-1:0] read_valid_data_q;
  logic      [RAM_INDEX_W-1:0] read_ram_data_q;
  logic                        read_parity_data_q;
  logic      [GROUP_LINES-1:0] write_valid_q;
  location_t                   write_location_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q      <= '0;
      read_valid_data_q <= '0;
      write_valid_q     <= '0;
    end else begin
      read_valid_q      <= sum_acc_clear ? '0 : sum_acc_read_valid;
      read_valid_data_q <= read_valid_q;
      write_valid_q     <= sum_acc_clear ? '0 : sum_acc_write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (|sum_acc_read_valid) begin
      read_location_q <= locate(sum_acc_read_group, sum_acc_read_depth);
    end
    if (|read_valid_q) begin
      read_ram_data_q    <= read_location_q.ram;
      read_parity_data_q <= read_location_q.parity;
    end
    if (|sum_acc_write_valid) begin
      write_location_q <= locate(sum_acc_write_group, sum_acc_write_depth);
    end
  end

  for (genvar line = 0; line < GROUP_LINES; line++) begin : g_line
    logic                                                hold_valid_q;
    location_t                                           hold_location_q;
    logic      [COMPOUND_W-1:0]                          hold_data_q;
    logic      [  PARITIES-1:0]                          bank_read;
    logic      [  PARITIES-1:0]                          bank_hold;
    logic      [  PARITIES-1:0]                          bank_write;
    logic                                                write_blocked;
    logic      [  PARITIES-1:0][RAMS-1:0][RAM_WIDTH-1:0] ram_rdata;

    // One access per bank, read first
    for (genvar parity = 0; parity < PARITIES; parity++) begin : g_bank
      logic                   bank_parity;
      logic [RAM_INDEX_W-1:0] bank_ram;
      logic [ RAM_ADDR_W-1:0] bank_addr;
      logic                   bank_enable;
      logic                   bank_is_write;
      logic [  RAM_WIDTH-1:0] bank_wdata;

      assign bank_parity = 1'(parity);
      assign bank_read[parity] = read_valid_q[line] && read_location_q.parity == bank_parity;
      assign bank_hold[parity] = !bank_read[parity] && hold_valid_q &&
          hold_location_q.parity == bank_parity;
      assign bank_write[parity] = !bank_read[parity] && !bank_hold[parity] &&
          write_valid_q[line] && write_location_q.parity == bank_parity;

      assign bank_enable = bank_read[parity] || bank_hold[parity] || bank_write[parity];
      assign bank_is_write = bank_hold[parity] || bank_write[parity];
      assign bank_ram = bank_read[parity] ? read_location_q.ram :
          bank_hold[parity] ? hold_location_q.ram : write_location_q.ram;
      assign bank_addr = bank_read[parity] ? read_location_q.addr :
          bank_hold[parity] ? hold_location_q.addr : write_location_q.addr;
      assign bank_wdata = RAM_WIDTH'(bank_hold[parity] ? hold_data_q : sum_acc_write_data[line]);

      for (genvar ram = 0; ram < RAMS; ram++) begin : g_ram
        pst_ram_sp #(
            .DEPTH(RAM_DEPTH),
            .WIDTH(RAM_WIDTH)
        ) u_ram (
            .clk       (clk),
            .ram_enable(bank_enable && bank_ram == RAM_INDEX_W'(ram)),
            .ram_write (bank_is_write),
            .ram_addr  (bank_addr),
            .ram_wdata (bank_wdata),
            .ram_rdata (ram_rdata[parity][ram])
        );
      end
    end

    // Write slip on a bank collision
    assign write_blocked = write_valid_q[line] && !(|bank_write);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q <= 1'b0;
      end else if (sum_acc_clear) begin
        hold_valid_q <= 1'b0;
      end else if (write_blocked || (|bank_hold)) begin
        hold_valid_q <= write_blocked;
      end
    end

    always_ff @(posedge clk) begin
      if (write_blocked) begin
        hold_location_q <= write_location_q;
        hold_data_q     <= sum_acc_write_data[line];
      end
    end

    // Read data, registered once more after the macro
    // A token that reads nothing gets zero here, so the adder behind needs no select of its own.
    // The advance input is any token one stage before the value is used.
    logic [COMPOUND_W-1:0] read_data;

    always_comb begin
      read_data = '0;
      for (int ram = 0; ram < RAMS; ram++) begin
        if (read_ram_data_q == RAM_INDEX_W'(ram)) begin
          read_data = COMPOUND_W'(ram_rdata[read_parity_data_q][ram]);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (sum_acc_advance) begin
        acc_sum_value[line] <= read_valid_data_q[line] ? read_data : '0;
      end
    end
  end

endmodule
