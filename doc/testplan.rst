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
the job, the record index, the address, the expected value and the value seen.

.. list-table:: Testbench parts
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tb/tb_top.sv``
     - Clock, reset, the design, the job pusher and completion collector, register and irq
       checks, watchdog
   * - ``dv/tb/pst_tb_pkg.sv``
     - Case file readers, sparse memory image, job bookkeeping and scoreboard
   * - ``dv/tb/pst_tb_apb_driver.sv``
     - APB requester with write, read, read-and-compare, push and pop tasks
   * - ``dv/tb/pst_tb_axi_memory.sv``
     - AXI4 subordinate with read latency, random stalls, interleave and error injection
   * - ``dv/tb/tb_cover.sv``
     - Cover properties on the ports
   * - ``dv/checkers/pst_top_checker.sv``
     - Port assertions, bound by ``dv/checkers/pst_top_bind.sv``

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
is accepted before its address and paired in order.

Each read or write burst is given to the oldest queued or running job whose frame (by ID) or
output range contains its address. A job stops taking read bursts of a stream once it has read the
whole frame, and write bursts once it has issued all its blocks. It also stops taking either a
few cycles after its first error, because an aborting job issues no new bursts. The scoreboard then
checks the following:

* every read burst starts on a 256-byte offset of a line inside the frame and has the expected
  length, and every beat of every line of both frames is read exactly once;
* every write burst covers one 256-byte block of the output with the expected beat count, and
  each block is issued once;
* every record of a job with status 0 is written exactly once with the model's value, nothing is
  written outside the output ranges, and an odd record count leaves only the upper half of the
  last beat unwritten;
* at each completion no read burst or write response of the job is outstanding.

Features and checks
-------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Check
     - Cases
   * - Records, NCC, fit, flags
     - Scoreboard against ``expected.txt``, accuracy figures in the check script
     - ``small_*``, ``corner_*``, ``accuracy``, ``speckle_shifts``
   * - Memory traffic
     - Per-burst and per-line read accounting, block accounting on writes, the memory's request
       checks
     - every case
   * - Stalls and interleave
     - Same checks under random stalls, latencies of 1 to 200 cycles and in-order read data
     - ``stalls_all_channels``, ``stalls_in_order``, ``throughput_full``
   * - Registers
     - Reset values, field widths, byte strobes, unmapped and read-only addresses, after every
       reset
     - every case
   * - Push refusal
     - ``apb_pslverr`` on the push, ``IRQ_STATUS.push_refused`` set and cleared by W1C
     - ``queue_refused_params``, ``queue_full``
   * - Completion queue full
     - With ``pop_at_end`` the collector waits for eight completions, then checks ``LEVELS``,
       ``STATUS.busy`` low and no AXI address for 2,000 cycles before popping
     - ``queue_completion_full``
   * - Read and write errors
     - Completion status, ``IRQ_STATUS.job_aborted``, drain before the completion, ``RECORDS``
       equal to the records answered OKAY
     - ``err_read``, ``err_write``, ``err_awready_low``, ``err_read_write_same_cycle``
   * - ``STATUS`` and ``RECORDS``
     - Active tag, aborting only for jobs expected to fail, ``RECORDS`` of the last job while idle
     - every case
   * - irq
     - With ``irq_check``, ``irq`` seen in the access cycle of every ``IRQ_STATUS`` read must equal
       the OR of that value and ``IRQ_ENABLE``
     - cases with ``irq_check``
   * - Reset
     - ``rst_n`` low for 5 cycles, then an ID read starting in the first cycle must complete in its
       third access cycle. Jobs before the reset get no completion.
     - ``reset_mid_traffic``, every case at power-on
   * - Random start state
     - Design flops start random before the first reset
     - ``random_init``
   * - Throughput
     - ``cycles_total`` over four full frame pairs
     - ``throughput_full``

The irq check relies on ``apb_prdata`` and ``irq`` both being registered from the same cycle,
which holds because every output is driven from a flop and a read completes without wait states.

Port assertions
---------------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_reset_quiet``
     - Every VALID and READY output, ``apb_pready``, ``apb_pslverr`` and ``irq`` low while the
       synchronized reset is asserted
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

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - ``c_read_interleave``
     - Consecutive read beats of different IDs inside a burst
   * - ``c_reads_eight``
     - Eight read bursts outstanding
   * - ``c_read_backpressure``, ``c_write_backpressure``, ``c_ar_stalled``
     - ``axi_rready`` or ``axi_bready`` low with data waiting, AR waiting
   * - ``c_w_before_aw_handshake``
     - W beat accepted while its address waits
   * - ``c_odd_last_beat``
     - Last beat with ``axi_wstrb`` 00FF
   * - ``c_read_error``, ``c_write_error``, ``c_errors_same_cycle``
     - Error responses, alone and in one cycle
   * - ``c_read_error_aw_stalled``
     - Read error while an address waits for ``axi_awready``
   * - ``c_push_refused``, ``c_completion_empty``, ``c_completion_valid``
     - Refused push, pop of an empty and of a full completion queue
   * - ``c_irq``, ``c_reset_with_reads``, ``c_access_in_reset_release``
     - irq rising, reset with reads outstanding, access starting as ``rst_n`` rises

Settings
--------

``tb.cfg`` takes the keys listed with the file formats, and in addition ``pop_at_end`` (hold
completions until the completion queue is full) and ``random_init`` (noted by the testbench, the
random start state itself is a simulator option). Without ``timeout_cycles`` the watchdog allows
200,000 cycles plus 50,000 per job and 800 per record. A run also fails when a job makes no AXI
progress for 20,000 cycles plus 16 times the two latencies.
The failure message lists what was pending: the job's records and bursts, the queued read bursts
per ID, waiting write data and responses, and the APB access in progress.
