Pomfret-STE architecture
========================

Pomfret-STE tracks 12,288 points from a reference RF frame to a search frame and writes one
64-bit record per point. Software queues frame-pair jobs over APB. The engine reads both frames
line by line into an on-chip band buffer, runs each point through one of two correlator arrays,
normalizes the 217 correlation values of the point, picks the peak with a parabolic sub-sample fit
and writes the records back in raster order. Everything runs on one 575 MHz clock with one
active-low reset. The behaviour at the ports and the exact arithmetic are in the interface
specification. This document explains how the design gets there.

.. code-block:: text

    APB --> pst_csr --- job, start, abort ---> pst_rdma, pst_band, pst_wdma        irq <-- pst_csr
               ^ done, errors, idle
    AXI AR/R <--> pst_rdma --- fill beats ---> pst_band (13 search + 7 reference line RAMs)
                                                   | segment and kernel loads, 24-cycle beat
                                   +---------------+---------------+
                          pst_corr + pst_wstat (0)         pst_corr + pst_wstat (1)
                                   | 217 sums per point            |
                          pst_norm (4 lanes) -> pst_peak   pst_norm (4 lanes) -> pst_peak
                                   +--------- records ----> pst_wdma ---> AXI AW/W/B

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Job
   * - ``pst_csr``
     - 1
     - APB registers, job queue with shadowed parameters, completion queue, status, interrupt and
       the job sequencer
   * - ``pst_rdma``
     - 1
     - AXI read manager for line fills, one ID per stream, 8 bursts outstanding
   * - ``pst_band``
     - 1
     - 20 line RAMs, residency and retirement, fill writes, raster dispatch, time-slotted loads
   * - ``pst_corr``
     - 2
     - 7 by 31 multiply-accumulate array with double-buffered segments, kernel and accumulators
   * - ``pst_wstat``
     - 2
     - Window sums and sums of squares of the 217 candidates and of the kernel
   * - ``pst_norm``
     - 2
     - Four lanes of exact numerator and energies, then the NCC lane value
   * - ``pst_peak``
     - 2
     - Argmax with the tie rule, parabolic fit, flags and the record
   * - ``pst_wdma``
     - 1
     - Raster merge of both record streams, write bursts and job completion

The beat
--------

The engine moves in beats of 24 cycles, one kernel line. A point takes five beats on its array,
so an array finishes a point every 120 cycles and the pair every 60. During each beat an array
computes one kernel line and, at the same time, loads the next one: for each of its seven rows an
8-word search segment, and a 4-word kernel line. The band reads its RAMs in fixed slots. Array 0
owns cycles 0 to 7 of every search RAM and cycles 0 to 3 of every reference RAM, array 1 cycles 8
to 15 and 8 to 11. Row b at kernel line l reads search line y + b + l - 2, so the seven rows of one
array always read seven different RAMs and a single-port RAM per line is enough. A rotation
crossbar steers the RAM outputs to the rows, and every stage from the RAM to the array is
registered. The last word reaches array 1 in cycle 19, well before the beat ends. The slot of the
next cycle, and whether its array reads, are decided one cycle ahead and registered, so the read
enables are formed from those registers, the plan and the read mask alone.

The band buffer
---------------

Each band line lives in its own 256 by 128 single-port RAM: 13 search lines (the 11 a point row
needs plus a two-line prefetch) and 7 reference lines (5 plus 2), 80 KB in all. A stream keeps a
window of consecutive lines, and line n sits in RAM n mod 13 or n mod 7. The mapping is kept by
incrementing pointers, so nothing ever searches for a line. A line retires once the oldest point
in flight or waiting no longer needs it, and its RAM is requested at once for the next line of
the stream. Fill writes need no slot, because a line being filled is not resident and no point
reads it. Lines outside the frame are never fetched and read as zero.

Two point rows can be in flight at once, which uses all 13 search lines. The fetch for row j + 2
starts when row j retires and has the whole of row j + 1 (7,680 cycles at full size) to finish.

Arrays and statistics
---------------------

