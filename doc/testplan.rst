Pomfret-STE test plan
=====================

The top-level testbench drives ``pst_top`` through its ports only. An APB driver plays the
software, a behavioural AXI4 memory serves the frames and takes the records, and a scoreboard
compares every record with the reference model. The bound checker ``pst_top_checker`` holds the
port protocol assertions, and every unit checker is compiled with it, so all assertions are on in
every top-level run.

Testbench
---------

A case is described by a JSON file in ``dv/tests/cases``. The model turns it into ``memory.hex``,
``jobs.txt``, ``expected.txt`` and ``tb.cfg``, and the testbench (top module ``tb_top``) reads them
from the folder given by ``+dir=``. It writes ``actual.txt`` and ``figures.txt`` into the same
folder, prints ``PASS <case>`` and stops with ``$fatal`` at the first mismatch. The message names
the job, the record index, the address, the expected value and the value seen. The generator
refuses a case in which a job's records would overwrite a frame line that any job reads, because
the model works from the frames as generated.

.. list-table:: Testbench parts
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tb/tb_top.sv``
     - Clock, reset, the job pusher and completion collector, register and irq checks, watchdog
   * - ``dv/tb/pst_tb_harness.svh``
     - Port signals, the design and its bus partners, included by ``tb_top`` and by the netlist
       testbenches ``tb_gate`` and ``tb_reset``
   * - ``dv/tb/pst_tb_pkg.sv``
     - Case file readers, sparse memory image, job bookkeeping and scoreboard
   * - ``dv/tb/pst_tb_apb_driver.sv``
     - APB requester with write, read, read-and-compare, push and pop tasks
   * - ``dv/tb/pst_tb_axi_memory.sv``
     - AXI4 subordinate with read latency, random stalls, interleave and error injection
   * - ``dv/tb/tb_cover.sv``
     - Cover properties on the ports
   * - ``dv/checkers/pst_top_checker.sv``
     - Port assertions, bound by ``dv/checkers/pst_top_bind.sv`` to the RTL and to a netlist
   * - ``dv/checkers/pst_latency_checker.sv``
     - Record latency and dispatch gap, without the cycles in which the memory is past its timing
       bounds, bound to internal nets of the RTL by ``dv/checkers/pst_latency_bind.sv``

Jobs are pushed in file order, writing only the staging registers that changed since the last
push, so the retention of staging values is exercised on every case. A job the model expects to
run waits for queue space when eight accepted pushes are still outstanding. A job the model
expects to be refused is pushed at once and must see ``apb_pslverr``. This matches the model, which
predicts a refusal for a full queue by assuming back-to-back pushes while the first job runs.

Completions are collected on ``irq``. The completion cause is always enabled, and ``LEVELS`` is
polled every 256 cycles as a fallback. Each round reads ``LEVELS``, pops that many entries and
compares tag and status with the accepted jobs in push order. The cycles from a job's start to
its completion go to ``figures.txt`` as ``cycles_job<n>`` (``n`` in decimal). A job starts at its
push, or at the previous completion when it was queued. ``cycles_total`` runs from the first push
to the last completion, and it is what the throughput check divides by the number of full jobs.

Memory and scoreboard
---------------------

The memory holds 128-bit words in an associative array. Read beats of the two IDs interleave beat
by beat when both have data, unless ``interleave`` is 0, and data stays in order within an ID.
Each channel holds VALID or READY low on a random ``stall_percent`` share of cycles. Write data
is accepted before its address and paired in order. An error response is SLVERR unless the case
gives EXOKAY or DECERR, and it falls on one beat, or on that beat and every later beat of its burst.

Each read or write burst is given to the oldest queued or running job whose frame (by ID) or
output range contains its address. A job stops taking read bursts of a stream once it has read the
whole frame, and write bursts once it has issued all its blocks. It also stops taking either a
few cycles after its first error, because an aborting job issues no new bursts. The scoreboard then
checks the following:

* every read burst starts on a 256-byte offset of a line inside the frame and has the expected
  length, and every beat of every line of both frames is read exactly once;
* each stream's bursts come in line order, and those of one line in address order;
* every write burst covers one 256-byte block of the output with the expected beat count, and
  each block is issued once and in raster order;
* every record of a job with status 0 is written exactly once with the model's value, nothing is
  written outside the output ranges, and an odd record count leaves only the upper half of the
  last beat unwritten (the check script also compares each record that an aborted or abandoned
  job wrote with the model);
* at each completion no read burst or write response of the job is outstanding;
* after an error response no read or write address is offered for the first time more than two
  cycles later, until ``csr_unit_start`` of the next job;
* ``axi_awvalid`` is low in the cycle after each write address handshake.

Features and checks
-------------------

