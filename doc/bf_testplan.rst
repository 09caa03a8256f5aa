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
utilization, every read and write address with the posted completions between them, and dumps of
the output regions, and ``dv/model/bf_check.py`` compares them with the model. The generator fills
every output region with a pattern that no output word can take, so a word written in the wrong
place or not written shows.

A case that lists ``traffic`` among its checks also has its addresses checked job by job against
the traffic rules of the interface specification. The model lists every 32-byte word a job reads,
band by band, angle by angle and element by element, leaving out the words outside the record, and
every write burst, band by band and line by line, each segment cut at 256-byte boundaries. The
addresses between two posted completions must be exactly these for a job that completes done, and
a prefix of them for a job that ends in error or abort. A read outside the record, a word read
twice or out of order, or a segment written out of turn then fails the case even where the output
is right.

A case that lists ``accuracy`` also measures its point targets in the output frame. We take the
analytic signal of every line along depth, find the largest envelope value within 6 lines and 12
samples of each target, and refine it on each axis by a parabola through it and its two neighbours
(not on the frame's edge). Each peak must lie within 1 line and 1 sample of its target, and the
RMS difference between the frame and the double-precision delay-and-sum must be at most 1 % of
the latter's peak. The checker prints every target's offset and the worst of the case.

The design starts from a random state. The testbench takes ``rst_n`` low at time 1, so every
asynchronous reset sees an edge, holds it for 8 clock edges and turns the assertions on after the
first of them. A case with ``clocked_start`` in its testbench settings starts its script with
``clocked_start N`` instead. The clock then runs with ``rst_n`` high for N edges before the same
reset, the assertions are turned on at its release, and the block is idle for 200 cycles before
the script goes on. The memory takes no handshake and the sequencer probe counts nothing before
the first reset. Every checker takes its state from the reset of the module it is bound to, and
the walk's checker from the lane's reset, because the walk has none.

In every case the testbench also fails a ``COMPLETION``, ``COMPLETION_OVERFLOW`` or
``COMPLETION_SATURATED`` read with a bit set outside its fields, and a new read burst presented
from the second cycle after a read error until the job's completion is posted.

.. list-table:: Testbench parts
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/bf/tb/tb_bf_top.sv``
     - Clock, reset, the design, the script interpreter, watchdog, dumps, port events and aimed
       accesses
   * - ``dv/bf/tb/pst_bf_tb_apb_driver.sv``
     - APB requester with write, refused write, read-and-compare and poll, an access placed in a
       given cycle, an access chained to the one before, and runs of back-to-back transfers
       (each SETUP in the cycle after the ACCESS before). It counts every access's wait states
       and fails one that waits longer than the specification allows.
   * - ``dv/bf/tb/pst_bf_tb_axi_memory.sv``
     - AXI4 subordinate with read and write latency, random stalls on every channel, any channel
       held off for a given number of cycles, error injection by address, a write response held
       until released, and reset
   * - ``dv/bf/tb/pst_bf_tb_cover.sv``
     - Cover points on the ports and on the testbench's own copy of the job registers
   * - ``dv/checkers/pst_bf_top_checker.sv``
     - Port assertions and the lane utilization counter
   * - ``dv/checkers/pst_bf_seq_reads_checker.sv``
     - Lane word reads taken and answered across the top, and no completion posted while one is
       open or waiting
   * - ``dv/model/pst_bf_model.py``
     - Reference model: push checks, bit-exact frame and completion, double-precision
       delay-and-sum, for the full or a reduced build
   * - ``dv/model/bf_channels.py``
     - Channel data from point targets and scatterers with a Gaussian-windowed pulse (by
       default four samples per period and a width of two samples), exact transmit and receive
       paths, 12-bit quantization

Reduced build
-------------

Most cases run on a build with 16 elements, which compiles and runs several times faster than the
full one. ``tb_bf_top`` takes the parameters of ``pst_bf_top`` (``ELEMENTS``, ``BAND_SAMPLES``,
``WINDOW_WORDS``, ``MAX_LINES`` and ``MAX_SAMPLES``, full values by default) and hands them to the
design, and the generator and the checker take the same build as ``--sizes "ELEMENTS=16"``. The
model then uses E = 16 in the geometry, the push checks and ``CONFIG``. The checker refuses
expected results that were generated for another build.

A case that measures a target of the full size carries ``"size": "full"`` and runs in Verilator
only, on the full build. Every other case runs on the reduced build in Verilator and in the
simulator.

The unit tests and the reduced cases run in both simulators for the same reason as the tracker's.
Verilator is two-state and randomizes X values, and the simulator keeps the testbench in four
states, starts the design from a random state and schedules events its own way, so each catches
faults that the other can hide. The full-size cases measure figures of the full build and run in
Verilator alone, on the model built for run time. The reduced model and the unit models of ``make
test`` are built with coverage, and ``make coverage`` merges the data of those runs.

.. list-table:: Cases on the full build
   :header-rows: 1

   * - Case
     - Reason
   * - ``throughput``
     - Cycles per frame and lane utilization are targets of the full build
   * - ``full_one_angle``, ``full_eight_angles``
     - Full 192 x 2,048 frames, against the double-precision delay-and-sum and with eight angles
   * - ``accuracy_targets``
     - Point-target accuracy of the full 128-element aperture
   * - ``accuracy_shallow``
     - At a 1-sample element pitch the apertures of its targets need more than 16 elements
   * - ``geom_far_lateral``
     - Lines 1,000 samples to one side have nonzero weights only under a 128-element array

Aimed accesses
--------------

The collision cases need an APB access in the very cycle of an event inside the block. An access
takes effect at the edge that ends its setup phase, so "an access in cycle X" below means that
its setup phase is sampled at the end of X. The testbench reaches such a cycle through events at
the ports whose cycle relations the specification fixes.

* The memory holds back the write response of a job's last burst (the generator knows its address
  from the write traffic rule) and releases it so that its handshake falls in a cycle Y chosen a
  few cycles ahead. The access is then placed at Y plus an offset.
