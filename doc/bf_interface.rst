Pomfret-STE beamformer interface specification
==============================================

The beamformer turns plane-wave channel data into the RF frames that the tracker reads. For each
transmit angle it delays and sums the channel records of every element into each pixel of a frame
of L lines by S samples, and it sums the images of up to 8 angles coherently. Software queues frame
jobs through APB registers, the block reads channel data over an AXI4 read port and writes the
compounded frame over an AXI4 write port in the tracker's frame format. This document specifies
what is seen at the ports and in the registers, the arithmetic bit-exactly, and the interfaces
between the units inside ``pst_bf_top``. A testbench or a reference model needs nothing else.

Sizes below are those of the full build: E = 128 elements, groups of 4 lines, bands of 256
samples and windows of up to 512 samples. A reduced build changes E, the band length B, the largest
window and the frame limits through the parameters of ``pst_bf_top`` (see Reduced builds). Every
formula is written for a general E and B.

Ports
-----

``pst_bf_top`` has one clock and one reset. Every output is driven from a flop.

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
     - 10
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
     - Ignored
   * - ``apb_prdata``
     - out
     - 32
     - Read data
   * - ``apb_pready``
     - out
     - 1
     - Ready
   * - ``apb_pslverr``
     - out
     - 1
     - Error, only for a refused push

.. list-table:: AXI4 manager, read channels
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``axi_arvalid``, ``axi_arready``
     - out, in
     - 1, 1
     - Read address handshake
   * - ``axi_arid``
     - out
     - 4
     - Always 0
   * - ``axi_araddr``
     - out
     - 40
     - Burst start address, 32-byte aligned
   * - ``axi_arlen``
     - out
     - 8
     - Beats minus one, 1 to 15 (always an even number of beats)
   * - ``axi_arsize``, ``axi_arburst``
     - out
     - 3, 2
     - Always 4 (16 bytes) and INCR
   * - ``axi_arcache``, ``axi_arprot``
     - out
     - 4, 3
     - Always 4'b0011 and 3'b000
   * - ``axi_rvalid``, ``axi_rready``
     - in, out
     - 1, 1
     - Read data handshake
   * - ``axi_rid``
     - in
     - 4
     - Ignored (one ID)
   * - ``axi_rdata``
     - in
     - 128
     - Read data, eight 16-bit samples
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
   * - ``axi_awvalid``, ``axi_awready``
     - out, in
     - 1, 1
     - Write address handshake
   * - ``axi_awid``
     - out
     - 4
     - Always 0
   * - ``axi_awaddr``
     - out
     - 40
     - Burst start address, 32-byte aligned, within one 256-byte block
   * - ``axi_awlen``
     - out
     - 8
     - Beats minus one, 1 to 15
   * - ``axi_awsize``, ``axi_awburst``
     - out
     - 3, 2
     - Always 4 (16 bytes) and INCR
   * - ``axi_awcache``, ``axi_awprot``
     - out
     - 4, 3
     - Always 4'b0011 and 3'b000
   * - ``axi_wvalid``, ``axi_wready``
     - out, in
     - 1, 1
     - Write data handshake
   * - ``axi_wdata``
     - out
     - 128
     - Eight output samples
   * - ``axi_wstrb``
     - out
     - 16
     - Always all ones
   * - ``axi_wlast``
     - out
     - 1
     - Last beat of a burst
   * - ``axi_bvalid``, ``axi_bready``
     - in, out
     - 1, 1
     - Write response handshake
   * - ``axi_bid``
     - in
     - 4
     - Ignored (one ID)
   * - ``axi_bresp``
     - in
     - 2
     - Write response, anything other than OKAY is an error

``axi_rready`` and ``axi_bready`` are high from the second cycle after the synchronized reset
release, so read data and write responses are never stalled by the block after that. Read data is
matched to the bursts in the order they were requested, as AXI requires for one ID, and write data
is sent in the order of the write addresses.

Reset
-----

