Pomfret-STE interface specification
===================================

Pomfret-STE tracks a grid of points from a reference RF frame to a search frame by normalized
cross-correlation and writes one 64-bit record per point. Software queues frame-pair jobs through
APB registers. The block reads both frames from memory over an AXI4 manager port, correlates every
point on one of two correlator arrays, and writes the records back over the same port in raster
order. This document specifies what is seen at the ports and in the registers, and the interfaces
between the units inside ``pst_top``. Everything a testbench or a reference model needs is here.

Ports
-----

``pst_top`` has one clock and one reset. The AXI ID width is the parameter ``AXI_ID_W``
(default 4). Every output is driven from a flop.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock for the engine, APB and AXI (575 MHz)
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset, released synchronously inside the block
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while an enabled cause is pending

.. list-table:: APB4 subordinate
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``apb_psel``
     - in
     - 1
     - Select
   * - ``apb_penable``
     - in
     - 1
     - Access phase
   * - ``apb_pwrite``
     - in
     - 1
     - Write
   * - ``apb_paddr``
     - in
     - 8
     - Byte address, bits 1:0 ignored
   * - ``apb_pwdata``
     - in
     - 32
     - Write data
   * - ``apb_pstrb``
     - in
     - 4
     - Write byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - Protection, ignored
   * - ``apb_prdata``
     - out
     - 32
     - Read data, zero when no read completes
   * - ``apb_pready``
     - out
     - 1
     - Ready, low during reset and in the first cycle after the synchronized release, high
       otherwise
   * - ``apb_pslverr``
     - out
     - 1
     - Error, only with ``apb_pready`` in the access phase of a refused push

.. list-table:: AXI4 manager, read channels
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``axi_arvalid``
     - out
     - 1
     - Read address valid
   * - ``axi_arready``
     - in
     - 1
     - Read address ready
   * - ``axi_arid``
     - out
     - ``AXI_ID_W``
     - 0 for the reference stream, 1 for the search stream
   * - ``axi_araddr``
     - out
     - 40
     - Burst start address, 16-byte aligned
   * - ``axi_arlen``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``axi_arsize``
     - out
     - 3
     - Always 4 (16 bytes)
   * - ``axi_arburst``
     - out
     - 2
     - Always 1 (INCR)
   * - ``axi_arcache``
     - out
     - 4
     - Always 4'b0011
   * - ``axi_arprot``
     - out
     - 3
     - Always 3'b000
   * - ``axi_rvalid``
     - in
     - 1
     - Read data valid
   * - ``axi_rready``
     - out
     - 1
     - Read data ready
   * - ``axi_rid``
     - in
     - ``AXI_ID_W``
     - Read ID
   * - ``axi_rdata``
     - in
     - 128
     - Read data
   * - ``axi_rresp``
     - in
     - 2
     - Read response, anything other than OKAY is an error
   * - ``axi_rlast``
     - in
     - 1
     - Last beat of a burst

.. list-table:: AXI4 manager, write channels
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``axi_awvalid``
     - out
     - 1
     - Write address valid
   * - ``axi_awready``
     - in
     - 1
     - Write address ready
   * - ``axi_awid``
     - out
     - ``AXI_ID_W``
     - Always 0
   * - ``axi_awaddr``
     - out
     - 40
     - Burst start address, 16-byte aligned
   * - ``axi_awlen``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``axi_awsize``
     - out
     - 3
     - Always 4
   * - ``axi_awburst``
     - out
     - 2
     - Always 1 (INCR)
   * - ``axi_awcache``
     - out
     - 4
     - Always 4'b0011
   * - ``axi_awprot``
     - out
     - 3
     - Always 3'b000
   * - ``axi_wvalid``
     - out
     - 1
     - Write data valid
   * - ``axi_wready``
     - in
     - 1
     - Write data ready
   * - ``axi_wdata``
     - out
     - 128
     - Two records per beat
   * - ``axi_wstrb``
     - out
     - 16
     - All ones, or 16'h00FF on the last beat of a job with an odd record count
   * - ``axi_wlast``
     - out
     - 1
     - Last beat of a burst
   * - ``axi_bvalid``
     - in
     - 1
     - Write response valid
   * - ``axi_bready``
     - out
     - 1
     - Write response ready
   * - ``axi_bid``
     - in
     - ``AXI_ID_W``
     - Write response ID, ignored
   * - ``axi_bresp``
     - in
     - 2
     - Write response, anything other than OKAY is an error

Reset
-----

``rst_n`` asserts asynchronously and is released through a two-flop synchronizer, so the logic
leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises. While the synchronized
reset is asserted every VALID and READY output, ``apb_pready``, ``apb_pslverr`` and ``irq`` are
low, so no port accepts or offers a transfer. Reset empties both queues, clears every register to
its reset value in the register table, abandons the running job and drops every outstanding AXI
transfer. AXI cannot cancel a transfer, so the AXI subordinates must be reset together with the
block.

An APB access whose setup phase comes while the synchronized reset is still asserted is taken at
the end of the first cycle after the release, as if its setup phase had come then, and a read
returns the values of that cycle. An access set up in the cycle that ends with the first rising
edge of ``clk`` after ``rst_n`` rises therefore completes in its third access cycle, one set up in
the next cycle (which ends with the release) completes in its second, and any later access has no
wait state.