* The completion is posted a fixed number of cycles K after the last write response. The case
  measures K once (``calibrate_post``) from ``irq``: with only the completion cause enabled and an
  empty completion queue, ``irq`` rises two cycles after the posting cycle, because
  ``IRQ_STATUS`` follows the queue from the posting edge and ``irq`` is registered on the
  previous cycle's values. The same rise then shows that a later aim hit the posting cycle
  (``expect_post``).
* The specification lets the next job start in the cycle after the completion is posted, and a
  job starts in the cycle after its start condition holds. A job that waits in the queue when the
  completion before it is posted in X therefore meets its start condition in X and leaves the
  queue at the edge that ends X, and a job pushed in X meets it in X + 1. A job's first AR comes a
  fixed number of cycles after its start condition, measured once by a push to an idle block
  (``calibrate_start``), so the first AR shows the cycle in which a job started.

* For a read error the memory holds the read data channel off from before the job's first beat,
  or from the first beat of a chosen load on, with the error armed on that beat, and ends the hold
  so that the beat's handshake falls in Y. A held write response can be released in the same Y.

* An access can also be aimed at the read data. The testbench counts the R beats from a push, and
  the generator knows from the read traffic rule which beat ends each window load, so an abort, a
  released write response or the end of a hold on R can be placed a given number of cycles after
  that beat (steps ``after_reads`` and ``at``). A case that relies on beats coming back to back
  checks their spacing with ``gap``.

Each aimed case fails when its aim misses: the testbench checks that the held response went out
in cycle Y and that the setup phase lay where it was aimed, and ``expect_post`` and
``expect_start`` fail when ``irq`` or the first AR come in another cycle.