``rst_n`` asserts asynchronously and is released through a two-flop synchronizer, so the logic
leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises. While the synchronized
reset is asserted every VALID and READY output, ``apb_pready``, ``apb_pslverr`` and ``irq`` are
low, so no port accepts or offers a transfer. Reset empties both queues, sets every register to
its reset value, abandons the running job and drops every outstanding AXI transfer, so the AXI
subordinates must be reset together with the block.

An APB access whose setup phase comes while the synchronized reset is still asserted is taken at
the end of the first cycle after the release, as if its setup phase had come then, and a read
returns the values of that cycle. An access set up in the cycle that ends with the first rising
edge of ``clk`` after ``rst_n`` rises therefore completes in its third access cycle, and one set up
in the next cycle (which ends with the release) in its second. Later accesses follow the
wait-state rule of the Registers section.

Registers
---------

All registers are 32 bits wide. An access takes effect at the end of its setup phase
(``apb_psel`` high, ``apb_penable`` low): writes, pushes, pops, aborts and write-one-to-clear
change state at that clock edge, and a read returns the values of that cycle. Every access phase
after the first cycle after reset completes without wait states, with one exception. A push
whose setup phase comes two cycles after the setup phase of a write at offset 0x040 or above
(that is, directly after that write's access phase) is held for one wait state, with
``apb_pready`` low in its first access cycle. The push then takes effect at the end of that wait
state, as if its setup phase had come one cycle later, and completes in its second access cycle.
An abort in the same write still takes effect at the end of the setup phase. Software that leaves
one idle cycle between a staging write and the push never sees a wait state. Reads of unmapped addresses
return zero and writes to them or to read-only registers are ignored, both without
``apb_pslverr``. ``apb_pstrb`` selects the bytes written in the read-write registers. Fields are
right-aligned in their bytes, bits outside a field are not stored and read as zero, and signed
fields are two's complement.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5042_0100
     - Block identifier and revision
   * - 0x004
     - ``CONFIG``
     - RO
     - see text
     - 9:0 elements E, 13:10 lines per group, 23:14 band length B, 31:24 largest window in
       16-sample words
   * - 0x008
     - ``CONTROL``
     - WO
     - n/a
     - 0 push, 1 abort. Writing 1 to a bit performs the action whatever ``apb_pstrb``, and reads
       return zero
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - 0 busy, 1 aborting, 2 waiting for a completion entry, 6:4 job queue level (0 to 4),
       10:8 completion queue level (0 to 4), 23:16 active tag
   * - 0x010
     - ``IRQ_STATUS``
     - RO, W1C
     - 0
     - 0 completion pending (read-only), 1 push refused (W1C)
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - 1:0 enables of the ``IRQ_STATUS`` causes
   * - 0x018
     - ``COMPLETION``
     - RO, pop on read
     - 0
     - 7:0 tag, 9:8 status, 10 window overflow, 31 entry valid
   * - 0x01C
     - ``COMPLETION_OVERFLOW``
     - RO
     - 0
     - 23:0 overflow count of the head entry
   * - 0x020
     - ``COMPLETION_SATURATED``
     - RO
     - 0
     - 23:0 saturated sample count of the head entry
   * - 0x040
     - ``CH_BASE_LO``
     - RW
     - 0
     - Channel data base, address bits 31:0
   * - 0x044
     - ``CH_BASE_HI``
     - RW
     - 0
     - 7:0 channel data base, address bits 39:32
   * - 0x048
     - ``CH_PITCH``
     - RW
     - 0
     - Bytes from one element's record to the next
   * - 0x04C
     - ``ANGLE_STRIDE``
     - RW
     - 0
     - Bytes from one angle's records to the next
   * - 0x050
     - ``RECORD_SAMPLES``
     - RW
     - 0
     - 15:0 record length R in samples
   * - 0x054
     - ``OUT_BASE_LO``
     - RW
     - 0
     - Frame base, address bits 31:0
   * - 0x058
     - ``OUT_BASE_HI``
     - RW
     - 0
     - 7:0 frame base, address bits 39:32
   * - 0x05C
     - ``OUT_PITCH``
     - RW
     - 0
     - Bytes from one output line to the next
   * - 0x060
     - ``LINES``
     - RW
     - 0
     - 7:0 line count L
   * - 0x064
     - ``SAMPLES``
     - RW
     - 0
     - 11:0 sample count S per line
   * - 0x068
     - ``ANGLES``
     - RW
     - 0
     - 3:0 angle count N
   * - 0x06C
     - ``WINDOW``
     - RW
     - 0
     - 9:0 window length W in samples
   * - 0x070
     - ``SHIFT``
     - RW
     - 0
     - 4:0 output shift
   * - 0x074
     - ``TAG``
     - RW
     - 0
     - 7:0 job tag
   * - 0x080
     - ``ELEM_PITCH``
     - RW
     - 0
     - 9:0 element pitch p_e, unsigned Q4.6 samples
   * - 0x084
     - ``LINE_PITCH``
     - RW
     - 0
     - 7:0 line pitch p_l, unsigned Q2.6 samples
   * - 0x088
     - ``X0``
     - RW
     - 0
     - 17:0 lateral position x_0 of line 0, signed Q12.6 samples
   * - 0x08C
     - ``Z0``
     - RW
     - 0
     - 16:0 depth z_0 of sample 0, unsigned Q11.6 samples
   * - 0x090
     - ``FNUM``
     - RW
     - 0
     - 7:0 F-number, unsigned Q3.5
   * - 0x100 + 8a
     - ``ANGLE_TRIG[a]``
     - RW
     - 0
     - 15:0 sin θ_a, 31:16 cos θ_a, both signed Q1.15, for a = 0 to 7
   * - 0x104 + 8a
     - ``ANGLE_TIME[a]``
     - RW
     - 0
     - 21:0 time offset t_a, signed Q16.6 samples
   * - 0x200 + 4i
     - ``WEIGHT[i]``
     - RW
     - 0
     - 11:0 apodization weight, unsigned, for i = 0 to 31

``CONFIG`` reads 0x2040_1080 in the full build (E = 128, 4 lines per group, B = 256, 32 words).

``STATUS.busy`` is high from the cycle a job starts until its completion is posted, and
``STATUS.aborting`` from the cycle after its error or abort until then. ``STATUS.active_tag`` holds
the tag of the running or last job. ``STATUS`` bit 2 is high while the job queue is not empty, no
job runs and the completion queue is full, which is the only case in which a queued job waits.

``IRQ_STATUS.completion_pending`` is high while the completion queue holds at least one entry.
``IRQ_STATUS.push_refused`` is set by a refused push and cleared by writing 1 with
``apb_pstrb[0]`` high. ``irq`` is registered and equals the OR over both causes of ``IRQ_STATUS``
and ``IRQ_ENABLE`` as they were in the previous cycle.

Jobs
----

A job is described by the staging registers from ``CH_BASE_LO`` to ``TAG``, the geometry registers
from ``ELEM_PITCH`` to ``FNUM``, the angle table and the weight table. A write of 1 to
``CONTROL.push`` checks all of them together and, when they pass, copies all of them into the tail
of the job queue. The job then runs with exactly that copy, so later writes to any of these
registers affect only later pushes. The registers keep their values, so software can change one
field and push again. A push is accepted when all of the following hold, and it is refused
otherwise:

* the job queue holds fewer than 4 entries at the start of the cycle;
* ``CH_BASE``, ``CH_PITCH`` and ``ANGLE_STRIDE`` have bits 4:0 clear (32-byte aligned);
* R is from 16 to 32,768 and a multiple of 16;
* ``OUT_BASE`` and ``OUT_PITCH`` have bits 7:0 clear, and ``OUT_PITCH`` is at least 2S;
* L is from 1 to 192, S is from 16 to 2,048 and a multiple of 16, N is from 1 to 8;
* W is from 32 to 512 and a multiple of 16;
* the output shift is at most 23;
* p_e is not zero, p_l is from 1 to 224 (3.5 samples), z_0 is at least 1,024 (16 samples) and F
  is at least 32 (1.0);
* for every angle a below N, \|sin θ_a\| is at most 11,207 and cos θ_a is at least 30,792 (20° in
  Q1.15);
* the job's channel records and its output frame lie below 2^40, that is
  ``CH_BASE + (N - 1) × ANGLE_STRIDE + (E - 1) × CH_PITCH + 2R`` and
  ``OUT_BASE + (L - 1) × OUT_PITCH + 2S`` are at most 2^40, computed without wrapping. A record
  or a frame may end exactly at 2^40. For example, with E = 128, N = 1, ``CH_PITCH`` = 0x1_0000
  and R = 4,096, the highest ``CH_BASE`` accepted is 2^40 - 0x7F_2000.

A refused push completes with ``apb_pslverr`` high, leaves the queue unchanged and sets
``IRQ_STATUS.push_refused``. The table and geometry registers of angles at or above N are not
checked and are not used.

The head job starts when no job runs or the running job's completion is posted in that cycle, the
job queue is not empty and the completion queue holds fewer than 4 entries, counting one posted in
that cycle. Every running job therefore has a completion entry free for it, and a completion is
never lost. While the completion queue is full the head job waits, ``STATUS`` bit 2 is high and the
job queue stays as it is, so pushes to a full queue are refused. The job starts in the cycle after
its start condition holds and leaves the job queue at that edge. After a posting the next job
therefore leaves the queue at the posting edge, its ``csr_unit_start`` comes in the following cycle,
and ``STATUS.busy`` stays high from one job to the next. Jobs run one at a time. A job ends when its
last write response has returned, or after an error or an abort when the abort sequence below has
finished. Its completion entry then enters the completion queue, and the next job can start in the
following cycle.

A completion entry holds the tag, the status, the window-overflow flag, the overflow count and the
saturated sample count (see Arithmetic). For a job that ends in error or abort the counts cover
what was processed before it stopped, which depends on timing, so they are at most the counts of
the whole job. The status codes are 0 (done), 1 (read error), 2 (write
error) and 3 (aborted). Both counts saturate at 2^24 - 1. ``COMPLETION_OVERFLOW`` and
``COMPLETION_SATURATED`` show the head entry without removing it, and read zero when the queue is
empty. A read of ``COMPLETION`` returns the head entry with bit 31 set and removes it. A read of
an empty completion queue returns zero and changes nothing.

A write of 1 to ``CONTROL.abort`` while a job runs aborts it with status 3, unless an error has
already decided its status. With no job running it is ignored, and it never affects queued jobs.
A write with both bits set pushes and aborts.

Where requests meet in one cycle the outcomes are these:

.. list-table:: Collisions
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - Push and job start
     - Both take effect. The push sees the queue level at the start of the cycle, so a push to a
       full queue is refused even when a job leaves the queue in the same cycle.
   * - Push and a write to a staging, geometry or table register
     - Not possible on one APB port. A push copies the values of the start of its cycle.
   * - Completion posted and ``COMPLETION`` read
     - The read returns the previous head, or zero when the queue was empty, and the new entry is
       kept
   * - Completion posted and job start
     - Not possible, a job starts at the earliest in the cycle after the previous one's completion
   * - W1C of ``push_refused`` and a refused push
     - Not possible on one APB port, because both are writes
   * - Push and completion posted
     - Both take effect. The push sees the job queue level at the start of the cycle, and the
       completion enters the completion queue.
   * - W1C of ``IRQ_STATUS`` and completion posted
     - ``push_refused`` is cleared, and ``completion_pending`` follows the completion queue, which
       the write does not touch
   * - Read error and write error
     - The status is read error
   * - Error or abort after another error or abort
     - The first decides the status. A read error and an abort in one cycle give read error, a
       write error and an abort in one cycle give write error.
   * - Abort in the cycle of the job's last write response, or later until its completion is
       posted
     - The job completes with status done and ``STATUS.aborting`` stays low, because its last
       response has returned. A write error carried by that last response itself still gives status
       write error.

Channel data and frames in memory
---------------------------------

The record of element e (0 to E - 1) for angle a starts at byte address
``CH_BASE + a × ANGLE_STRIDE + e × CH_PITCH`` and holds R samples. Sample i of a record is the
16-bit little-endian word at byte offset 2i. Bits 11:0 hold the sample in two's complement (-2,048
to +2,047) and bits 15:12 are ignored. One 128-bit beat carries eight samples, sample 8w + p in bits
16p + 15 down to 16p of beat w. A sample index i outside 0 to R - 1 reads as zero (s[i] = 0) and is
never fetched. Because of the push check, every address the block issues lies below 2^40 and
no burst wraps.