Registers
---------

All registers are 32 bits wide. An access takes effect at the end of its setup phase
(``apb_psel`` high, ``apb_penable`` low): writes, pushes, pops and write-one-to-clear change state
at that clock edge, and a read returns the values of that cycle. Every later access phase
completes without wait states. Reads of unmapped addresses return zero and writes to them or to
read-only registers are ignored, both without ``apb_pslverr``. ``apb_pstrb`` selects the bytes
written in the read-write registers, and ``apb_pstrb[0]`` gates the write-one-to-clear bits of
``IRQ_STATUS``. A write to ``PUSH`` pushes whatever its strobes, and a read of it returns zero. Bits not listed read as zero.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``ID``
     - RO
     - 0x5053_0100
     - Block identifier and revision
   * - 0x04
     - ``CONFIG``
     - RO
     - 0x0518_1F07
     - 7:0 array rows, 15:8 array columns, 23:16 kernel samples, 31:24 kernel lines
   * - 0x10
     - ``REF_BASE_LO``
     - RW
     - 0
     - Reference frame base, address bits 31:0
   * - 0x14
     - ``REF_BASE_HI``
     - RW
     - 0
     - 7:0 reference frame base, address bits 39:32
   * - 0x18
     - ``SEARCH_BASE_LO``
     - RW
     - 0
     - Search frame base, address bits 31:0
   * - 0x1C
     - ``SEARCH_BASE_HI``
     - RW
     - 0
     - 7:0 search frame base, address bits 39:32
   * - 0x20
     - ``OUT_BASE_LO``
     - RW
     - 0
     - Record base, address bits 31:0
   * - 0x24
     - ``OUT_BASE_HI``
     - RW
     - 0
     - 7:0 record base, address bits 39:32
   * - 0x28
     - ``PITCH``
     - RW
     - 0
     - Line pitch in bytes
   * - 0x2C
     - ``LINES``
     - RW
     - 0
     - 7:0 line count L
   * - 0x30
     - ``SAMPLES``
     - RW
     - 0
     - 11:0 sample count S
   * - 0x34
     - ``THRESHOLD``
     - RW
     - 0
     - 15:0 NCC threshold, signed Q1.15
   * - 0x38
     - ``TAG``
     - RW
     - 0
     - 7:0 job tag
   * - 0x40
     - ``PUSH``
     - WO
     - n/a
     - Any write pushes the staged job
   * - 0x44
     - ``COMPLETION``
     - RO, pop on read
     - 0
     - 7:0 tag, 9:8 status, 31 entry valid
   * - 0x48
     - ``LEVELS``
     - RO
     - 0
     - 3:0 job queue level (0 to 8), 11:8 completion queue level (0 to 8)
   * - 0x4C
     - ``STATUS``
     - RO
     - 0
     - 0 busy, 1 aborting, 15:8 active tag
   * - 0x50
     - ``RECORDS``
     - RO
     - 0
     - 13:0 records of the active or last job whose write response returned OKAY
   * - 0x54
     - ``IRQ_STATUS``
     - RO, W1C
     - 0
     - 0 completion pending (read-only), 1 job aborted (W1C), 2 push refused (W1C)
   * - 0x58
     - ``IRQ_ENABLE``
     - RW
     - 0
     - 2:0 enables of the ``IRQ_STATUS`` causes

The job status codes are 0 (done), 1 (read error) and 2 (write error). ``STATUS.busy`` is high
while a job is active (see Jobs). ``STATUS.aborting`` is high from the second cycle after the
handshake of the job's first error response through the cycle in which its completion is posted.
``STATUS.active_tag`` holds the tag of the running or last job.

``RECORDS`` counts the records of a write response with OKAY from the second cycle after its
handshake. It returns to zero in the second cycle after the job's start pulse, so a read set up in
the cycle of the start pulse or the next one returns the count of the last job.

``IRQ_STATUS.completion_pending`` is high while the completion queue holds at least one entry,
so it falls in the cycle after the pop of the last entry. ``irq`` is registered and equals the OR
over the three causes of ``IRQ_STATUS`` and ``IRQ_ENABLE`` as they were in the previous cycle.

Jobs
----

A job is staged in the registers from ``REF_BASE_LO`` to ``TAG`` and queued by a write to
``PUSH``. The staging registers keep their values, so software can change one field and push
again. A push is accepted when all of the following hold, and it is refused otherwise:

* the job queue holds fewer than 8 entries at the start of the cycle;
* the three base addresses have bits 7:0 clear (256-byte aligned);
* ``PITCH`` has bits 7:0 clear and is at least 2S;
* L is from 1 to 192;
* S is from 16 to 2,048 and a multiple of 16.

A refused push completes with ``apb_pslverr`` high, leaves the queue unchanged and sets
``IRQ_STATUS.push_refused``. An accepted push copies the staging registers into the tail of the
queue.

