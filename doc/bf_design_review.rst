Beamformer design review
========================

The beamformer's plan was reviewed before design work by a reader who had only the requirements
and the plan. The reader worked concrete cases through it in normal operation, at the limits, on
errors and mode changes, and against the budgets, and reported the faults that could be shown.
Findings 7 and 8 come from a later review of the change to the array distribution. Each finding is
kept here with its fix and the test or run that covers it. Case names refer to
``dv/tests/cases/bf``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Job A is pushed with a ±10° angle table and z_0 = 32 while job X runs. Software then writes
       ±20° and z_0 = 4 for a job B, whose push is refused. When X finishes, A copies the new set
       at its start and runs at the wrong angles with an unchecked z_0 = 4, where the distance
       walk's step changes by +3 (367, 388, 409, 433 in 1/64 sample) and every later delay of that
       pair is wrong.
     - major
     - Each queue entry holds a checked copy of the job parameters, the geometry and both tables,
       taken at the push. The push checks the whole set, including the angle range.
     - Cases ``tables_rewritten`` (four queued jobs, each bit-exact with its own set while the
       registers are rewritten), ``collide_write_after_push`` (a geometry or table write in the
       access right after each push), ``refused_pushes`` (each invalid field refused with
       ``apb_pslverr``) and ``address_top_refused`` (records or frame past 2^40)
   * - 2
     - Five jobs are pushed (four queued and one running) and the interrupt is served late. The
       fifth completion, possibly a read error, finds the 4-entry completion queue full and is
       lost or overwrites an entry.
     - major
     - A job starts only when a completion entry is free. A status bit shows the wait, the job
       queue stays full and further pushes are refused.
     - Cases ``completions_unread`` and ``collide_push_start`` (a push refused to a full queue in
       the cycle the waiting job leaves it), the assertion in ``pst_bf_csr_checker`` that nothing
       is written to a full completion queue, on in every top-level case, and its proof by
       induction at the proof size (``formal/bf_csr``, task ``queues``)
   * - 3
     - N = 1: angle 0 is both first and last. As first it only writes P and the write manager never
       gets data, so the job hangs. As last it reads stale sums from the previous band, job or
       reset.
     - major
     - Read A when a ≠ 0, write A when a ≠ N - 1, output when a = N - 1, decoded on their own. A
       one-angle job rounds P with no accumulator access.
     - Cases ``small_one_angle`` and ``full_one_angle``, and the modes of the ``sum`` unit test
       with 1, 2, 3 and 8 angles. The proof ``formal/bf_sum_acc`` takes every group's read and
       write flags free, so it covers the flag patterns of one- and two-angle jobs. The decode of
       the flags from the angle index is checked in simulation only.
   * - 4
     - Registering every second adder-tree level puts a 29-bit and a 30-bit carry-propagate add in
       series, about 2.25 ns against 1.74 ns at the slow corner.
     - major
     - Carry-save trees with about two 4:2 compressor levels per stage and one 31-bit
       carry-propagate add at the root in a stage of its own.
     - ``make bf-synth`` at full size, worst paths
   * - 5
     - Throughput geometry, band 0, 0°: line 0 and element 127 at k = 255 have D = 459.7, beyond
       the window 48 to 415, with a weight index of 160 (weight zero). Hundreds of such pairs set
       the overflow flag and saturate its count on every correct frame, so a window that is really
       too short cannot be told apart. A masked line at -20° can also read word -1.
     - minor
     - Only unmasked pairs with a nonzero weight are counted and can overflow. The lane's words
       follow the unmasked lines and are clamped to the loaded window. The model applies the same
       rule.
     - Cases ``throughput`` (no overflow), ``geom_window_short`` (W one word too short, the flag
       and the model's count) and ``geom_partial_group_20`` (a partial last group at ±20°)
   * - 6
     - At 512 seeds in 256 cycles the last lane gets its seeds near cycle 255 and then needs 2 to 3
       words from a RAM shared by 8 lanes, about 12 to 26 cycles per group change, 23,000 to
       50,000 cycles per frame, which can push the total past the 90 % utilization bound.
     - minor
     - Eight root units, seeds done after about 150 cycles and sent in an order that serves every
       RAM's lanes early, and the next group's first words fetched before it starts.
     - Case ``throughput``, which prints the cycles per frame and the lane utilization over four
       consecutive frames
   * - 7
     - Review of the array distribution change. N = 3, L = 8, one band: angle 0's second group ends
       at cycle T and a late window load starts angle 1's first group at T + 2. Depth 254 of angle 0
       and depth 0 of angle 1 are both even and meet on the same accumulator banks, one written and
       one read in the same cycle, so one access of a single-port macro is lost.
     - major
     - The accumulator already holds such a write for one cycle in a holding register, and
       consecutive reads alternate parity, so it always leaves in the next cycle. The architecture
       now states the rule.
     - Proof ``formal/bf_sum_acc`` (every read returns the sum last written to its pixel, with group
       starts at free cycles, so any gap between groups), and the sum unit's bound checker in every
       top-level case and the sum unit test
   * - 8
     - Review of the array distribution change. The per-group job copy holds only the window length
       and the weight table. If a lane formed F \|DX\| from ``FNUM``, ``ELEM_PITCH``, ``X0`` and
       ``LINE_PITCH`` of its job port, it would read zeros and weight every pair with entry 0.
     - minor
     - None needed in the RTL: the seed unit delivers F \|DX\| with each seed (``aperture`` in
       ``bf_seed_t``), and the lane reads no other job field. The architecture now says so.
     - Cases ``tables_rewritten`` (random weight tables, jobs run at F of 1.0 to 2.75, while the
       F = 7.0 of its last register set is only loaded and never run),
       ``geom_window_formula_lateral`` (F = 4.0) and ``throughput`` (F = 1.5), bit-exact against
       the model