The output frame has L lines of S samples. Sample k of line l is written at byte address
``OUT_BASE + l × OUT_PITCH + 2k`` as a 16-bit word holding the 12-bit output sign-extended to 16
bits, in the same beat layout. Bytes from 2S up to the line pitch are never written.

Geometry
--------

Distances are measured in samples, the distance sound travels in one channel sample period, and
every position is held as an exact integer in a fixed-point unit. We write Q6 for units of 1/64
sample and Q7 for units of 1/128 sample. The register values are written in capitals (``PE``,
``PL``, ``X0``, ``Z0``, ``F5``, ``SIN_a``, ``COS_a``, ``T_a``), all integers.

* Element e sits at lateral position XE_e = (2e - (E - 1)) × PE in Q7, that is x_e = (e - 63.5) p_e.
* Line l (0 to L - 1) sits at XL_l = X0 + l × PL in Q6.
* Output sample k (0 to S - 1) of every line sits at depth ZK_k = Z0 + 32k in Q6, that is
  z_k = z_0 + k/2.
* The lateral offset of line l from element e is DX = 2 × XL_l - XE_e in Q7.

Arithmetic
----------

Every value below is an exact integer function of the job's copy of the registers and the channel
samples. Shifts of signed values are arithmetic, so x >> n is floor(x / 2^n).

