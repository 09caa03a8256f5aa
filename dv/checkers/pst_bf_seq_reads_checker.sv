// Completion of pst_bf_seq against the lanes' word reads, bound to the top where both are seen
module pst_bf_seq_reads_checker #(
    parameter int unsigned ELEMENTS = pst_bf_pkg::ELEMENTS
) (
    input logic                clk,
    input logic                rst_n,
    input logic                seq_csr_done,
    input logic [ELEMENTS-1:0] lane_chbuf_req_valid,
    input logic [ELEMENTS-1:0] chbuf_lane_req_ready,
    input logic [ELEMENTS-1:0] chbuf_lane_rsp_valid
);

  // Reads taken minus responses, up to the cycle before
  int reads_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q <= 0;
    end else begin
      reads_open_q <= reads_open_q + $countones(lane_chbuf_req_valid & chbuf_lane_req_ready)
                    - $countones(chbuf_lane_rsp_valid);
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  a_reads_open_range :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open_q >= 0)
  else $error("pst_bf_seq_reads: more word responses than reads");

  // The lanes clear their record of reads in flight at the next job's start, so a word of the
  // stopped job must be back, and no request of it waiting, when its completion is posted.
  a_done_reads_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_csr_done |-> reads_open_q == 0 && lane_chbuf_req_valid == '0)
  else
    $error(
        "pst_bf_seq_reads: completion posted with %0d word reads open and requests %b",
        reads_open_q, lane_chbuf_req_valid
    );

  /* verilator lint_on SYNCASYNCNET */

endmodule