Each processing element holds one candidate. It multiplies the broadcast kernel sample by its tap
of the row's segment, which shifts by one sample per cycle, in a two-stage 12 by 12 multiplier,
and accumulates a 30-bit sum over the 120 samples. The first stage forms three 12 by 4 partial
products and the second adds them. The accumulator is split into two 15-bit halves, and the carry
out of the low half is registered and added into the high half with the next product, so the
loop is a 15-bit add. The sum it presents (high half plus that carry, over the low half) is exact
in every cycle. Every column has its own register for the broadcast kernel sample and every row
its own restart, because one register per row drove several hundred loads. At the end of a point the 217 accumulators
move to a drain buffer and the next point starts in the following cycle. The drain buffer is a
set of flip-flop shift chains. It loads all 217 sums in one cycle and shifts out four per cycle,
so no RAM could hold it. When the drain buffer is still busy as a point ends, the accumulators hold
their sums and the band sends that array nothing until they are free.

``pst_wstat`` watches the same loads and forms, per row and beat, the 31 sliding window sums and
sums of squares, and the kernel sum and sum of squares. A row registers each sample with the three
partial products of its square (from the sample's 6-bit halves) and adds them in the next stage,
so its latency is the same as with a whole square. The kernel forms its partial products from its
registered samples, one stage later, and still finishes before the rows. It accumulates them over the five lines
and drains in lockstep with its array, so the norm lanes see Sks, Ss and Sss of one candidate in
the same cycle.

A row sums each word in a prefix tree and carries the prefix from word to word. The last tree
level and the carried prefix meet in carry-save rows, so the loop from one word to the next is two
levels of 3:2 adders, and the rows are added in the following stage. That stage took the place of
the tree's last adder, so the statistics keep their latency and stay in step with the array's
sums. The window accumulators are split into halves in the same way as the PE accumulators, each
with a registered carry into its high half, and every row has its own copy of the registered
update flags, because one flag reaches 58 accumulator bits of a row.

Normalization
-------------

A drain starts only when the peak unit can take a whole point, and then runs for 55 cycles
without a stall, four candidates per cycle. Each norm lane forms the exact numerator and energies
and turns them into the NCC lane value: a Q2.20 number within 2^-19 of the exact NCC. We
normalize the product of the energies by an even shift, so a power-of-two scaled window gives
exactly the same lane value, take the inverse square root from a 1,536-entry table with one
Newton step, and multiply by the normalized numerator. Each product is reduced to two carry-save
rows in one stage (``pst_product``), the rows are added in chunks of 18 bits in the next, and the
chunks are joined in the stage after, so no stage holds a carry chain longer than a chunk. The
wide products are built as two trees whose four rows go down to two in a stage of their own: num
and both energies split at multiplier bit 7, and Ek x Es at the middle of Es. Ek is registered
once for each lane, so a bit of it drives the rows of one lane only. The table is read in two
stages (every group's entry, then the group), with an offset register for each part of each
group's table, and the Newton product's tree is split over two stages, so a candidate takes 26
cycles (``NORM_LATENCY``) through a lane. The drain loop of an array (lanes, peak unit and two
cycles of handshake) then takes 26 + 65 + 2 = 93 cycles in steady state, well inside the 120
cycles of a point, and its bound is 124 cycles (interface specification, Drain). The lane value is
the block's NCC.
The argmax, the tie rule, the threshold and the fit all use it, so the reference model reproduces
the records bit for bit.

Peak and fit
------------

The peak unit keeps the running best candidate under the tie rule in a registered compare tree and
stores the lane values it needs for the fit. After the last candidate it fits a parabola on each
axis with one serial divider, sets the edge, zero-energy and out-of-frame flags, applies the job's
threshold and hands the record to ``pst_wdma``. It takes under 120 cycles per point, so it keeps
pace with its array.

The argmax ranks candidates by a key: the lane value, then the place in the tie order (abs(b),
abs(a), b and a). The key is formed once, in the register that takes the candidate and its
position, and travels with it. We compare the value part and the tie part of two keys side by
side, each in a tree of greater and equal bits, and join the two results with one gate. A beat
takes four cycles to reach the running best. In the first cycle its four candidates are
registered, in the second all six pairs of them are compared, in the third the beat's winner is
selected from those registered outcomes, and in the fourth the winner is compared with the running
best and taken if it ranks higher. Only that last compare drives its own select in the same cycle,
because a beat arrives in every cycle and the loop cannot be cut. The result is final four cycles
after the last beat of the point.

The fit takes one axis at a time, and both axes share the divider. For an axis we register c0, cm
and cp, and form D = 2 × c0 - cm - cp, F = cp - cm and -F straight from them. One row of full
adders first reduces the three terms of D (2 × c0, ~cm and ~cp) to a sum word and a carry word. The
two ones that complete the negations go into the free low bit of the carry word and into the carry
of the lower half, so D, F and -F are all plain sums of two words. Each is added in 12-bit halves,
the lower half and its carry in one cycle and the upper half in the next. The cycle after that takes
abs(F) as F or -F by the sign of F and tests D for zero. The divider then delivers one quotient bit
every two cycles, with its subtraction split into halves in the same way. The record's peak NCC is
rounded and saturated when the point enters the fit, so the valid bit waits only on the threshold
compare when the record is loaded.

Records and ordering
--------------------

The band dispatches points in raster order, and each array's records come out in increasing
raster order. ``pst_wdma`` holds a small FIFO per array and a counter of the next expected index,
and pops whichever head carries it. The expected record always reaches a head, so the merge never
deadlocks. Two records make a beat and a 256-byte block makes a burst. A burst's address goes out
only once all its data is buffered, so an issued burst never waits for data. That rule also makes
aborts simple, because every issued burst can always be finished.

Jobs and errors
---------------

The sequencer in ``pst_csr`` starts the head of the job queue when the engine is idle and the
completion queue has room, and posts the tag and status when the job ends. The first read or
write error aborts the job: reads stop and their remaining beats are discarded, dispatch stops,
points already in the arrays finish and their records are dropped, and every issued write burst
completes. Once every unit reports idle the completion is posted and the next job starts with an
empty band.

Port timing
-----------

The constraints give the APB and AXI partners 35 % of the cycle on their side of every port, which
leaves us about 1.1 ns less the clock uncertainty. Every input therefore reaches only flop enables,
multiplexer selects or a few gates in front of a flop, and every output comes straight from a flop.
Three places needed a structure of their own.

The AR channel of ``pst_rdma`` is a two-entry slice, the output register and a spare entry. The
arbiter grants a burst whenever the spare entry is free and never looks at ``axi_arready``. A
granted burst goes into the output register when that is empty or being taken, and into the spare
entry otherwise. So ``axi_arready`` only moves the slice, and addresses still go out one per cycle
while it stays high. The spare entry counts toward the eight outstanding bursts. It is dropped on
an error or an abort, because its address was never offered.

The read register of ``pst_rdma`` reaches neither the arbiter nor the burst-info queues. The stop
flag that holds the grant, drops the spare entry and clears the line and beat queues is a flop of
its own, loaded from ``axi_rvalid`` and ``axi_rresp`` in the cycle of the handshake. It is high from
the cycle of the error pulse until the next start, and ``csr_unit_abort`` is ORed in after it. So a
read error stops new addresses from the cycle of its pulse, a cycle earlier than the abort rules
require.

The length and line-last flag of each burst enter the info queue of its stream from a register, in
the cycle after the burst loads the AR output register, so neither ``axi_arready`` nor the grant
reaches the queue pointers. For example, a burst loaded in cycle 10 is offered in cycle 11 and its
info is written at the end of cycle 11. Its first beat can be taken in cycle 12 at the earliest and
is matched against the queue from the read register in cycle 13. The pending push counts toward the
eight outstanding bursts like the spare entry, so the queue of eight never overflows.

``pst_wdma`` stops the merge, the block buffer and the address channel in the cycle after a write
error response, from the registered error. ``axi_bvalid`` and ``axi_bresp`` then only drive the
response counters and the error and done flops. An address loaded in the cycle of the error
response is offered in the next cycle, which the abort rules allow.

A push to the job queue of ``pst_csr`` only moves the tail pointer. The free tail slot copies the
staging registers in every cycle, so the decode of a write to ``PUSH`` stays off the write enables
of the queue.

Budgets
-------

At 575 MHz a cycle is 1.74 ns. At the slow ASAP7 corner a 32-bit add takes about 1.1 ns and a 16
by 16 multiply 1.5 ns, which sets the pipelining above: two multiplier stages and one accumulate
stage per PE, split products in the lanes, a registered argmax tree and registered unit outputs.

.. list-table::
   :header-rows: 1

   * - Item
     - Cycles per full frame pair
   * - Compute, 12,288 points on two arrays at 120 cycles
     - 737,280
   * - Job start until search line 5 and reference line 2 are resident
     - about 5,100
   * - Last point through norm, peak and the last write response
     - about 800
   * - Expected total
     - about 743,200
   * - Target
     - at most 821,000, and at least 90 % array utilization (at most 819,200)

Read traffic is four lines per point row, about 0.13 beats per cycle on average, and the writes
are 6,144 beats per frame pair.