Transmit delay
  TXACC(l, k, a) = T_a × 2^15 + ZK_k × COS_a + XL_l × SIN_a, in units of 2^-21 sample, and
  TX = (TXACC + 2^14) >> 15 in Q6 (rounded to nearest, halves up).

Receive distance
  RT = (2 × ZK_k)^2 + DX^2 in units of 2^-14 sample squared, and RX = (isqrt(RT) + 1) >> 1 in Q6,
  where isqrt is the exact integer square root (the largest q with q^2 ≤ RT). RX is 64 r rounded
  to nearest with halves up, r = sqrt(z_k^2 + (x_l - x_e)^2).

Delay
  D = TX + RX in Q6, D16 = (D + 2) >> 2 in units of 1/16 sample, n = D16 >> 4 and f = D16 & 15.

Interpolation
  v = s[n] + (((s[n+1] - s[n]) × f + 8) >> 4). v lies between s[n] and s[n+1], so it is a 12-bit
  value.

Apodization
  For the 16-sample segment j = k >> 4, ZS_j = Z0 + 512 j in Q6 is the depth of its first sample
  and RZ_j = floor(2^26 / ZS_j) its reciprocal (at most 2^16). The weight index of line l and
  element e in segment j is idx = (F5 × \|DX\| × RZ_j) >> 26, and the weight is
  wt = WEIGHT[idx] for idx below 32 and 0 otherwise. idx approximates 64 F \|x_l - x_e\| / z_s, so
  the aperture half-width is about z / (2F).