A job is active, and ``STATUS.busy`` high, from its start pulse (``csr_unit_start``) through the
cycle in which its completion is posted. The sequencer starts the head job when no job is active,
the queue is not empty and the completion queue holds fewer than 8 entries. The start pulse comes
in the cycle after the start condition holds, and the job is counted in ``LEVELS`` until the end of
that cycle. Jobs run one at a time. A job ends when its last record has been written and its last
write response has returned, or, after an error, when the abort sequence below has finished. Its
tag and status then enter the completion queue. The next start condition holds at the earliest in
the cycle after the posting, and its start pulse comes one cycle later.

A read of ``COMPLETION`` returns the head entry with bit 31 set and removes it. A read of an
empty completion queue returns zero and changes nothing.

Where requests meet in one cycle the outcomes are these:

.. list-table:: Collisions
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - Push and job start
     - Both take effect. The push sees the queue level at the start of the cycle, so a push to a
       full queue is refused even when a job leaves the queue in the same cycle.
   * - Push to a full queue
     - Refused with ``apb_pslverr``
   * - Read of an empty completion queue
     - Returns zero, no error
   * - Completion posted and ``COMPLETION`` read
     - The read returns the previous head, or zero when the queue was empty, and the new entry is
       kept
   * - W1C of a sticky bit and a new event of that bit
     - The bit stays set
   * - Job completion and an error
     - The job ends with the error status and the abort sequence runs first
   * - Read error and write error
     - The status is read error
   * - Two errors in different cycles
     - The first decides the status

Frames in memory
----------------

A frame has L lines of S samples. Line n of a frame starts at base + n × pitch, and sample s of
the line is the 16-bit little-endian word at byte offset 2s. Bits 11:0 of the word hold the
sample in two's complement (-2,048 to +2,047) and bits 15:12 are ignored. One 128-bit AXI beat
carries eight samples, sample 8w + p in bits 16p + 15 down to 16p of beat w.

Points
------

Track point (i, j) sits at sample x = 16i + 8 of line y = 2j, for i from 0 to S/16 - 1 and j from
0 to ceil(L/2) - 1. Its raster index is r = j × (S/16) + i, and a full frame has 12,288 points.
Points are processed and written in raster order.

The kernel of a point is the reference frame at lines y - 2 to y + 2 and samples x - 12 to
x + 11. Candidate (a, b), with axial offset a from -15 to 15 and lateral offset b from -3 to 3,
is the same 24 by 5 window of the search frame shifted by a samples and b lines. The 217
candidates are numbered c = (b + 3) × 31 + (a + 15). Together the candidates read search lines
y - 5 to y + 5 and samples x - 27 to x + 26.

A sample at a line outside 0 to L - 1 or a sample index outside 0 to S - 1 reads as zero. The
point is out of frame when any kernel or candidate sample falls outside, that is when y < 5,
y + 5 > L - 1, x < 27 or x + 26 > S - 1. Such a point is processed normally with its zero
padding, and its record carries the out-of-frame flag.

For example with S = 64 and L = 13 the grid has 4 by 7 points and all of them are out of frame,
because x = 24 needs sample -3 and x = 40 needs sample 66. With S = 96 and L = 13 exactly two
points are inside, (2, 3) and (3, 3) at y = 6, which read search lines 1 to 11 and samples 13 to
82.

Sums
----

With k the kernel and s a candidate window, each taken over its 120 samples, the block forms
these exact integers (N = 120, the samples of a window):

.. list-table:: Exact sums
   :header-rows: 1

   * - Quantity
     - Definition
     - Width
   * - Sks(a, b)
     - sum of k × s
     - 30-bit signed
   * - Ss(a, b), Sss(a, b)
     - sum of s, sum of s squared
     - 19-bit signed, 29-bit unsigned
   * - Sk, Skk
     - sum of k, sum of k squared
     - 19-bit signed, 29-bit unsigned
   * - num
     - N × Sks - Sk × Ss
     - 38-bit signed
   * - Ek
     - N × Skk - Sk squared
     - 36-bit unsigned
   * - Es
     - N × Sss - Ss squared
     - 36-bit unsigned

The widths hold every value that 12-bit samples can produce, including a window of -2,048 only.

NCC lane value
--------------

The NCC of a candidate is represented by its lane value, a signed integer in units of 2^-20
(Q2.20, 22 bits) limited to [-2^20, +2^20]. The lane value is the block's NCC. The argmax, the
tie rule, the valid threshold and the fit all use it, and it is defined bit-exactly here. All
operations are on unbounded integers, and ``>>`` is a right shift that discards bits.

#. If Ek = 0 or Es = 0, the lane value is 0.
#. Let A = abs(num). If A = 0, the lane value is 0.
#. Product of energies: P = Ek × Es, which is below 2^72.
#. Even normalization: z is the number of leading zeros of P as a 72-bit number, m = z >> 1, and
   Pn = P × 4^m, so that Pn lies in [2^70, 2^72).
#. Table: y0 = T[(Pn >> 61) - 512], where T is the table below, and u = Pn >> 40.
#. Newton step: t = (u × y0 × y0) >> 32, h = 3 × 2^32 - t, y1 = (y0 × h) >> 19.
#. Numerator: n is the number of leading zeros of A as a 37-bit number, and a24 =
   (A × 2^n) >> 13, which lies in [2^23, 2^24).