Every item of the test plan has a case that checks it and a cover point that shows the case
reached it. The cover points are defined in ``dv/tb/tb_cover.sv`` (see below). Where an item is a
figure rather than an event, the check script's figure stands in for the cover point.

.. list-table::
   :header-rows: 1
   :widths: 16 34 24 26

   * - Feature
     - Check
     - Cases
     - Cover points
   * - Records, NCC, fit, flags
     - Scoreboard against ``expected.txt``, accuracy figures in the check script
     - ``small_*``, ``corner_*``, ``accuracy``, ``speckle_shifts``
     - ``c_edge_axial_plus``, ``c_zero_energy``, ``c_ncc_saturated``
   * - Constant and all-zero regions
     - Zero-energy flag, peak (0, 0) and no fit, bit-exact
     - ``corner_zero_constant``, ``cov_write_stall``
     - ``c_zero_energy``
   * - Peaks on the search edge
     - Edge flags and integer displacement on each axis and both, bit-exact
     - ``corner_edges``
     - ``c_edge_axial_plus``, ``c_edge_axial_minus``, ``c_edge_lateral_plus``,
       ``c_edge_lateral_minus``
   * - Exact NCC ties
     - Tie rule on identical and power-of-two scaled copies, flat lateral peaks
     - ``corner_ties``, ``corner_flat_lateral``
     - ``c_tie_abs_b``, ``c_tie_abs_a``, ``c_tie_sign_b``, ``c_tie_sign_a``
   * - Full-scale samples
     - Frames of +2,047 and -2,047, of +2,047 and -2,048, constant extremes, identical frames
       saturating the NCC at 0x7FFF
     - ``corner_fullscale``, ``corner_identical``
     - ``c_ncc_saturated``
   * - Odd record count
     - Strobe 00FF on the last beat, upper half never written
     - ``small_l1_s16``, ``small_sizes``, ``stalls_all_channels``
     - ``c_odd_last_beat``
   * - Memory traffic
     - Per-burst and per-line read accounting, block accounting on writes, the memory's request
       checks
     - every case
     - ``c_reads_eight``, ``c_read_interleave``
   * - Addresses
     - Frames and records across 4 GB boundaries, a 1 GB pitch, records just below the top of
       the 40-bit space, frames above 4 GB, the largest pitch (0xFFFF_FF00) on 72 lines, a frame
       that ends exactly at the top of the 40-bit space, records across 2^39
     - ``frames_high_address``, ``jobs_back_to_back``, ``frames_top_address``
     - ``c_read_crosses_4g``, ``c_write_crosses_4g``
   * - Stalls on every channel
     - Same checks under random stalls, latencies of 1 to 200 cycles and in-order read data
     - ``stalls_all_channels``, ``stalls_in_order``, ``throughput_full``
     - ``c_ar_stalled``, ``c_r_gap_in_burst``, ``c_aw_stalled``, ``c_w_stalled``,
       ``c_w_before_aw_handshake`` (the design's own backpressure points are excluded, see below)
   * - Registers
     - Reset values, field widths, byte strobes, unmapped and read-only addresses after every
       reset. With ``irq_sweep`` also every unmapped word address, read-only registers while they
       hold state, a read of ``PUSH``, pushes with any strobes and the staging registers kept after
       each push. Bits 30:10 of every ``COMPLETION`` entry read as zero.
     - every case, ``irq_causes``
     - ``c_unmapped_access``, ``c_push_strobe_zero``
   * - Registers during a job
     - With ``staging_sweep``, every byte strobe pattern on every read-write register while one
       job runs and eight wait, every unmapped address read, and every read-only and unmapped
       address written, ``COMPLETION`` included, with ``LEVELS`` unchanged. The queued jobs keep
       the parameters they were pushed with, and a refused push then stages other parameters in
       every field.
     - ``queue_full_restage``
     - ``c_push_to_full_queue``
   * - Parameter limits
     - Each limit of the push rules at its value (accepted) and one step past it (refused): base
       and pitch bits 0 and 7, pitch of 2S and 2S - 256, L of 1, 192, 193, S of 16, 2,048, 15, 24
       and 2,064
     - ``queue_refused_params``
     - ``c_push_refused``
   * - Job queue full
     - ``apb_pslverr`` on the push, ``IRQ_STATUS.push_refused`` set and cleared by W1C, a push in
       the start cycle of the head job refused
     - ``queue_full``, ``queue_push_at_start``
     - ``c_push_to_full_queue``, ``c_push_refused_at_start``
   * - Push in the start cycle with room
     - With ``push_at_start_room`` the push is accepted, ``LEVELS`` keeps its job count and the
       pushed job, with other parameters, runs last and bit-exact
     - ``queue_push_at_start_room``
     - ``c_push_accepted_at_start``
   * - Completion queue full
     - With ``pop_at_end`` the collector waits for eight completions, then checks ``LEVELS``,
       ``STATUS.busy`` low and no AXI address for 2,000 cycles before popping
     - ``queue_completion_full``
     - ``c_start_blocked_by_completions``
   * - Completion posted during a pop
     - With ``pop_spam`` the pop of the empty queue returns zero and the entry is popped next.
       With ``pop_post_sweep`` a pop on the edge of a post, with 7 down to 1 entries queued,
       returns the old head and ``LEVELS`` keeps its completion count.
     - ``queue_pop_collision``, ``queue_pop_post_edge``
     - ``c_completion_post_on_empty_pop``, ``c_completion_post_on_pop``
   * - Jobs back to back
     - Four jobs of different sizes queued at once, frames above 4 GB
     - ``jobs_back_to_back``
     - ``c_back_to_back_start``
   * - Read and write errors
     - Completion status, ``IRQ_STATUS.job_aborted``, drain before the completion, ``RECORDS``
       equal to the records answered OKAY, next job bit-exact
     - ``err_read``, ``err_write``, ``err_awready_low``, ``err_read_write_same_cycle``,
       ``err_read_first_beat``, ``err_write_last``, ``err_read_then_write``, ``err_write_then_read``
     - ``c_read_error``, ``c_read_error_ref``, ``c_read_error_search``, ``c_write_error``,
       ``c_errors_same_cycle``, ``c_read_error_aw_stalled``, ``c_write_error_last_block``,
       ``c_write_error_after_read_error``, ``c_read_error_after_write_error``
   * - Error response codes
     - EXOKAY and DECERR on a read beat and on a write response abort the job as SLVERR does,
       with the same checks. ``axi_bid`` carries random values, which the block ignores.
     - ``err_resp_codes``
     - ``c_read_error_exokay``, ``c_read_error_decerr``, ``c_write_error_exokay``,
       ``c_write_error_decerr``
   * - Aborts late, on whole bursts and against waiting addresses
     - An error on the last read beat of a job, errors on every beat from one to the end of its
       burst on both streams, a read error while ``axi_arready`` holds an address and a write
       error while ``axi_awready`` holds one. The held addresses complete, and the next job has
       another frame size and runs bit-exact.
     - ``err_abort_moments``
     - ``c_read_errors_in_burst``, ``c_read_error_ar_stalled``, ``c_write_error_aw_stalled``
   * - Read order between IDs
     - Reference reads answered after 400 cycles and search reads after 2, so search bursts
       overtake older reference bursts. The memory fails the run when no burst overtook one.
     - ``reads_reordered_ids``
     - The memory's count of overtaking bursts
   * - Shortest read latency
     - Every read burst answered one cycle after its address is taken, with no stalls, so each
       burst's first beat reaches the read manager as soon as the memory can give it, right behind
       the burst's registered entry in its queue
     - ``reads_latency_min``
     - none
   * - Long stalls
     - Each channel held for 300 cycles every 2,500 cycles against a waiting address, inside a
       read or write burst, or against a due response. The memory fails the run when a channel's
       stall never met a pending transfer.
     - ``stalls_long``
     - The memory's count of held cycles per channel
   * - Handshakes held at and past their bound
     - ``axi_arready``, ``axi_awready`` and ``axi_wready`` held low for runs of up to 16 cycles
       against addresses and write beats with 100-cycle reads and 200-cycle write responses, so
       the latency checker counts every cycle. Then ``axi_awready`` and ``axi_wready`` held low for
       3,000 cycles from the first write address, and ``axi_arready`` for 10,000 cycles in the
       middle of a job's reads, on an otherwise prompt memory. Records must be bit-exact, and both
       latency bounds must hold with the cycles past the 16-cycle bound left out. The memory fails
       the run when the held address waited fewer cycles than asked.
     - ``stalls_handshake_bound``, ``stalls_write_hold``, ``stalls_read_hold``
     - The memory's longest run of each READY low against a valid, and the latency checker's
       count of excused cycles
   * - ``STATUS`` and ``RECORDS``
     - Active tag, aborting only for jobs expected to fail, ``RECORDS`` of the last job while
       idle, and of a running job never above the records answered OKAY so far. With
       ``status_poll`` aborting is checked against the error response cycle by cycle.
     - every case, ``status_abort_poll``
     - ``c_status_busy_read``, ``c_status_aborting_read``
   * - irq
     - With ``irq_check``, ``irq`` seen in the access cycle of every ``IRQ_STATUS`` read must equal
       the OR of that value's bits masked by ``IRQ_ENABLE``. With ``irq_sweep`` each cause under each enable,
       clears and pops checked cycle by cycle.
     - cases with ``irq_check``, ``irq_causes``, ``irq_w1c_collision``
     - ``c_irq``, ``c_irq_masked``, ``c_irq_rise_on_enable``, ``c_irq_fall_on_w1c``,
       ``c_irq_fall_on_pop``, ``c_w1c_strobe_gated``, ``c_w1c_meets_abort``
   * - Reset
     - ``rst_n`` low for 5 cycles (``reset_cycles``, one cycle in ``reset_one_cycle``), then an ID
       read starting in the first cycle must complete in its third access cycle. Jobs before the
       reset get no completion. With ``reset_write_first`` that first access is a write to
       ``TAG``, which must complete in its third access cycle and take effect.
     - ``reset_mid_traffic``, ``cov_reset_reads``, ``reset_mid_write``, ``reset_mid_abort``,
       ``reset_one_cycle``, every case at power-on but ``reset_clocked_start``,
       ``queue_full_restage`` (write)
     - ``c_reset_mid_job``, ``c_reset_with_reads``, ``c_reset_with_writes``,
       ``c_reset_while_aborting``, ``c_access_in_reset_release``
   * - Random start state
     - Design flops start random before the first reset. In ``reset_clocked_start`` the clock
       runs with ``rst_n`` high for three edges first (``clocked_start``), the assertions are on
       from the reset's release, and after 200 idle cycles the job must be bit-exact.
     - ``random_init``, ``reset_clocked_start`` and every run (simulator options in the Makefile)
     - None. The start state is not visible at the ports, and the assertions are on from the
       first edge in reset, or from the release with ``clocked_start``.
   * - Throughput
     - ``cycles_total`` over four full frame pairs
     - ``throughput_full``
     - Figures ``cycles per frame pair`` and ``array utilization from cycles`` of the check script
   * - Accuracy
     - Peak NCC and displacement against double precision, RMS axial error on speckle
     - ``accuracy``, ``speckle_shifts``, ``corner_flat_lateral``
     - Figures ``peak NCC error``, ``axial displacement error``, ``lateral displacement error`` and
       ``speckle axial RMS error`` of the check script

The irq check relies on ``apb_prdata`` and ``irq`` both being registered from the same cycle,
which holds because every output is driven from a flop and a read completes without wait states.

Every collision that the specification lists has its own case:

.. list-table::
   :header-rows: 1
   :widths: 34 34 32

   * - Requests in one cycle
     - Cases
     - Cover point
   * - Push and job start
     - ``queue_push_at_start`` (full queue), ``queue_push_at_start_room``
     - ``c_push_refused_at_start``, ``c_push_accepted_at_start``
   * - Push to a full queue
     - ``queue_full``
     - ``c_push_to_full_queue``
   * - Read of an empty completion queue
     - every case
     - ``c_completion_empty``
   * - Completion posted and ``COMPLETION`` read
     - ``queue_pop_collision`` (empty queue), ``queue_pop_post_edge`` (entries queued)
     - ``c_completion_post_on_empty_pop``, ``c_completion_post_on_pop``
   * - W1C of a sticky bit and a new event of that bit
     - ``irq_w1c_collision``, for ``job_aborted`` (a refusal cannot meet a clear, because both
       need the APB port)
     - ``c_w1c_meets_abort``
   * - Job completion and an error
     - ``err_write_last``
     - ``c_write_error_last_block``
   * - Read error and write error
     - ``err_read_write_same_cycle``
     - ``c_errors_same_cycle``
   * - Two errors in different cycles
     - ``err_read_then_write``, ``err_write_then_read``
     - ``c_write_error_after_read_error``, ``c_read_error_after_write_error``

Design review findings
----------------------

Every finding of the design review has a case or run and a cover point or check that shows the
case reached its situation.

.. list-table::
   :header-rows: 1
   :widths: 6 46 48

   * - Finding
     - Cases or run
     - Cover point or check
   * - 1
     - ``corner_flat_lateral``, the accuracy check of ``accuracy``, ``corner_flat_lateral`` and
       ``speckle_shifts``, and the flat point (NCC 0.900, 0.910 and 0.905) and lane accuracy
       sweep of the ``normpeak`` unit test
     - ``c_tie_abs_b``, and the fits below the curvature floor listed by the check script
   * - 2
     - ``corner_ties``, the tie and 3x cases of the ``normpeak`` unit test
     - ``c_tie_abs_b``, ``c_tie_abs_a``, ``c_tie_sign_b``, ``c_tie_sign_a``
   * - 3
     - ``corner_identical``, ``corner_fullscale``
     - ``c_ncc_saturated``
   * - 4
     - ``err_awready_low`` followed by a clean job, the abort cases of the ``wdma`` unit test
     - ``c_read_error_aw_stalled``, ``c_w_before_aw_handshake``, and the port assertions
       ``a_aw_stable`` and ``a_w_after_aw``
   * - 5
     - ``err_read_write_same_cycle``, and ``err_read_then_write`` and ``err_write_then_read`` for
       errors in different cycles
     - ``c_errors_same_cycle``, ``c_write_error_after_read_error``,
       ``c_read_error_after_write_error``
   * - 6
     - ``throughput_full``
     - The figure ``cycles per frame pair`` of the check script. In the smaller cases
       ``c_reads_eight`` shows the read manager at its limit of eight outstanding bursts, because
       the coverage run leaves ``throughput_full`` out. No cover point ties that limit to the
       job start.
   * - 7
     - ``throughput_full``
     - The figures ``cycles per frame pair`` and ``array utilization from cycles`` of the check
       script, each against its own target
   * - 8
     - ``make synth``
     - The synthesis summary's list of inferred memories over 4,096 bits. No simulation cover
       point applies.
   * - 9
     - ``speckle_shifts``
     - The figure ``speckle axial RMS error`` of the check script

Port assertions
---------------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_reset_quiet``
     - Every VALID and READY output, ``apb_pready``, ``apb_pslverr`` and ``irq`` low while the
       synchronized reset is asserted
   * - ``a_outputs_known``
     - ``irq``, ``apb_pready``, ``apb_pslverr`` and every VALID and READY output known from the
       third cycle after ``rst_n`` rises
   * - ``a_apb_ready``
     - ``apb_pready`` high from the third cycle after ``rst_n`` rises
   * - ``a_apb_error_push_only``
     - ``apb_pslverr`` only in the access phase of a write to ``PUSH``
   * - ``a_apb_rdata_zero``
     - ``apb_prdata`` zero unless a read completes
   * - ``a_apb_setup_then_access``, ``a_apb_enable_in_select``, ``a_apb_stable``
     - Requester side of APB
   * - ``a_ar_stable``, ``a_aw_stable``, ``a_w_stable``, ``a_r_stable``, ``a_b_stable``
     - VALID held until its handshake, payload stable
   * - ``a_ar_fields``, ``a_aw_fields``, ``a_ar_4k``, ``a_aw_4k``
     - Size 4, INCR, cache 0011, prot 000, at most 16 beats, aligned, no 4 KB crossing
   * - ``a_w_strobe``
     - ``axi_wstrb`` all ones, or 00FF on a last beat
   * - ``a_w_after_aw``
     - No W beat before the ``axi_awvalid`` of its burst
   * - ``a_reads_limit``, ``a_r_with_request``
     - At most 8 read bursts outstanding, no read data without a burst

Assertions are switched on after the first clock edge in reset. With a random start state the
internal reset can begin low without an edge, and its flops are then cleared only by that edge.
Every checker takes its state from the reset of the module it is bound to, or of the enclosing
unit where that module has none, and none relies on an initial value. The testbench's own port
rules and its memory start at the first reset.

Cover points
------------

The cover points sit in ``dv/tb/tb_cover.sv``. Most of them watch the ports of ``pst_top``. The
queue, reset and record order points also read a few nets of ``pst_top`` and ``pst_csr`` by
hierarchical name, ``c_write_error_last_block`` reads the memory model, and ``tb_cover_tie`` is
bound into both argmax units to watch their compares.
Every top-level run counts them, and ``make coverage`` reports each one as hit, missed or excluded.
A missed point fails the target.

.. list-table:: Memory traffic
   :header-rows: 1

   * - Cover point
     - Event
     - Cases
   * - ``c_read_interleave``
     - Consecutive read beats of different IDs inside a burst
     - most cases
   * - ``c_reads_eight``
     - Eight read bursts outstanding
     - most cases
   * - ``c_ar_stalled``, ``c_aw_stalled``, ``c_w_stalled``
     - ``axi_arvalid``, ``axi_awvalid`` or ``axi_wvalid`` waiting for its READY
     - cases with stalls
   * - ``c_r_gap_in_burst``
     - ``axi_rvalid`` low after a beat that is not the last of its burst
     - cases with stalls
   * - ``c_read_crosses_4g``, ``c_write_crosses_4g``
     - A read burst on one ID, or a write burst, one 4 GB region above the previous one
     - ``frames_high_address``
   * - ``c_read_backpressure``, ``c_write_backpressure``
     - ``axi_rready`` or ``axi_bready`` low with a beat or response waiting
     - excluded, see below
   * - ``c_w_before_aw_handshake``
     - W beat accepted while its address waits
     - ``err_awready_low``, ``stalls_all_channels``, ``stalls_in_order``
   * - ``c_odd_last_beat``
     - Last beat with ``axi_wstrb`` 00FF
     - ``small_l1_s16``, ``small_sizes``, ``stalls_all_channels``

.. list-table:: Errors, queues and reset
   :header-rows: 1

   * - Cover point
     - Event
     - Cases
   * - ``c_read_error``, ``c_read_error_ref``, ``c_read_error_search``
     - Read error on any stream, on ID 0 and on ID 1
     - ``err_read_write_same_cycle`` (ID 0), ``err_read``, ``err_awready_low`` (ID 1)
   * - ``c_write_error``, ``c_errors_same_cycle``
     - Write error, and read and write errors in one cycle
     - ``err_write``, ``err_read_write_same_cycle``
   * - ``c_read_error_aw_stalled``
     - Read error while a write address waits for ``axi_awready``
     - ``err_awready_low``
   * - ``c_write_error_last_block``
     - Write error on the response of the last block of a job
     - ``err_write_last``
   * - ``c_write_error_after_read_error``, ``c_read_error_after_write_error``
     - A write error in a later cycle than a read error of the same job, and the reverse
     - ``err_read_then_write``, ``err_write_then_read``
   * - ``c_read_error_exokay``, ``c_read_error_decerr``
     - Read beat answered EXOKAY, and DECERR
     - ``err_resp_codes``, ``err_abort_moments`` (DECERR)
   * - ``c_write_error_exokay``, ``c_write_error_decerr``
     - Write response EXOKAY, and DECERR
     - ``err_resp_codes``
   * - ``c_read_errors_in_burst``
     - A read error after an earlier error beat of the same burst
     - ``err_abort_moments``
   * - ``c_read_error_ar_stalled``, ``c_write_error_aw_stalled``
     - Read error while a read address waits for ``axi_arready``, and write error while a write
       address waits for ``axi_awready``
     - ``err_abort_moments``
   * - ``c_push_refused``, ``c_push_to_full_queue``
     - Refused push, and a push while the job queue holds 8 jobs
     - ``queue_refused_params``, ``queue_full``
   * - ``c_push_refused_at_start``
     - Push set up in the cycle of ``csr_unit_start`` and refused
     - ``queue_push_at_start``
   * - ``c_push_strobe_zero``
     - Push accepted with ``apb_pstrb`` zero
     - ``irq_causes``
   * - ``c_start_blocked_by_completions``
     - A job waits only because the completion queue holds 8 entries
     - ``queue_completion_full``
   * - ``c_back_to_back_start``
     - A job starts within 3 cycles of the previous job's end
     - ``jobs_back_to_back``
   * - ``c_completion_empty``, ``c_completion_valid``
     - Pop of an empty and of a non-empty completion queue
     - every case
   * - ``c_completion_post_on_empty_pop``
     - Completion posted in the setup cycle of a pop of the empty queue
     - ``queue_pop_collision``
   * - ``c_completion_post_on_pop``
     - Completion posted in the setup cycle of a pop with entries queued
     - ``queue_pop_post_edge``
   * - ``c_push_accepted_at_start``
     - Push set up in the cycle of ``csr_unit_start`` with room in the queue, and accepted
     - ``queue_push_at_start_room``
   * - ``c_unmapped_access``
     - Access to an unmapped address
     - every case
   * - ``c_status_busy_read``, ``c_status_aborting_read``
     - ``STATUS`` read with busy set, and with aborting set
     - most cases with more than one job, ``status_abort_poll``
   * - ``c_irq``
     - ``irq`` rising
     - every case
   * - ``c_irq_masked``
     - ``IRQ_STATUS`` read with a cause pending and ``irq`` low
     - ``irq_causes``
   * - ``c_irq_rise_on_enable``, ``c_irq_fall_on_w1c``, ``c_irq_fall_on_pop``
     - ``irq`` rising in the cycle after an ``IRQ_ENABLE`` write, falling after a W1C and after a
       pop
     - ``irq_causes`` (all three), most cases (pop)
   * - ``c_w1c_strobe_gated``
     - W1C of pending causes with ``apb_pstrb[0]`` low while ``irq`` is high
     - ``irq_causes``
   * - ``c_w1c_meets_abort``
     - ``job_aborted`` set on the clock edge of its own W1C (``irq`` low in the access cycle and
       high in the next)
     - ``irq_w1c_collision``
   * - ``c_reset_mid_job``, ``c_reset_with_reads``
     - ``rst_n`` falls while a job runs, and while read bursts are outstanding
     - ``cov_reset_reads``, ``reset_one_cycle`` (both), ``reset_mid_traffic`` (a job only)
   * - ``c_reset_with_writes``
     - ``rst_n`` falls while write bursts are outstanding
     - ``reset_mid_write``
   * - ``c_reset_while_aborting``
     - ``rst_n`` falls while a job that has seen an error runs
     - ``reset_mid_abort``
   * - ``c_access_in_reset_release``
     - APB access starting as ``rst_n`` rises
     - every case

.. list-table:: Records and peaks
   :header-rows: 1

   * - Cover point
     - Event
     - Cases
   * - ``c_edge_axial_plus``, ``c_edge_axial_minus``
     - Written record with the axial edge flag at a = 15 and at a = -15
     - ``corner_edges``, ``corner_ties``
   * - ``c_edge_lateral_plus``, ``c_edge_lateral_minus``
     - Written record with the lateral edge flag at b = 3 and at b = -3
     - ``corner_edges``, ``corner_ties``
   * - ``c_zero_energy``
     - Written record with the zero-energy flag
     - ``corner_zero_constant``, ``cov_write_stall``
   * - ``c_ncc_saturated``
     - Written record with peak NCC 0x7FFF
     - ``corner_identical``, ``corner_fullscale``
   * - ``c_array0_overtakes``, ``c_array1_overtakes``
     - An array hands a record to the writer while an earlier point is still on the other array
     - ``cov_write_stall`` (both), ``corner_ties`` (array 1)
   * - ``c_tie_abs_b``, ``c_tie_abs_a``, ``c_tie_sign_b``, ``c_tie_sign_a``
     - Equal lane values at an argmax compare, decided by abs(b), abs(a), b and a in turn
     - ``corner_ties`` (all four), ``corner_flat_lateral``, ``corner_zero_constant``

Records normally reach the writer in raster order, because the arrays take points one beat apart
and run at the same pace. A point overtakes only when its fit skips the divider (an edge on both
axes, D = 0 or zero energy) and the earlier point on the other array divides on both axes. Array 1
can lead array 0 by one beat only after a write stall releases array 1 first across a beat
boundary. ``cov_write_stall`` sets that up with write responses slower than four blocks of
records, rows of 31 points, which change the raster parity of each array from row to row, and a
constant kernel in every third column.

With ``awready_low_at_rerr`` the memory holds ``axi_awready`` low from 16 cycles before the read
error is due, and it holds back the error beat itself until a write address is waiting, for at
most 8,000 cycles. After that the error is given anyway and the case does not fail, so only
``c_read_error_aw_stalled`` in ``make coverage`` shows that the error met a stalled address.

Two errors of one job in different cycles are set up the same way. With ``werr_after_rerr`` the
read error beat waits until a write response is queued, write responses wait while the read error
is due, and the first response after it carries a write error. With ``rerr_after_werr`` the write
error waits until a read burst has beats left, and the next read beat after it carries a read
error. Both wait at most 8,000 cycles, and the run fails if the second error was never given.

Coverage run and exclusions
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit test and top-level case runs in Verilator and in the simulator, except ``throughput_full``,
which runs in Verilator alone on a model built for run time. We keep both because they fail in
different ways. Verilator runs two states with X values replaced by random ones, while the
simulator keeps the testbench in four states, starts the design from a random state of its own and
orders events by its own scheduler, so a race or an unwritten value that one of them hides tends to
show in the other. The Verilator models of ``make test`` are built with line and user coverage, so
the coverage data comes from those same runs and no test runs twice.

``make coverage`` takes the Verilator runs of the unit tests and the top-level cases, running any
that are not up to date, merges the data they left and reports line and branch coverage of every
file in ``rtl/``. A test that passed without leaving data fails the target. Branches
are the if, else, case and conditional-operator points, and a point counts once per unit test or
top-level context that compiles it. The target is 90 % of lines and of branches. ``throughput_full``
is left out because it reaches nothing the smaller cases miss, and it alone would take longer than
all of them together.

Exclusions are listed in ``dv/coverage_waivers.txt``, one per line with the file, the line or line
range (or the cover point) and the reason, and the run prints them with its report. An excluded
line takes all its points out of both counts. The run fails when an exclusion matches no point or
when every point it covers is hit. A stale line number or a point that has become reachable then
shows up at once. One RTL line is excluded as unreachable at every built size (the one-beat drain
mask of ``pst_corr``), and so are the two backpressure cover points, because the design holds
``axi_rready`` and ``axi_bready`` high out of reset.

Settings
--------

``tb.cfg`` takes the keys listed with the file formats, and in addition ``pop_at_end`` (hold
completions until the completion queue is full) and ``random_init`` (noted by the testbench, the
random start state itself is a simulator option), ``reset_cycles`` (clock edges that the
mid-traffic reset lasts, 5 unless given) and ``clocked_start`` (clock edges with ``rst_n`` high
before the power-on reset, which then lasts 5 edges and is followed by 200 idle cycles). The keys
below replace the usual pusher and collector.

.. list-table::
   :header-rows: 1

   * - Key
     - Run
   * - ``irq_sweep``
     - Push every job with ``IRQ_ENABLE`` zero and the strobes 0, 1, 2 and so on, and read back
       the staging registers after each push. ``irq`` must stay low until every job has completed.
       With the block idle, write every read-only and unmapped address, set each enable alone and
       all together, write clears that must not clear (``apb_pstrb[0]`` low, the completion bit,
       zero), clear each sticky cause under its own enable, pop the completions and push a refused
       job. After each of these accesses ``irq`` must keep its old value in the access cycle and
       follow in the next. The case must have one aborted job and one refused push.
   * - ``push_at_start``
     - Run eight jobs into the completion queue, queue eight more, pop one completion and push at
       once. The head job's start pulse falls in that push's setup cycle, so the push must be
       refused, and its retry accepted. The case lists 16 jobs, the refused push and its retry.
   * - ``pop_spam``
     - Read ``COMPLETION`` back to back (every other access while jobs are being pushed) and
       accept only zero or a valid entry
   * - ``w1c_spam``
     - Enable only ``job_aborted`` and write its clear back to back, with ``LEVELS`` and the
       completions every eighth write. ``irq`` must rise once for every aborted job.
   * - ``status_poll``
     - Read ``STATUS`` back to back, with ``LEVELS`` and the completions every eighth read.
       Aborting must not show before the first error response of the job and must show while busy
       from two cycles after it.
   * - ``werr_after_rerr``, ``rerr_after_werr``
     - Second error of the other kind after the case's read or write error, see above
   * - ``staging_sweep``
     - Before the first push that the case expects refused, write every byte strobe pattern to
       every read-write register and read it back, read every unmapped address, and write every
       read-only and unmapped address. The case runs one long job with eight queued behind it at
       that point.
   * - ``reset_write_first``
     - The first access after every reset is a write to ``TAG`` in place of the ID read, read back
       before the register checks
   * - ``push_at_start_room``
     - Run eight jobs into the completion queue, queue one to seven more, pop one completion and
       push the last job at once. The push falls in the head job's start cycle and must be
       accepted.
   * - ``pop_post_sweep``
     - Push the jobs from the run itself and hold the last write response of each job until a
       chosen cycle. Two rounds poll ``LEVELS`` on odd and even cycles to find when the completion
       shows, five more let the completions pile up to seven, and each later round pops one cycle
       before the completion shows, so that the pop meets the post, then pops once more. The run
       fails unless such pops met posts with every count from 7 down to 1 queued. The case lists
       14 jobs.

The memory takes these keys as well. An error line of the case file gives ``rerr_addr`` or
``werr_addr``, and the response and rest keys that follow apply to the error above them.

.. list-table::
   :header-rows: 1

   * - Key
     - Effect
   * - ``rerr_resp``, ``werr_resp``
     - Response code of the error, 1 (EXOKAY), 2 (SLVERR, the default) or 3 (DECERR)
   * - ``rerr_rest``
     - Every later beat of the burst also carries the error
   * - ``bid_random``
     - ``axi_bid`` takes a random value on every response
   * - ``ref_read_latency``, ``search_read_latency``
     - Read latency of ID 0 or ID 1 in place of ``read_latency``
   * - ``long_stall_cycles``, ``long_stall_period``, ``long_stall_channels``
     - Length and period of the long stalls, and the channels that take them (bits 0 to 4 for
       AR, R, AW, W and B)
   * - ``write_hold_cycles``
     - ``axi_awready`` and ``axi_wready`` held low from the start until the first write address
       waits, and for this many cycles from then
   * - ``read_hold_cycles``, ``read_hold_burst``
     - ``axi_arready`` held low once ``read_hold_burst`` read bursts have been taken, until a read
       address waits, and for ``read_hold_cycles`` cycles from then
   * - ``arready_low_at_rerr``, ``awready_low_at_werr``
     - ``axi_arready`` held low from 16 cycles before the first listed read error is due, and that
       error beat held back until a read address waits, or ``axi_awready`` held low while the
       first write error is due and that response held back until a write address waits, each
       for at most 8,000 cycles

Without ``timeout_cycles`` the watchdog allows 200,000 cycles plus, for each job that is not
refused, 50,000 cycles, 800 per record and eight read latencies per line, and a mid-traffic reset
adds its start cycle. A run also fails when a job makes no AXI progress for 20,000 cycles plus 16
times the two latencies.
The failure message lists what was pending: the job's records and bursts, the queued read bursts
per ID, waiting write data and responses, and the APB access in progress.