Pixel sum
  P(l, k, a) = sum over e of v × wt (31-bit signed), with v taken as 0 for a pair outside its
  lane's samples (below).

Compound sum and output
  A(l, k) = sum over a of P(l, k, a) (34-bit signed). With the output shift h,
  y = A for h = 0 and y = (A + 2^(h-1)) >> h otherwise, then saturated to -2,048 to +2,047. A
  sample is counted as saturated when saturation changed it.

Window
  For band b (output samples 256b to min(256b + 256, S) - 1) and angle a the block loads samples
  WS to WS + W - 1 of each record, where
  LB = T_a × 2^15 + ZT × (2^15 + COS_a) + min(X0 × SIN_a, XL_(L-1) × SIN_a) with ZT = Z0 + 32 × 256b,
  and WS = (((LB >> 21) - 1) >> 4) × 16. LB is the lowest delay of the band in units of 2^-21 sample,
  because r ≥ z, so n ≥ WS for every pixel of the band.

Lane samples and overflow
  Each element's lane holds two consecutive 16-sample words of the window for the four lines of
  a group. At depth k of a group, let m be the smallest n over the group's unmasked lines (lines
  below L), irrespective of weight. The lane holds window words c and c + 1, with
  c = min(max((m - WS) >> 4, 0), W/16 - 2), that is samples WS + 16c to WS + 16c + 31. A pair is
  inside when WS + 16c ≤ n and n + 1 ≤ WS + 16c + 31, and then v is computed as above. Otherwise v
  is taken as 0. A pair of an unmasked line with a nonzero weight that is not inside sets the
  window-overflow flag and adds one to the job's overflow count, so each line, depth and element
  counts once for every angle in which its pair is not inside. Pairs with a zero weight or a masked
  line are never counted.