#. Product: p = a24 × (y1 >> 7), and s = 26 + n - m.
#. Rounding: v = (p + 2^(s - 1)) >> s, limited to at most 2^20. One Newton step never
   overshoots and the truncations only lower v, so the limit never engages in practice. It is
   kept so that the definition is bounded on its own.
#. The lane value is v when num is positive and -v when it is negative.

The table has 1,536 entries of 17 bits, T[e] = floor(2^16 / sqrt((512 + e + 0.5) / 2048) + 0.5)
for e from 0 to 1,535. It is a generated constant (``rtl/pst_rsqrt_table.sv``, written by
``rtl/gen/pst_rsqrt_table.py``).

The shift s always lies between 27 and 62, because A squared never exceeds P. Multiplying both
windows, or either of them, by a power of two changes m and n by the same amount, so such windows
give exactly the same lane value. The lane value lies within 2^-19 of the exact NCC,
num / sqrt(Ek × Es), for every input. Its error is dominated by the table step, which the Newton
step brings to about 1.5 × 2^-22, and by the final rounding of 2^-21.

Peak
----

The peak is the candidate with the largest lane value. Ties are broken in this order: the smaller
abs(b), then the smaller abs(a), then the smaller b, then the smaller a. When Ek = 0 every lane
value is zero, so the peak is (0, 0).

The sub-sample offset is fitted separately on each axis from the lane values c0 at the peak and
cm, cp at its two neighbours on that axis (a - 1 and a + 1 axially, b - 1 and b + 1 laterally).
With D = 2 × c0 - cm - cp and F = cp - cm:

* on an edge axis (abs(a) = 15 axially, abs(b) = 3 laterally) the offset is 0 and the axis's
  edge flag is set;
* otherwise, when D = 0, the offset is 0;
* otherwise q = floor(abs(F) × 2^14 / D), the offset magnitude is (q + 16) >> 5 in units of
  2^-10 sample, and it takes the sign of F.

Because c0 is the largest, abs(F) never exceeds D, q is at most 2^14 and the offset is at most
half a sample. The displacement on each axis is its integer offset times 1,024 plus the fitted
offset, in signed Q5.10.

The fit is exact only to the lane values. An error e in each lane value moves the offset by up to
e × (1 + 2 × abs(offset)) / D. With e = 2^-19 the displacement stays within 1/256 sample of a
double-precision fit when D is at least 1.2 × 10^-3 (D in units of NCC, 1,258 lane units). Below
this curvature floor the bound cannot be held, and the accuracy tests list such points instead of
counting them as misses.

Record
------

Each point gives one 64-bit record, written at output base + 8r.

.. list-table:: Record layout
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - Axial displacement in samples, signed Q5.10
   * - 31:16
     - Lateral displacement in lines, signed Q5.10
   * - 47:32
     - Peak NCC, signed Q1.15
   * - 48
     - Valid
   * - 49
     - Axial edge, abs(a) = 15 at the peak
   * - 50
     - Lateral edge, abs(b) = 3 at the peak
   * - 51
     - Zero energy, Ek = 0 or Es = 0 at the peak
   * - 52
     - Out of frame
   * - 63:53
     - Zero

The peak NCC is (lane + 16) >> 5 with the shift arithmetic, saturated to 0x7FFF. A lane value of
exactly 2^20 therefore reads 0x7FFF. Valid is set when none of the four flags is set and the peak
NCC, taken as a signed number, is at least the signed job threshold. The displacement never
exceeds 15.5 samples, so it needs no saturation.

Memory traffic
--------------

Reads fetch whole lines. A line of S samples is 2S bytes, split into bursts of 256 bytes at
offsets 0, 256 and so on from the line start, the last of which may be shorter. Each burst uses
INCR with 16-byte beats. The reference stream uses ID 0 and the search stream ID 1, and at most 8
read bursts are outstanding in total. Read data must return in order within an ID and may
interleave between IDs. ``axi_rready`` is a flop. It is low in reset and in the first cycle after
the synchronized release, and after that only in the cycle after one in which the read beat buffer
(four beats) and the read register together held three beats or more. The buffer fills that far
only after the band has held off a fill of the job. From the second cycle after the handshake of a
read error response, and from the third cycle after the handshake of a write error response,
``axi_rready`` stays high until the next job starts. Every line of the job inside the frame is read
once per stream, and lines outside the frame are never read.

Writes carry two records per beat, record r in bits 64 × (r mod 2) + 63 down to 64 × (r mod 2).
A burst covers the records of one aligned 256-byte block (32 records, 16 beats), and the last
burst of a job may be shorter. An odd record count leaves the upper half of the last beat unused,
and that beat has ``axi_wstrb`` = 16'h00FF. A burst's address is issued only once all its records
are in the block, and its first data beat is never offered before the cycle in which its
``axi_awvalid`` rises. ``axi_awvalid`` is low for at least one cycle between bursts. Several write bursts can be outstanding, and the responses are taken in
order.

Errors and abort
----------------

Any ``axi_rresp`` or ``axi_bresp`` other than OKAY aborts the running job. From the error on:

* no new read address is issued, an address handshake under way completes, and every remaining
  beat of the outstanding read bursts is accepted and discarded;
* no further point is dispatched and pending line fills are dropped;
* points already dispatched run to completion and their records are discarded;
* every write burst already issued completes, with its address handshake, every data beat through
  ``axi_wlast`` and its response, and no new burst is issued.

When all of this has finished the completion is posted with the status of the first error,
``IRQ_STATUS.job_aborted`` is set, and the next job starts with an empty band buffer. Records
already written stay in memory, so software must discard the job's output. A write burst counts
as issued from the cycle its ``axi_awvalid`` rises. No read or write address is offered for the
first time later than two cycles after the error response, so at most the addresses already
offered by then are still completed.

Timing
------

A point occupies an array for 120 cycles, and the two arrays together finish a point every 60
cycles in steady state. Each point's record is handed to the write side within 1,024 cycles of the
point's dispatch, and each point is dispatched within 4,096 cycles of the previous one, as long as
the memory keeps to three bounds:

* every read burst returns its last beat within 256 cycles of its address handshake;
* every write response returns within 256 cycles of the last data beat;
* ``axi_arready``, ``axi_awready`` and ``axi_wready`` each stay low against a valid for at most 16
  cycles in a row.

A cycle in which the memory is past one of these bounds counts toward neither bound, for every
point in flight and for the gap between dispatches alike. Examples are the 257th cycle after a read
burst's address handshake while its last beat is still due, and the 17th cycle of a write address
waiting for ``axi_awready``. A held write fills the record buffer and stops the arrays and the
dispatch behind it, and a held read leaves the band without the lines of the next point, so such a
wait delays every point and not only the one whose transfer is late. With ``axi_awready`` and
``axi_wready`` held low for 3,000 cycles against a write address, 16 of those cycles count and
2,984 do not. The proofs at the reduced size check the same bounds with their own constants.

Within this, ``pst_wdma`` takes a record within 8 + max(B + 2, R) + 15 R + 16 cycles, counted
from the first cycle in which that record and every record of a lower index have been offered.
R is the longest run of cycles in which ``axi_awready`` or ``axi_wready`` stays low against a
valid, and B the longest run of cycles in which a write whose address and last beat were taken has
no response. A record waits for the write channel at most once, when two full blocks sit in the
buffer and the older one still needs a response slot and its 16 beats. With B = 256 the bound is
282 cycles when AWREADY and WREADY never stall and 522 cycles when they stall for up to 16 cycles.
On the 4 by 4 grid of the proofs, a job of one block, no record waits for the write channel, and
every record is taken within 8 cycles whatever the write timing.

The throughput target is at most 821,000 cycles per full frame pair (192 by 2,048) over four
consecutive jobs with a 200-cycle read latency and random stalls on 25 % of the beats of every
channel, which is at least 700 frame pairs per second. The two arrays together must also be busy
at least 90 % of the time, which is at most 819,200 cycles per frame pair.

The record bound is the sum of the stage bounds below, plus the waits that one array's points
impose on each other. Note that an array takes a new point only while its drain buffer is empty
and the point before is in its last line, so at most two older points of the same array are still
ahead of a point when it is dispatched.

.. list-table:: Stage bounds of the record latency
   :header-rows: 1

   * - Term
     - From
     - To
     - Full size
   * - L
     - Dispatch
     - Last load word of the point, (H - 1) × B + ``LOAD_LATENCY`` + 2 × ``SEGMENT_WORDS`` - 1
     - 115
   * - C\ :sub:`corr`
     - Last load word
     - Capture into an empty drain buffer
     - 32
   * - D
     - First drain beat
     - Last drain beat, plus one (``DRAIN_CYCLES``)
     - 55
   * - N
     - Drain beat into the norm lanes
     - Candidate beat out of them (``NORM_LATENCY``)
     - 26
   * - P
     - First beat of a point at the peak unit
     - ``peak_norm_ready`` high again
     - 96, checked in every simulation
   * - R
     - First beat of a point at the peak unit
     - Record offered to the write side
     - Proved at the proof size only
   * - W
     - Record offered
     - Record taken by ``pst_wdma``
     - From the write manager proof
   * - S
     - First beat of the older of the two points ahead
     - Record of this point offered
     - Cycles with a record offered and not taken, at most 4 × W

P and R do not count the cycles in which ``peak_wdma_valid`` is high and ``wdma_peak_ready``
low, and S adds those cycles back. Four records at most can hold the peak unit's output
register in that span: the two points ahead and the two before them. With B = ``BEAT_CYCLES``,
H = ``KERNEL_LINES`` and C = L + C\ :sub:`corr` the dispatch-to-capture time, the two points
ahead have started their drains by

    A = max(C - H × B + 2, N + P - D + 3)

cycles after the dispatch, the point's own first drain beat comes by

    F = max(C + 2, A + D + 2, A + N + P + 2)

cycles after it, and the record is taken by

    T = F + N + R + W + S.