.. list-table:: Collisions
   :header-rows: 1

   * - Case
     - Requests in one cycle
     - Outcome checked
   * - ``collide_push_start``
     - Push in the cycle the head job leaves the queue, to a full queue and to a queue of three
     - Refused with ``apb_pslverr`` and the sticky bit, then accepted, queue levels 3 after both,
       every job bit-exact
   * - ``collide_completion``
     - Push to an empty queue in the posting cycle
     - Accepted, and the new job starts one cycle later than a waiting one would
   * - ``collide_completion``
     - ``COMPLETION`` read in the posting cycle, with the queue empty and with one entry
     - Zero, or the previous head, and the new entry kept in both
   * - ``collide_completion``
     - Write-one-to-clear of both ``IRQ_STATUS`` bits in the posting cycle, with
       ``push_refused`` set
     - ``push_refused`` cleared and ``completion_pending`` set, since it is read-only
   * - ``collide_abort_finish``
     - Abort one cycle before the last write response, and in the posting cycle
     - Status aborted, and status done with the job's exact counts
   * - ``collide_abort_last_response``
     - Abort in the cycle of the last write response, and one cycle before the posting
     - Status done with the job's exact counts, and the posting not delayed
   * - ``collide_write_after_push``
     - A geometry, angle, weight or window write in the access right after a push, since one APB
       port cannot carry both in one cycle
     - Every job runs with the values its push copied
   * - ``collide_errors``
     - Abort in the cycle of a read error, one cycle before and one after, abort in the cycle of
       a write error on a job's first write response, a read error and a write error in one
       cycle, and ``STATUS`` read in the cycle after a read error and after a write error
     - Read error, aborted and read error, write error, read error, and aborting set in both
       reads. No new read burst is presented from the second cycle after a read error on.
   * - ``apb_back_to_back``
     - Push set up in the posting cycle right after a staging write, to a full queue whose head
       job leaves at the edge that ends that cycle
     - One wait state, and accepted, because the held push takes effect one cycle later.
       ``STATUS`` read right after shows 4 queued jobs and the head job running.
   * - ``apb_back_to_back``
     - ``COMPLETION`` read in the posting cycle with the queue empty, and popped again right after
     - Zero, then the new entry with its counts

Unit testbenches
----------------

