Beamformer test plan
====================

The beamformer's top-level testbench drives ``pst_bf_top`` through its ports only. An APB driver
plays the software, a behavioural AXI4 memory serves the channel data and takes the frames, and
the reference model, written from the interface specification, gives every output word and every
completion. The port checker ``pst_bf_top_checker`` and every unit checker are compiled with it,
so all assertions are on in every top-level run.

Testbench
---------

A case is a JSON file in ``dv/tests/cases/bf``. ``dv/model/bf_gen.py`` turns it into the memory
image (``memory.hex``), a script of APB and memory commands (``script.txt``) and the expected
frames and completions, and the testbench (top module ``tb_bf_top``) runs the script from the
folder given by ``+dir=``. It writes the completions it popped, timing marks, the lane
utilization and dumps of the output regions, and ``dv/model/bf_check.py`` compares them with the
model. The generator fills every output region with a pattern that no output word can take, so a
word written in the wrong place or not written shows.

.. list-table:: Testbench parts
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/bf/tb/tb_bf_top.sv``
     - Clock, reset, the design, the script interpreter, watchdog and dumps
   * - ``dv/bf/tb/pst_bf_tb_apb_driver.sv``
     - APB requester with write, refused write, read-and-compare and poll
   * - ``dv/bf/tb/pst_bf_tb_axi_memory.sv``
     - AXI4 subordinate with read and write latency, random stalls on every channel, error
       injection by address and reset
   * - ``dv/checkers/pst_bf_top_checker.sv``
     - Port assertions and the lane utilization counter
   * - ``dv/model/pst_bf_model.py``
     - Reference model: push checks, bit-exact frame and completion, double-precision
       delay-and-sum
   * - ``dv/model/bf_channels.py``
     - Channel data from point targets and scatterers with a Gaussian-windowed pulse at four
       samples per period, exact transmit and receive paths, 12-bit quantization

Unit testbenches
----------------

Only the two hardest units have testbenches of their own. ``dv/bf/unit/lane`` runs one lane
against its own seeds, a channel buffer model and the specification's formulas, and compares the
lane's receive distance with (isqrt(RT) + 1) >> 1 at every depth over the whole allowed geometry at
full width, including z_0 of exactly 16 samples and the largest lateral offset. ``dv/bf/unit/sum``
checks the accumulator banking and the three modes with 1 to 8 angles, short bands, partial
groups, gaps between tokens, the angle interlock at its minimum, every output shift and saturation
both ways, at the reduced size and at the full size.

Cases
-----

.. list-table::
   :header-rows: 1

   * - Case
     - What it shows
   * - ``throughput``
     - Four frames of the throughput geometry back to back, 200-cycle read latency, 25 % stalls:
       cycles per frame, lane utilization, no overflow, every word
   * - ``full_one_angle``, ``full_eight_angles``
     - Full 192 x 2,048 frames with 1 and 8 angles, the one-angle frame also against the
       double-precision delay-and-sum and its point targets
   * - ``small_one_line``, ``small_partial_group``, ``small_short_band``, ``small_s16``,
       ``small_one_angle``
     - One line, a partial last group, a short last band, S = 16, one-angle jobs
   * - ``geom_steer_plus20``, ``geom_steer_minus20``, ``geom_limits``
     - Steering at ±20°, F = 1, z_0 = 16, the largest line pitch
   * - ``geom_record_ends``, ``geom_partial_group_20``, ``geom_window_short``
     - Windows that run off either end of the record, a partial group at ±20°, and a window one
       word too short with the overflow flag and the model's count
   * - ``geom_far_lateral``
     - Lines about 1,000 samples to one side at -20°, -10° and +15° with the tightest window that
       has no overflow, so that the window start must be exact
   * - ``accuracy_targets``
     - Point targets and scatterers: envelope peaks within one sample and one line, and the RMS
       difference from the double-precision delay-and-sum within 1 % of the peak
   * - ``error_read_mid_band``, ``error_read_first_window``, ``error_write``, ``error_abort``
     - Each error or abort, then a queued job that runs clean and bit-exact
   * - ``refused_pushes``, ``tables_rewritten``, ``completions_unread``
     - Each push check, tables and geometry rewritten under queued jobs, and completions left
       unread with more jobs than entries
   * - ``reset_traffic``
     - Reset in the middle of a job, register reset values and an APB access in the first cycle
       after reset
   * - ``backpressure``
     - Stalls on every channel, 200-cycle read latency and slow write responses over several bands
       and angles
   * - ``write_backpressure``
     - Writes so slow (90 % stalls, 400-cycle responses) that both transpose buffers fill and the
       sequencer must hold groups of the last angle until a buffer is free

Every case runs in Verilator and in the simulator, except the full frames and the throughput case,
which run in Verilator only, because the targets are measured there and each takes far longer than
the other cases.