The first term of A is the point just ahead, which was dispatched at least H × B cycles earlier and
is captured at once. The second is that point waiting for the one before it, whose drain was over
by the dispatch. A captured point is in the full buffer one cycle later, so its first drain beat
comes two cycles after the capture at the earliest. One turn of the ready loop, from a first drain
beat to the next one on the same array, is N + P + 2 cycles: the lanes, the peak unit, one cycle
for ``norm_corr_ready`` to follow and one for the drain to start.

At full size with N = 26 and P = 96, A is 70 and F is 194 as long as C is at most 192 cycles, so T =
220 + R + W + S. The record bound of 1,024 then holds when R + W + S is at most 804. The correlator
captures a point KERNEL_SAMPLES + 3 cycles after the beat that starts its last line (proved at the
proof size), which gives C = H × B + KERNEL_SAMPLES + 3 = 147 cycles at full size. R at full size
was proved as 104 cycles before the fit and the divider gained pipeline stages for timing, and that
proof no longer finishes, so the full-size sum is not proved. The top-level tests check the whole
bound on every point. A loop of N + P + 2 cycles longer than the 120 cycles of a point would not
break the record bound, because the drain buffer then holds the next dispatch back. With N = 26 and
P = 96 the loop's bound is 124 cycles. In steady state the peak unit is ready again 65 cycles after
a point's first beat, so the loop takes 93 cycles and the two arrays keep their rate of a point
every 60 cycles.

At the reduced size (a 2 by 3 array, a 3 by 2 kernel and B = 8) the proofs use L = 15, P = 100 and R
= 160, and the band dispatches the next point within 100 cycles of the previous one when its line
source takes a request within 4 cycles and sends a beat of every stream with lines outstanding at
least every 4 cycles. The top-level tests check the record bound on every point and the dispatch
bound on every point after the first of its job, and leave out of both counts the cycles in which
the memory is past one of the three bounds above.

Speckle test setting
--------------------

Synthetic speckle models a cardiac phased-array probe at a centre frequency of 3.5 MHz sampled at
20 MHz (5.7 samples per period). Scatterers are independent Gaussian amplitudes, one per sample and
line. They are convolved axially with a Gaussian-windowed cosine pulse of 60 % fractional
bandwidth at -6 dB, and laterally with a Gaussian beam profile of standard deviation 0.8 line. The
search frame is the reference frame shifted axially by a known sub-sample amount, applied as a
phase ramp in the Fourier domain over a frame padded by 64 samples at each end, with no lateral
shift. Both frames are scaled to an RMS of 400, rounded and limited to +/-2,047.

Unit interfaces
---------------

The units exchange the packed types of ``pst_pkg``: ``pst_job_t`` (job parameters),
``pst_point_t`` (point descriptor: raster index, grid coordinates, out-of-frame, last point of the
job), ``pst_line_t``, ``pst_corr_beat_t`` and ``pst_wstat_beat_t`` (drain beats),
``pst_lane_beat_t`` (candidate beat) and ``pst_record_t`` (record with its raster index). Signals
are named source, destination and meaning (``band_corr_beat``). Each array has its own ``pst_corr``,
``pst_wstat``, ``pst_norm`` and ``pst_peak``, and array-indexed signals of ``pst_band`` and
``pst_wdma`` use index 0 and 1.

Job control
~~~~~~~~~~~

``csr_unit_job`` holds the active job from the cycle of ``csr_unit_start`` until the job is posted.
``csr_unit_start`` is a one-cycle pulse. ``csr_unit_abort`` is high from the cycle after the first
error until the job is posted. Every unit returns to its idle state on ``csr_unit_start``.
``rdma_csr_error`` and ``wdma_csr_error`` pulse in the cycle after the AXI handshake that carried
the error response, so errors on the same clock edge reach ``pst_csr`` in the same cycle. Error
and done pulses while no job runs are ignored.

.. list-table:: Job control signals
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``csr_unit_job``
     - csr
     - rdma, band, peak, wdma
     - Active job parameters
   * - ``csr_unit_start``
     - csr
     - rdma, band, wdma
     - Job start pulse
   * - ``csr_unit_abort``
     - csr
     - rdma, band, wdma
     - Abort in progress
   * - ``rdma_csr_error``
     - rdma
     - csr
     - Pulse for each read beat with an error response
   * - ``wdma_csr_error``
     - wdma
     - csr
     - Pulse for each write response with an error
   * - ``wdma_csr_done``
     - wdma
     - csr
     - Pulse when the last write response of a job returned without error
   * - ``wdma_csr_records``
     - wdma
     - csr
     - Records of the job whose write response returned OKAY
   * - ``*_csr_idle``
     - rdma, band, wdma, each corr, norm and peak
     - csr
     - The unit holds no work of the job

``rdma_csr_idle`` is high when no read burst is outstanding or queued. ``band_csr_idle`` is high
when no line request is pending or unfilled, no dispatched point is still being loaded and, unless
the job is aborting, every line has been requested and every point dispatched. ``wdma_csr_idle`` is high
when no write burst is outstanding. It can be high while records wait for their burst, which is
harmless because the sequencer also waits for ``wdma_csr_done``. ``wdma_csr_done`` never pulses
with or after a ``wdma_csr_error`` pulse, nor after the first cycle of ``csr_unit_abort``. Abort
rises a cycle after a read error pulse, so done can still pulse together with ``rdma_csr_error``
or in the cycle abort rises, and the sequencer then posts the read error all the same.
``corr_csr_idle``, ``norm_csr_idle`` and ``peak_csr_idle``
are high when no point is inside that unit, including its output registers. A point that moves
between units is held by one of them in every cycle, so the AND of all idle signals is high only
when the job has drained. The sequencer ends a job when all units are idle and either
``wdma_csr_done`` has been seen or an error has. It ignores the idle signals in the cycle of
``csr_unit_start`` and the cycle after it, because the units go busy one cycle after the start.