Only the two hardest units have testbenches of their own. ``dv/bf/unit/lane`` runs one lane
against its own seeds, a channel buffer model and the specification's formulas, and compares the
lane's receive distance with (isqrt(RT) + 1) >> 1 at every depth over the whole allowed geometry at
full width, including z_0 of exactly 16 samples and the largest lateral offset. ``dv/bf/unit/sum``
runs at one size of its own, 8 elements, 16-sample bands and 8 lines. It checks the accumulator
banking and the three modes with 1, 2, 3, 4, 5 and 8 angles, partial groups, gaps between tokens,
the angle interlock at its minimum, the output shifts 0, 3 to 9, 11, 12 and 23, and saturation both
ways. At 16-sample bands no band can be shorter than the others, so short last bands are left to
the cases.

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
   * - ``angle_counts``
     - Jobs of four to seven angles, and an abort with reads and writes in flight
   * - ``geom_steer_plus20``, ``geom_steer_minus20``, ``geom_limits``
     - Steering at ±20°, F = 1, z_0 = 16, the largest line pitch
   * - ``geom_record_ends``, ``geom_partial_group_20``, ``geom_window_short``
     - Windows that run off either end of the record, a partial group at ±20°, and a window one
       word too short with the overflow flag and the model's count
   * - ``geom_far_lateral``
     - Lines about 1,000 samples to one side at -20°, -10° and +15° with the tightest window that
       has no overflow, so that the window start must be exact
   * - ``geom_window_start_lateral``, ``geom_window_formula_lateral``
     - Lines reaching about 300 samples to the positive side at -20° and -19°, deep enough for the
       16-element array to weight them, so that the last line sets the window start. With the
       tightest window a start one word off in either direction overflows, and with the
       specification's window length a start one word too high overflows in every band.
   * - ``address_top_records``, ``address_top_frame``
     - The last channel record, with the window running past its end, and the output frame each
       ending exactly at 2^40, bit-exact
   * - ``address_top_refused``
     - Pushes whose records or frame pass 2^40 by one unit, or by a sum that wraps in 40 bits, are
       refused and leave the queue empty
   * - ``accuracy_targets``
     - Point targets and scatterers: envelope peaks within one sample and one line, and the RMS
       difference from the double-precision delay-and-sum within 1 % of the peak
   * - ``accuracy_shallow``
     - Five frames of one point target each at z_0 = 16 samples, element and line pitch of 1
       sample, F from 1 to 2 and both weight tables, with a pulse of 0.175 cycle per sample and a
       width of 3.6 samples. Each target lies just above a segment boundary, where the aperture
       steps up, on a line or between lines. Every word is checked against the model. Every
       envelope peak lies more than 1 sample from its target, and one more than 1 line, so the
       case fails and is listed as a known issue.
   * - ``error_read_mid_band``, ``error_read_first_window``, ``error_write``, ``error_abort``
     - Each error or abort, then a queued job that runs clean and bit-exact
   * - ``collide_push_start``, ``collide_completion``, ``collide_abort_finish``,
       ``collide_abort_last_response``, ``collide_write_after_push``, ``collide_errors``
     - Same-cycle requests, as listed under Aimed accesses
   * - ``apb_back_to_back``
     - Accesses set up right after the access phase before, each checked for the wait states
       the specification gives it: writes read back at once (strobes, tables, read-only and
       unmapped addresses), a push right after a staging write with its one wait state and the
       value just written, pushes right after a write below 0x040 or a read with none, a push and
       abort that aborts only the running job, a refused push with ``IRQ_STATUS`` read, cleared
       with ``apb_pstrb[0]`` low and high and read again, pops with ``STATUS`` and the head counts
       read between them, and a push right after a write to an unmapped address at 0x0A0
   * - ``regs_access_rules``
     - Every register word on an idle block: the stored bits and each byte strobe of every
       read-write register, writes to the read-only words and to ``CONTROL`` without its action
       bits, and every unmapped word, each read back. A job loaded one byte at a time, with other
       data in the bytes outside the strobe, then runs bit-exact, and writes to ``COMPLETION`` and
       to the pending bit leave its entry held. Then ``irq`` for each cause alone, both together
       and neither, with each edge that an access makes checked to come exactly two cycles after
       its setup phase, the enables written while a cause is pending, the write-one-to-clear with
       ``apb_pstrb[0]`` low and high, and the completion cause over two entries and their pops
   * - ``abort_moments``
     - An abort in the same write as a push to an idle block (the job completes done), while the
       head job waits for a completion entry (ignored, ``STATUS`` unchanged), right after a push
       that started its job, and during the abort sequence of a read error and of a write error,
       which keep their status
   * - ``error_beats``
     - A read error on the last beat of a burst and on the second beat of the last element's
       word, a write error on the second burst of a segment and on a job's last write response,
       each followed by a clean job
   * - ``abort_held_group``
     - A job of one band, two angles and one group aborted 2 to 44 cycles after the last read beat
       of its second window load, while the lanes read the first words of the group that is then
       held for them, with a job queued each time. The job must complete aborted, the queued job
       must run bit-exact, and no lane may see a response of the aborted job after the next
       job's start.
   * - ``abort_load_end``
     - The same job aborted from four cycles before to one cycle after that last beat, with the
       beats before it checked to come back to back
   * - ``error_held_group``
     - The same moments with an error instead of an abort, each with a job queued: a read error on
       the first beat of the next load, held off until 16 to 44 cycles after the beat, and a
       write error on the held last response of a job's first band, released 4 to 44 cycles after
       the last beat of its last load
   * - ``abort_writes_pending``
     - A read error and a software abort while write responses take 600 cycles, with a job queued
       behind the first and a job pushed to the idle block as soon as the second completion is
       popped, each of which must run bit-exact. The sequencer's checker fails a group, load or
       group command offered between a completion and the next job's start.
   * - ``axi_long_stalls``
     - AR, R, AW, W and B each held off for 3,000 cycles in turn, with a second job queued
   * - ``push_edges``
     - A line pitch one block short of 2S refused for S = 256 and S = 2,048, and accepted at the
       edges: L = 192 with eight angles at both steering limits, W = 512, p_e of 1/64 sample,
       R = 32,768 with the window past the record's end, S = 2,048 with a pitch of exactly 2S,
       and the output shift at 23, and at 0 both saturated and with small unrounded sums. Element
       pitch, angle stride and line pitch near 4 GB spread a job over 64 GB, with its last record
       ending at 2^40 and one unit past it refused, and one line 2 GB below 2^40 with a 4 GB
       pitch is accepted, because only L - 1 pitches count. The generator lays such records out
       and dumps such lines one by one.
   * - ``geom_extremes``
     - z_0 at its largest with S = 2,048 and lines 900 samples to the side, the largest element
       pitch, time offsets at both ends of their field so that two windows read nothing, a weight
       table of 4,095, 0 and 1, and z_0 = 16 with the largest F-number
   * - ``refused_pushes``, ``tables_rewritten``, ``completions_unread``
     - Each push check, tables and geometry rewritten under queued jobs, and completions left
       unread with more jobs than entries
   * - ``reset_traffic``
     - Reset in the middle of a job, register reset values and an APB access in the first cycle
       after reset
   * - ``reset_in_flight``
     - Reset with read bursts in flight, with write bursts in flight, and with a full completion
       queue and a waiting job. Each time the first access after ``rst_n`` rises writes a
       register of the next job, which is pushed right after and runs bit-exact.
   * - ``reset_clocked_start``
     - The clock runs from the random start state with ``rst_n`` high for three edges
       (``clocked_start``) before the power-on reset. The assertions are on from the reset's
       release, the block is idle for 200 cycles, and then a job of two angles must run bit-exact
       with its traffic checked. Every checker must take its state from the reset, so a flag or
       a copy that kept what the random state gave it fails here.
   * - ``backpressure``
     - Stalls on every channel, 200-cycle read latency and slow write responses over three bands
       (the last one short) and two angles
   * - ``write_backpressure``
     - Writes so slow (90 % stalls, 400-cycle responses) that both transpose buffers fill and the
       sequencer must hold groups of the last angle until a buffer is free

