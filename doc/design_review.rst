Design review
=============

The architecture was reviewed before design work by readers who had only the requirements and the
plan. They worked concrete cases through it and reported the faults they could show. Each finding
is kept here with its fix and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Flat lateral peak with NCC 0.900, 0.910 and 0.905 (D = 0.015). A lane that is only within
       2 LSB of Q1.15 may err by 2 LSB on each value, and the fit then misses the displacement
       bound by 0.0055 against 0.0039 sample.
     - major
     - Lane value in Q2.20 within 2^-19 of the exact NCC, a divider of 15 quotient bits, and the
       error budget with its curvature floor stated in the specification. Points below the floor
       are listed by the accuracy check, never dropped.
     - The flat point of the ``normpeak`` unit test (NCC 0.900, 0.910 and 0.905 at b = -1, 0 and
       +1), whose record is checked against the model, whose fit the generator asserts to be
       within 1/256 line of the double-precision fit, and the unit test's lane accuracy sweep.
       Case ``corner_flat_lateral``, whose lateral NCC is equal on all seven rows (D = 0, fit
       skipped), and the accuracy check of the cases ``accuracy``, ``corner_flat_lateral`` and
       ``speckle_shifts`` (``make test``)
   * - 2
     - Windows scaled by 3 give the same exact NCC but different table entries, so the tie splits
       and the argmax picks (0, 2) instead of (0, 0). Separate lobes within 2^-19 of each other
       can also pick a different peak from a double model.
     - major
     - The lane value is the block's NCC and is defined bit-exactly. Normalization shifts are
       even, so power-of-two scaled windows give equal lane values. The double-precision check
       fits around the bit-exact model's integer peak.
     - Case ``corner_ties`` with identical, power-of-two scaled and 3x scaled windows (``make test``), and the tie and 3x cases of the ``normpeak`` unit test
   * - 3
     - Search frame equal to the reference frame. The lane rounds to exactly 1.0, which wraps to
       -1.0 in a Q1.19 lane and loses the argmax.
     - major
     - The lane has an integer bit and is limited to [-1, +1]. The record saturates at 0x7FFF.
     - Cases ``corner_identical`` and ``corner_fullscale`` (``make test``)
   * - 4
     - Abort while the write address is offered and AWREADY is low. Dropping the burst lowers
       AWVALID before READY, and data sent ahead of its address would pair with the next job's
       address.
     - major
     - A burst is issued from the cycle its AWVALID rises and its data never starts earlier. An
       abort completes the address, every data beat through WLAST and the response.
     - Case ``err_awready_low`` followed by a clean job checked record for record (``make test``), the abort cases of the ``wdma`` unit test, and the AXI handshake assertions of the port and unit checkers
   * - 5
     - Read and write error responses in the same cycle. A first-error rule decides nothing, so
       the model and the design may post different status codes.
     - minor
     - A read error wins a same-cycle collision.
     - Case ``err_read_write_same_cycle`` (``make test``)
   * - 6
     - At job start the whole window (search lines 0 to 7, reference 0 to 4, 176 bursts) is
       requested at once, so search line 5 is complete after about 2,816 beats rather than 2,304.
     - minor
     - Job start budget restated at about 5,100 cycles, about 743,200 per frame pair.
     - Case ``throughput_full``, which prints the cycles per frame pair averaged over four
       full-size frame pairs (``make test``)
   * - 7
     - 737,280 / 821,000 is 89.8 %, so a run between 819,201 and 821,000 cycles meets the cycle
       figure but not the 90 % utilization figure.
     - minor
     - Both figures are checked: at most 821,000 cycles, and at least 90 % utilization, which is
       at most 819,200 cycles.
     - Case ``throughput_full`` prints and checks both figures (``make test``)
   * - 8
     - The corr and wstat drain buffers (6,510 and 10,416 bits per array) exceed 4,096 bits but load
       in one cycle, so no macro can hold them.
     - minor
     - They are parallel-load shift chains in flip-flops with no addressing. Addressed arrays over
       4,096 bits, such as the peak unit's store of lane values, sit behind the RAM wrapper.
     - ``make synth``, whose summary counts the inferred memories over 4,096 bits and which fails
       on any. The RAM macros are listed in its cell report, not in the summary.
   * - 9
     - The RMS axial target depends on the test pulse: about 0.039 sample at 4 samples per period
       and about 0.24 at 3.
     - minor
     - The specification fixes the speckle pulse at 3.5 MHz sampled at 20 MHz (5.7 samples per
       period).
     - Case ``speckle_shifts``, RMS axial error 0.021 sample (``make test``)