Line fills
~~~~~~~~~~

The band requests whole lines and ``pst_rdma`` returns their beats in request order per stream.

.. list-table:: Band and read manager
   :header-rows: 1

   * - Signal
     - Dir from band
     - Width
     - Meaning
   * - ``band_rdma_req_valid``
     - out
     - 1
     - Line request
   * - ``band_rdma_req_stream``
     - out
     - ``pst_stream_e``
     - Reference or search
   * - ``band_rdma_req_line``
     - out
     - 8
     - Line number, always inside the frame
   * - ``rdma_band_req_ready``
     - in
     - 1
     - Request taken
   * - ``rdma_band_fill_valid``
     - in
     - 1
     - Fill beat
   * - ``rdma_band_fill_stream``
     - in
     - ``pst_stream_e``
     - Stream of the beat
   * - ``rdma_band_fill_data``
     - in
     - 128
     - Eight samples
   * - ``rdma_band_fill_last``
     - in
     - 1
     - Last beat of the line
   * - ``band_rdma_fill_ready``
     - out
     - 2
     - Fill beat accepted, per stream (index 0 reference, 1 search)

``band_rdma_req_valid`` holds its stream and line until ``rdma_band_req_ready``, and
``csr_unit_abort`` withdraws a pending request. The band requests the line whose first user is
the earlier point row first, and the order between the two streams is otherwise free.
``band_rdma_fill_ready`` is high in every cycle after reset, and beats that arrive during an
abort are taken and dropped. A fill beat transfers when ``rdma_band_fill_valid`` and the ready of its stream are both high.
Beats of one line arrive in address order. After an error ``pst_rdma`` forwards no more beats, and
``rdma_band_fill_valid`` may fall without a transfer. Until the next start it keeps taking line
requests and drops them.

Array loads
~~~~~~~~~~~

The band runs a beat of ``BEAT_CYCLES`` (24) cycles and marks its first cycle with
``band_corr_beat``, shared by both arrays. A point takes five beats of compute on its array, one
per kernel line. During the beat before kernel line l is computed, the band loads that line into
the array: for each of the seven rows the eight segment words of search line y + b + l - 2
(``band_corr_seg_*``), and the four kernel words of reference line y + l - 2
(``band_corr_kern_*``). Segment word w holds samples x - 32 + 8w to x - 25 + 8w, and the 54
samples of the row are those from x - 27, at offset 5. Kernel word w holds samples x - 16 + 8w
to x - 9 + 8w, and the kernel line is the 24 samples from offset 4. Words outside the frame
arrive as zero. The RAMs are read for array 0 in cycles 0 to 7 of the beat (search) and 0 to 3
(reference), and for array 1 in cycles 8 to 15 and 8 to 11. A word read in cycle c reaches the
array in cycle c + 4 (``LOAD_LATENCY``), so the last word arrives in cycle 19, and the array
switches to the loaded line at the next ``band_corr_beat``. At reduced sizes array 1's slots start
at cycle ``SEGMENT_WORDS``.

.. list-table:: Band to one array
   :header-rows: 1

   * - Signal
     - Dir from band
     - Width
     - Meaning
   * - ``band_corr_beat``
     - out
     - 1
     - First cycle of a beat, common to both arrays
   * - ``band_corr_line_valid``
     - out
     - 1
     - A line is announced, in the cycle of its first load word
   * - ``band_corr_line``
     - out
     - ``pst_line_t``
     - Line 0 (first) or 4 (last) of a point, and the point descriptor
   * - ``band_corr_seg_valid``
     - out
     - 1
     - Segment words on every row
   * - ``band_corr_seg_index``
     - out
     - 3
     - Word index w
   * - ``band_corr_seg_word``
     - out
     - 7 × 128
     - One word per row, row b + 3
   * - ``band_corr_kern_valid``
     - out
     - 1
     - Kernel word
   * - ``band_corr_kern_index``
     - out
     - 2
     - Word index w
   * - ``band_corr_kern_word``
     - out
     - 128
     - Kernel word
   * - ``corr_band_ready``
     - in
     - 1
     - The array can start a new point at the next beat

The band samples ``corr_band_ready`` in the cycle of ``band_corr_beat`` and loads line 0 of a new
point into that array during the beat only when it was high and the array's previous point, if
any, is in its last line. ``pst_corr`` raises ready, as seen in the cycle of ``band_corr_beat``, only when no point is
partly loaded, at most one point has not yet entered its drain buffer, and the drain buffer is
empty in that cycle. The words of a line arrive in increasing index order, word 0 in the cycle of
``band_corr_line_valid``, and no load word arrives in the cycle of ``band_corr_beat``. ``pst_wstat`` receives the same load signals as
its ``pst_corr``.