Ranges
  With the register limits above, z_k lies from 16 to 3,072 samples, \|x_l - x_e\| is below 3,740
  samples, RT is below 2^39, RX below 2^19, D and n within ±2^17, TXACC within ±2^39, and the
  products v × wt within ±2^23. The receive distance advances by 0 to 33 in Q6 from one depth to
  the next, and the change of that advance is -1 to +2 once z is at least 16 samples, which the
  lane's distance walk relies on.

Window length for software
  The job's W must cover the spread of delays of a band. A sufficient length is
  W = 16 × ceil((B + 19 + \|x_(L-1) - x_0\| × max\|sin θ_a\| + z_max × (sqrt(1 + 1/(4F^2)) - 1)) / 16),
  where z_max is the depth of the frame's last sample, because within a band the transmit and
  depth terms grow by at most B - 1 samples, the lateral term spans the line positions, the
  aperture adds at most r - z for a nonzero weight, and the rounding of WS and of the delays adds at
  most 19. For the throughput geometry of the architecture document the formula gives 384, and
  368 already gives no overflow there. Line pitches up to 3.5 samples keep a group's four lines
  within the lane's two words at any allowed angle.

Processing order
----------------

A frame is processed in bands of B = 256 output samples (the last may be shorter), and within a
band the angles run in order 0 to N - 1. Within an angle the lines run in groups of 4 from line 0
(the last group may be partial, and its lines at or above L are masked). A group computes one depth
per cycle for its 4 lines.

Read traffic
  For band b and angle a the block reads, element by element in ascending order and within an
  element in ascending address order, every 16-sample word of the window WS to WS + W - 1 that
  lies inside the record. Words outside the record are not read. A burst holds consecutive words
  of one element, starts 32-byte aligned, never crosses a 256-byte boundary and has at most 16
  beats. The burst boundaries are otherwise free. At most 16 bursts are outstanding. Loads of the
  next band and angle run while the current one computes, so read bursts of two windows can
  interleave only at the boundary between one load and the next, which stays in order.

Write traffic
  When the last angle of a band runs, each unmasked line of a group has its segment of the band
  written to ``OUT_BASE + l × OUT_PITCH + 512 b``, 2 × B_b bytes for a band of B_b samples, in
  bursts of 16 beats at 256-byte boundaries (the last may be shorter). Segments are written in
  the order of their groups and lines, and every segment of a job is written exactly once unless
  the job ends in error or abort. A burst's address is issued only when all of its data is held in
  the block, and its data follows in the order of the addresses.

Errors and abort
----------------

A read response other than OKAY on any beat is a read error, and a write response other than OKAY
is a write error. Either one, or a software abort, starts the abort sequence of the running job.
The read side issues no new address, completes any address handshake under way and accepts and
discards every remaining beat of its outstanding bursts. ``axi_arvalid`` rises for no new burst
from the second cycle after the R beat that carries a read error, and from the cycle after
``seq_unit_abort`` rises for a write error or an abort. A burst already presented on AR stays
until its handshake, and it then counts as outstanding like any other. No new group starts, and the group that
runs finishes without effect on the output, because the accumulator contents of the job are
abandoned. The write side issues no new burst and completes every burst whose address it has issued,
with all its data beats through WLAST, and waits for each of their responses. ``axi_awvalid`` rises
for no new burst from the second cycle after the B response that carries a write error, and from the
cycle after ``seq_unit_abort`` rises for a read error or an abort. When all of this has finished the
completion is posted with the status of the first error or abort. Output already written stays in
memory. The next job then starts clean, with nothing of the aborted job left in the block.