Cover points
------------

``pst_bf_tb_cover`` watches the ports and keeps its own copy of the job registers written over
APB, so a push that is accepted is seen with its angle count, line count and angle table. Its
cover statements are named ``c_bf_*`` and counted by ``make coverage`` like the tracker's.

.. list-table::
   :header-rows: 1

   * - Cover points
     - Event
     - Cases
   * - ``c_bf_angles_1`` to ``c_bf_angles_8``
     - A push accepted with 1 to 8 angles
     - ``small_one_angle``, ``small_one_line``, ``geom_limits``, ``angle_counts``,
       ``tables_rewritten``
   * - ``c_bf_steer_plus_limit``, ``c_bf_steer_minus_limit``
     - A push with an angle of sin θ = +11,207 or -11,207
     - ``geom_steer_plus20``, ``geom_steer_minus20``, ``geom_limits``
   * - ``c_bf_partial_group``
     - A push with L not a multiple of 4
     - ``small_partial_group``, ``geom_partial_group_20``
   * - ``c_bf_window_overflow``, ``c_bf_saturated``
     - A completion with the overflow flag, a nonzero saturated count
     - ``geom_window_short``, ``small_s16``, ``small_partial_group``
   * - ``c_bf_status_read_error``, ``c_bf_status_write_error``, ``c_bf_status_aborted``,
       ``c_bf_rresp_error``, ``c_bf_bresp_error``, ``c_bf_push_refused``
     - Each error at its port and in the completion, and a refused push
     - ``error_read_mid_band``, ``error_read_first_window``, ``error_write``, ``error_abort``,
       ``refused_pushes``
   * - ``c_bf_abort_reading``, ``c_bf_abort_writing``, ``c_bf_abort_reading_writing``,
       ``c_bf_abort_on_last_response``, ``c_bf_abort_no_job``, ``c_bf_abort_with_push``
     - An abort with only reads, only writes or both in flight, in the cycle of the last write
       response, with no job, and together with a push
     - ``collide_abort_finish``, ``collide_abort_last_response``, ``angle_counts``,
       ``error_abort``
   * - ``c_bf_job_queue_full``, ``c_bf_job_queue_empty_busy``, ``c_bf_completion_queue_full``,
       ``c_bf_completion_queue_empty``, ``c_bf_job_waiting``
     - ``STATUS`` read with each queue full or empty, a ``COMPLETION`` read of an empty queue, a
       job waiting for a completion entry
     - ``completions_unread``, ``collide_push_start``, ``reset_in_flight``, ``small_one_line``
   * - ``c_bf_writes_stalled_reads_in_flight``
     - AW or W stalled while read bursts are outstanding
     - ``backpressure``
   * - ``c_bf_read_ends_at_top``, ``c_bf_write_ends_at_top``
     - A read or write burst that ends exactly at 2^40
     - ``address_top_records``, ``address_top_frame``
   * - ``c_bf_reset_reads_in_flight``, ``c_bf_reset_writes_in_flight``,
       ``c_bf_access_at_release``
     - Reset with reads or writes outstanding, an access in the cycle ``rst_n`` rises
     - ``reset_in_flight``, ``reset_traffic``
   * - ``c_bf_write_after_push``, ``c_bf_irq``
     - A write in the access right after a push, an ``irq`` rise
     - ``collide_write_after_push``, ``completions_unread``