Dispatch and band lines
~~~~~~~~~~~~~~~~~~~~~~~

The band keeps a window of 13 consecutive search lines and 7 reference lines, line n in search RAM
n mod 13 and reference RAM n mod 7. At job start the windows begin at lines -5 and -2, lines
outside the frame are resident without a fetch, and the band requests the lines inside the frame
in line order. A point is in flight from its dispatch until its fifth line has been loaded. A
search line n retires when the oldest point in flight or waiting has y - 5 > n, and a reference
line when it has y - 2 > n. A retired RAM is requested for the next line of its stream. Point r
is dispatched at a beat boundary to an array that is ready, once search line min(y + 5, L - 1)
and reference line min(y + 2, L - 1) are resident. At most one point is dispatched per beat, and
array 0 takes it when both arrays are free and ready. ``band_corr_line_valid`` is high once per
line load, with its first word, and the word and index fields are meaningful only while their
valid is high.

Drain
~~~~~

``pst_corr`` drives the drain. In the cycle its drain buffer takes a point it asserts
``corr_wstat_capture``, and both units load their 217 sums for that point at the end of the cycle.
The first drain beat comes in the cycle after one in which the buffer is full and
``norm_corr_ready`` is high, and the drain then presents four candidates per cycle for 55 cycles without a stall, candidate 4d + q on lane q in
drain cycle d (only lane 0 in the last). ``corr_norm_valid`` and ``corr_wstat_shift`` are high in
each of those cycles. ``wstat_norm_beat`` carries the statistics of the candidates that
``corr_norm_beat`` carries in the same cycle, plus Sk and Skk of the point. ``pst_wstat`` holds
the statistics of a point in its drain buffer by the first drain beat, which at full size is
well before the capture. Back-to-back points need K + 5 + 55 cycles at most in the five beats of a
point (84 of 120 at full size).

.. list-table:: Corr, wstat, norm and peak
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``corr_wstat_capture``
     - corr
     - wstat
     - Drain buffers take the finished point
   * - ``corr_wstat_shift``
     - corr
     - wstat
     - Drain buffers advance by four candidates
   * - ``corr_norm_valid``
     - corr
     - norm
     - Drain beat valid
   * - ``corr_norm_beat``
     - corr
     - norm
     - ``pst_corr_beat_t``: first, last, lane valid, Sks, point descriptor
   * - ``wstat_norm_beat``
     - wstat
     - norm
     - ``pst_wstat_beat_t``: Ss, Sss, Sk, Skk
   * - ``norm_corr_ready``
     - norm
     - corr
     - A whole point can be taken
   * - ``norm_peak_valid``
     - norm
     - peak
     - Candidate beat valid
   * - ``norm_peak_beat``
     - norm
     - peak
     - ``pst_lane_beat_t``: first, last, lane valid, lane values, Es zero per lane, Ek zero
   * - ``peak_norm_ready``
     - peak
     - norm
     - The peak unit can take a whole point
   * - ``peak_wdma_valid``
     - peak
     - wdma
     - Record valid
   * - ``peak_wdma_record``
     - peak
     - wdma
     - ``pst_record_t``
   * - ``wdma_peak_ready``
     - wdma
     - peak
     - Record taken

The norm lanes have a fixed latency of 26 cycles (``NORM_LATENCY``) and never stall.
``norm_corr_ready`` is ``peak_norm_ready`` masked while a point is inside the lanes. In steady
state the peak unit raises ``peak_norm_ready`` again 65 cycles after the first beat of a point
reached it, and its bound is 96 cycles, not counting cycles in which ``peak_wdma_valid`` is high and
``wdma_peak_ready`` low. ``norm_corr_ready`` may follow ``peak_norm_ready`` one cycle late, and the
next drain starts in the cycle after that. The loop from one drain start to the next therefore
takes 26 + 65 + 2 = 93 cycles in steady state, well inside the 120 cycles of a point, and at most
26 + 96 + 2 = 124 cycles. The norm and peak unit test (``unit/normpeak`` in ``make test``) prints
both steady-state figures. Lanes whose valid bit is low carry no defined lane value or Es-zero flag.

Reduced sizes
-------------

The array, kernel and band sizes are parameters of ``pst_top`` (``ARRAY_ROWS``, ``ARRAY_COLS``,
``KERNEL_SAMPLES``, ``KERNEL_LINES``, ``SEARCH_RAMS``, ``REF_RAMS``), so proofs and layout can
run smaller. With R rows, C columns, K kernel samples and H kernel lines, b runs from -(R / 2) to
R - 1 - R / 2, a from -(C / 2) to C - 1 - C / 2, the kernel covers lines y - H / 2 onwards and
samples x - K / 2 onwards, all divisions rounding down. N is K × H, and an edge axis is one whose
peak offset is at either end of its range. The segment and kernel word counts, the
segment and kernel offsets and the beat length follow from the functions in ``pst_pkg``. The
proofs use a 2 by 3 array, a 3 by 2 kernel, a 6-line band and a 4 by 4 grid.