Reduced builds
--------------

``pst_bf_top`` takes the parameters ``ELEMENTS``, ``BAND_SAMPLES``, ``WINDOW_WORDS``,
``MAX_LINES`` and ``MAX_SAMPLES`` (full values 128, 256, 32, 192 and 2,048). The lines per group
stay 4. A reduced build uses E = ``ELEMENTS``, B = ``BAND_SAMPLES``, a largest window of
16 x ``WINDOW_WORDS`` samples and the frame limits ``MAX_LINES`` and ``MAX_SAMPLES`` everywhere
above, including the push checks, and a line segment of band b is then written at
``OUT_BASE + l × OUT_PITCH + 2 × B × b``. B must be a power of two of at least 16. The channel
buffer has max(1, E / 8) RAMs per half, each serving up to 8 lanes. ``CONFIG`` shows the build's
sizes.

Unit interfaces
---------------

The units talk through the types of ``pst_bf_pkg``. Every handshake is valid/ready, and a
transfer takes place in a cycle where both are high. Signals are named source_destination_meaning.

.. list-table:: Unit interfaces
   :header-rows: 1

   * - Signals
     - From, to
     - Meaning
   * - ``csr_unit_job`` (``bf_job_t``)
     - csr, all
     - The running job's copy, stable from its start until its completion is posted
   * - ``csr_unit_start``
     - csr, all
     - One-cycle pulse when a job starts, clears every unit's job state and counts
   * - ``csr_seq_abort``
     - csr, seq
     - One-cycle pulse for a software abort of the running job
   * - ``seq_unit_abort``
     - seq, all
     - High from the cycle after the sequencer takes the first error or abort until the completion
       is posted
   * - ``seq_csr_aborting``
     - seq, csr
     - ``STATUS.aborting``, high from the cycle in which the sequencer takes the first error or
       abort until the completion is posted, one cycle ahead of ``seq_unit_abort``
   * - ``seq_csr_done``, ``seq_csr_status``
     - seq, csr
     - One-cycle pulse that posts the completion, with its status
   * - ``sum_csr_overflow_count``, ``sum_csr_saturated_count``
     - sum, csr
     - Running saturating counts of the job, stable when ``seq_csr_done`` pulses
   * - ``seq_rdma_load_valid``, ``rdma_seq_load_ready``, ``seq_rdma_load`` (``bf_load_t``)
     - seq, rdma
     - Load the window of one band and angle into one half. Loads are served in order.
   * - ``rdma_seq_load_done``
     - rdma, seq
     - One-cycle pulse when every word of the oldest load has been written to the channel buffer
   * - ``rdma_seq_error``
     - rdma, seq
     - One-cycle pulse at the first read error of a job, in the cycle after the handshake of the
       beat that carries it
   * - ``rdma_seq_idle``
     - rdma, seq
     - No load in progress or queued and no burst outstanding
   * - ``rdma_chbuf_fill_valid``, ``rdma_chbuf_fill`` (``bf_fill_t``)
     - rdma, chbuf
     - Write window word j of element e, 16 samples, at address (e mod 8) × ``WINDOW_WORDS`` + j
       of RAM e / 8 in one half. Words outside the record are written as zero.
   * - ``seq_seed_group_valid``, ``seed_seq_group_ready``, ``seq_seed_group`` (``bf_group_t``)
     - seq, seed
     - Group command. The seed unit takes it only after the previous group's seeds are delivered,
       and the sequencer issues it only after the previous group has started.
   * - ``seed_seq_idle``
     - seed, seq
     - No group command in progress
   * - ``seed_lane_seed_valid``, ``seed_lane_seed_element``, ``seed_lane_seed``
       (``bf_seed_t`` per line)
     - seed, dist
     - Seeds of one element for the next group, one element per cycle at most
   * - ``seed_seq_setup_valid``, ``seed_seq_setup`` (``bf_setup_t``)
     - seed, seq
     - One-cycle pulse with the next group's transmit accumulators at its first depth, the
       per-cycle transmit step (32 × COS_a) and the reciprocals of its band's segments
   * - ``seq_lane_next_valid``, ``seq_lane_next`` (``bf_lane_group_t``)
     - seq, dist
     - The next group, valid once its half is loaded and its setup is known. It is low from the
       job's first error or abort on and while no job runs.
   * - ``dist_lane_job``, ``dist_lane_start``, ``dist_lane_seed_valid``,
       ``dist_lane_seed_element``, ``dist_lane_seed``, ``dist_lane_next_valid``,
       ``dist_lane_next``, ``dist_lane_token``
     - dist, lane
     - One copy per group of 16 lanes of ``csr_unit_job`` (window length and weight table only),
       ``csr_unit_start``, the seeds of the group's elements, the next group and the token, each
       exactly ``DIST_LATENCY`` cycles after the original. The lanes take them on their
       ``csr_unit_*``, ``seed_lane_*`` and ``seq_lane_*`` ports.
   * - ``top_lane_element``
     - top, lane
     - The lane's element index, a constant at each instance. The lane takes the seeds whose
       element equals it. It is a port rather than a parameter, so the 128 lanes are one module,
       which is synthesized once and simulated as one class.
   * - ``lane_seq_ready`` (``lane_dist_ready`` in ``pst_bf_top``)
     - lane, dist
     - One per lane: the next group's seeds and its first three words are held
   * - ``dist_seq_ready``
     - dist, seq
     - One per group: the AND of its lanes' ready bits, ``READY_LATENCY`` cycles later
   * - ``seq_lane_token`` (``bf_token_t``)
     - seq, dist
     - One depth of the running group per valid cycle, ``first`` on the group's first depth and
       ``last`` on its last. ``tx`` is TX of each line, ``t_step`` = 256 × ZK_k + 4,096 is the
       growth of RT to the next depth, and ``recip_next`` is RZ of the segment after the token's
       own, given with ``segment_first``. A lane issues no word request while no group runs and
       ``seq_lane_next_valid`` is low.
   * - ``seq_sum_token`` (``bf_sum_token_t``)
     - seq, sum
     - The same depth, in the same cycle as ``seq_lane_token``
   * - ``lane_chbuf_req_valid``, ``lane_chbuf_req_half``, ``lane_chbuf_req_word``,
       ``chbuf_lane_req_ready``
     - lane, chbuf
     - Word request of one lane, taken in the lane's slot
   * - ``chbuf_lane_rsp_valid``, ``chbuf_lane_rsp_data``
     - chbuf, lane
     - Word data, exactly ``CHBUF_READ_LATENCY`` cycles after the request was taken. The data bus
       is shared by the lanes of one RAM.
   * - ``lane_sum_product``, ``lane_sum_overflow``
     - lane, sum
     - v × wt and the overflow bit per line, exactly ``LANE_LATENCY`` cycles after the lane's
       token, which is ``ARRAY_LATENCY`` cycles after ``seq_sum_token``
   * - ``sum_wdma_out`` (``bf_out_t``)
     - sum, wdma
     - Four output samples of one depth of a group in the last angle
   * - ``wdma_seq_credit``
     - wdma, seq
     - One-cycle pulse when a transpose buffer has been emptied. The sequencer starts with two
       credits and spends one on each group of the last angle.
   * - ``wdma_seq_error``, ``wdma_seq_idle``
     - wdma, seq
     - One-cycle pulse at the first write error of a job, in the cycle after the handshake of its
       response, and nothing buffered, issued or outstanding. The idle rises in the cycle after
       the handshake of the last write response, and the sequencer takes that cycle as the end of
       the job.
   * - ``sum_seq_idle``
     - sum, seq
     - No depth in flight in the lanes or the sum unit
