// Channel buffer: two halves of single-port RAMs, filled by the read DMA and read by the lanes
//
// Each RAM holds the windows of up to eight lanes, and a lane may read only in its own slot, one
// cycle in eight, so a RAM never sees two lane reads in one cycle. Requests and fills are
// registered before the RAMs, and the read data is registered once more onto the bus that the
// RAM's lanes share, which gives exactly CHBUF_READ_LATENCY cycles from the take to the data.
module pst_bf_chbuf #(
    parameter int unsigned ELEMENTS = pst_bf_pkg::ELEMENTS,
    parameter int unsigned WINDOW_WORDS = pst_bf_pkg::WINDOW_WORDS,
    localparam int unsigned RAMS         =
        (ELEMENTS / pst_bf_pkg::LANES_PER_RAM > 1) ? ELEMENTS / pst_bf_pkg::LANES_PER_RAM : 1
) (
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    input  logic                                                              rdma_chbuf_fill_valid,
    input  pst_bf_pkg::bf_fill_t                                              rdma_chbuf_fill,
    input  logic                 [ELEMENTS-1:0]                               lane_chbuf_req_valid,
    input  logic                 [ELEMENTS-1:0]                               lane_chbuf_req_half,
    input  logic                 [ELEMENTS-1:0][pst_bf_pkg::WORD_INDEX_W-1:0] lane_chbuf_req_word,
    output logic                 [ELEMENTS-1:0]                               chbuf_lane_req_ready,
    output logic                 [ELEMENTS-1:0]                               chbuf_lane_rsp_valid,
    output logic                 [    RAMS-1:0][pst_bf_pkg::CHBUF_WORD_W-1:0] chbuf_lane_rsp_data
);

  import pst_bf_pkg::*;

  localparam int unsigned HALVES = 2;
  localparam int unsigned RAM_LANES = ELEMENTS / RAMS;
  localparam int unsigned SLOT_W = $clog2(LANES_PER_RAM);
  localparam int unsigned DEPTH = LANES_PER_RAM * WINDOW_WORDS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned RAM_INDEX_W = $bits(rdma_chbuf_fill.ram);

  // Slots
  logic     [  SLOT_W-1:0]                                     slot_q;
  logic     [  SLOT_W-1:0]                                     slot_next;
  logic     [ELEMENTS-1:0]                                     ready_q;
  logic     [ELEMENTS-1:0]                                     take;

  // Fill, registered
  logic                                                        fill_valid_s1;
  bf_fill_t                                                    fill_s1;

  // Lane reads per RAM
  logic     [    RAMS-1:0]                                     read_take;
  logic     [    RAMS-1:0]                                     read_half;
  logic     [    RAMS-1:0][      ADDR_W-1:0]                   read_addr;
  logic     [    RAMS-1:0]                                     read_valid_s1;
  logic     [    RAMS-1:0]                                     read_half_s1;
  logic     [    RAMS-1:0][      ADDR_W-1:0]                   read_addr_s1;
  logic     [    RAMS-1:0]                                     read_valid_s2;
  logic     [    RAMS-1:0]                                     read_half_s2;
  logic     [    RAMS-1:0][      SLOT_W-1:0]                   read_slot_s2;
  logic     [  HALVES-1:0][        RAMS-1:0][CHBUF_WORD_W-1:0] ram_rdata;

  // Responses
  logic     [ELEMENTS-1:0]                                     rsp_valid;
  logic     [    RAMS-1:0][CHBUF_WORD_W-1:0]                   rsp_data;

  // Free-running slot, one lane of each RAM per cycle
  assign slot_next = slot_q + SLOT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q  <= '0;
      ready_q <= '0;
    end else begin
      slot_q <= slot_next;
      for (int element = 0; element < ELEMENTS; element++) begin
        ready_q[element] <= slot_next == SLOT_W'(element % LANES_PER_RAM);
      end
    end
  end

  assign chbuf_lane_req_ready = ready_q;
  assign take = lane_chbuf_req_valid & ready_q;

  // Takes are one-hot within a RAM, so an AND-OR picks the request
  always_comb begin
    read_take = '0;
    read_half = '0;
    read_addr = '0;
    for (int ram = 0; ram < RAMS; ram++) begin
      for (int lane = 0; lane < RAM_LANES; lane++) begin
        if (take[ram*RAM_LANES+lane]) begin
          read_take[ram] = 1'b1;
          read_half[ram] = read_half[ram] | lane_chbuf_req_half[ram*RAM_LANES+lane];
          read_addr[ram] = read_addr[ram] | (ADDR_W'(lane * WINDOW_WORDS)
              + ADDR_W'(lane_chbuf_req_word[ram*RAM_LANES+lane]));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_s1 <= 1'b0;
      read_valid_s1 <= '0;
      read_valid_s2 <= '0;
    end else begin
      fill_valid_s1 <= rdma_chbuf_fill_valid;
      read_valid_s1 <= read_take;
      read_valid_s2 <= read_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (rdma_chbuf_fill_valid) begin
      fill_s1 <= rdma_chbuf_fill;
    end
  end

  for (genvar ram = 0; ram < RAMS; ram++) begin : g_read
    logic              half_s1;
    logic [ADDR_W-1:0] addr_s1;
    logic [SLOT_W-1:0] slot_s1;
    logic              half_s2;
    logic [SLOT_W-1:0] slot_s2;

    always_ff @(posedge clk) begin
      if (read_take[ram]) begin
        half_s1 <= read_half[ram];
        addr_s1 <= read_addr[ram];
        slot_s1 <= slot_q;
      end
    end

    always_ff @(posedge clk) begin
      if (read_valid_s1[ram]) begin
        half_s2 <= half_s1;
        slot_s2 <= slot_s1;
      end
    end

    assign read_half_s1[ram] = half_s1;
    assign read_addr_s1[ram] = addr_s1;
    assign read_half_s2[ram] = half_s2;
    assign read_slot_s2[ram] = slot_s2;
  end

  // RAMs. A fill wins over a lane read of the same RAM, which the sequencer never lets happen.
  for (genvar half = 0; half < HALVES; half++) begin : g_half
    for (genvar ram = 0; ram < RAMS; ram++) begin : g_ram
      logic fill_hit;
      logic read_hit;

      assign fill_hit = fill_valid_s1 && fill_s1.half == half[0]
          && fill_s1.ram == RAM_INDEX_W'(ram);
      assign read_hit = read_valid_s1[ram] && read_half_s1[ram] == half[0];

      pst_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(CHBUF_WORD_W)
      ) u_ram (
          .clk       (clk),
          .ram_enable(fill_hit || read_hit),
          .ram_write (fill_hit),
          .ram_addr  (fill_hit ? ADDR_W'(fill_s1.addr) : read_addr_s1[ram]),
          .ram_wdata (fill_s1.data),
          .ram_rdata (ram_rdata[half][ram])
      );
    end
  end

  // Response bus per RAM, held between reads
  for (genvar ram = 0; ram < RAMS; ram++) begin : g_response
    logic [CHBUF_WORD_W-1:0] data_q;
    logic [   RAM_LANES-1:0] valid_q;

    always_ff @(posedge clk) begin
      if (read_valid_s2[ram]) begin
        data_q <= read_half_s2[ram] ? ram_rdata[1][ram] : ram_rdata[0][ram];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        for (int lane = 0; lane < RAM_LANES; lane++) begin
          valid_q[lane] <= read_valid_s2[ram] && read_slot_s2[ram] == SLOT_W'(lane);
        end
      end
    end

    assign rsp_data[ram] = data_q;
    assign rsp_valid[ram*RAM_LANES+:RAM_LANES] = valid_q;
  end

  assign chbuf_lane_rsp_valid = rsp_valid;
  assign chbuf_lane_rsp_data  = rsp_data;

endmodule
