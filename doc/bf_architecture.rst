Pomfret-STE beamformer architecture
===================================

The beamformer makes the RF frames that the tracker reads. For each plane-wave transmit it delays
and sums the channel records of the 128 elements into every pixel of a frame of up to 192 lines by
2,048 samples, and it adds the images of up to 8 transmit angles coherently into one compounded
frame. Like the tracker it is a memory-to-memory engine: software queues frame jobs over APB, the
block reads channel data over an AXI4 read port and writes the frame over an AXI4 write port, in
the tracker's frame format. It shares only the generic FIFO, the RAM wrapper and the reset
synchronizer with the tracker, and it runs on the same 575 MHz clock with one active-low reset.
The behaviour at the ports and the arithmetic are fixed bit-exactly in the beamformer interface
specification. This document explains how the design gets there.

.. code-block:: text

    APB --> pst_bf_csr -- job, start --> pst_bf_seq -- band, angle, group --> rdma, seed, lanes, sum
    AXI AR/R <--> pst_bf_rdma -- window words --> pst_bf_chbuf (2 halves x 16 RAMs of 256 x 256)
                                                     | one 16-sample word per lane request
               pst_bf_seed -- next group's seeds --> pst_bf_lane x 128 (4 lines, one depth a cycle)
                                                     | 4 x 128 weighted samples per cycle
                                      pst_bf_sum (4 adder trees, band accumulator)
                                                     | last angle: rounded, saturated
                                      pst_bf_wdma (4-line transpose) --> AXI AW/W/B     irq <-- csr

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Job
   * - ``pst_bf_csr``
     - 1
     - APB registers, geometry and both tables, a 4-entry job queue of checked copies, a 4-entry
       completion queue, status and the interrupt
   * - ``pst_bf_seq``
     - 1
     - Band, angle and group loops, window start and loads, ownership of the buffer halves, the
       per-depth token, accumulator modes, credits, completion and abort
   * - ``pst_bf_rdma``
     - 1
     - AXI read manager for channel windows, bursts of up to 256 bytes, 16 outstanding, zero words
       outside the record, read error abort
   * - ``pst_bf_chbuf``
     - 1
     - Two halves of 16 single-port 256 x 256 RAMs, fill writes, time-slotted word reads
   * - ``pst_bf_seed``
     - 1
     - Exact integer square roots of the next group's 512 line and element pairs at two depths,
       transmit accumulators and segment reciprocals
   * - ``pst_bf_lane``
     - 128
     - One element: window words, four distance walks, delay, interpolation, weight and product
   * - ``pst_bf_sum``
     - 1
     - Four 128-input carry-save trees, the band accumulator in 24 RAM macros, output rounding,
       saturation and the job's counts
   * - ``pst_bf_wdma``
     - 1
     - Double-buffered 4-line transpose, aligned 256-byte write bursts, write error abort

Processing order
----------------

A frame is cut into bands of 256 output samples. Within a band the angles run one after another,
and within an angle the lines run in groups of four adjacent lines. A group takes one depth per
cycle for its four lines at once, so a full band of one angle is 48 groups of 256 cycles. Running
band by band keeps the compound sums of only one band on chip (192 lines by 256 samples).

The sequencer drives the whole array with one token per depth. The token carries the transmit
delay of each of the four lines (a running sum of 32 cos θ at 2^-21 sample, rounded per cycle),
the growth of the squared receive distance to the next depth, and the reciprocal of the next
16-sample segment. All 128 lanes see the same token one distribution stage later (see Array
distribution), and the sum unit gets a matching token that tells it the line mask, the depth and
the accumulator mode. Lane products come back exactly ``ARRAY_LATENCY`` = ``DIST_LATENCY`` +
``LANE_LATENCY`` cycles after the sequencer's token, so the sum unit only delays its token by that
much.

Array distribution
------------------

The lanes are placed in groups of ``DIST_GROUP_LANES`` = 16, the lanes of two channel buffer
RAMs, and each group has a ``pst_bf_dist`` stage of its own. It registers the token, the next
group's descriptor, the seeds of its own elements, the start pulse and a copy of the job fields
that the lanes read (the window length and the weight table). A net that leaves a single flop
therefore reaches only the eight group stages across the array, and each group stage drives its 16
lanes nearby. Everything goes through the same stage, so the lanes see the start, the seeds, the
descriptor and the tokens in the order and spacing that they were sent, ``DIST_LATENCY`` = 1 cycle
later. A reduced build of 4, 8 or 16 elements has one group.

The ready bits come back the same way. Each group stage ANDs its lanes' ``lane_seq_ready`` into
one registered bit (``READY_LATENCY`` = 1), and the sequencer registers the eight bits before it
ANDs them. A lane drops its ready when it sees the first token of the new group, and the
reduction shows that drop ``DIST_LATENCY`` + ``READY_LATENCY`` + 4 cycles after the start, so the
sequencer ignores the reduction for ``DIST_LATENCY`` + ``READY_LATENCY`` + 7 cycles after every
group start and job start. The old ready of a lane can then never start the next group. A group
start costs no extra cycle, because the lanes are ready long before the running group ends.

The quiet time before a completion is also 16 + ``DIST_LATENCY`` cycles after the last token,
like the half release, since the lanes' last word requests come that much later too. It also
restarts while a group is offered to the lanes, as explained under Jobs, errors and reset. The
angle spacing does not depend on the array latency, because the accumulator read and its write both
sit at fixed stages of the sum unit's own token pipeline.

Channel buffer
--------------

Every element needs, for one band and angle, the channel samples that any pixel of the band can
reach. Delays grow with depth, so the window starts at the lowest delay of the band's first depth
(less one sample, rounded down to 16) and runs for the job's W samples. Software sets W from the
formula in the specification. For the throughput geometry 368 samples is enough, which is 23 words
per element.

``pst_bf_rdma`` loads the window of band b, angle a + 1 into one half of the channel buffer while
the lanes read the window of band b, angle a from the other. A load of 128 elements x 23 words is
5,888 read beats, and it has 12,288 cycles of compute to hide under. With 16 bursts of 16 beats in
flight and a 200-cycle latency the port delivers about one beat per cycle, and with 25 % stalls
about 0.7, so the load is done after about 8,500 cycles. Words outside the channel record are
written as zeros and never read from memory.

A half's next load is offered only 16 + ``DIST_LATENCY`` = 17 cycles after the sequencer's last
token of the last group that uses it, because a fill must never meet a lane read on one
single-port RAM. The lanes see that token ``DIST_LATENCY`` cycles later and drop the group's last
prefetch when it leaves stage 9 of their token pipeline. A lane's last read of the half is
therefore taken at most 10 cycles after the token, and its word is back ``CHBUF_READ_LATENCY`` = 3
cycles later, which leaves 4 cycles before the load is offered. The first fill write of the new
window comes later still, after the load handshake and the read manager's own stages.

Each RAM holds 8 elements of 32 words, so it serves 8 lanes. The lanes of a RAM take turns in
fixed slots of one cycle in eight. A lane needs a new word at most every 15 cycles, because its
lowest needed sample grows by at most about one sample per depth (the transmit and receive terms
each add at most half a sample). So a RAM is about half busy during a group, and the spare slots
fetch the first three words of the next group before it starts.

Lanes
-----

A lane holds three consecutive words of its element's window for the running group (the two it
reads and a prefetched one) and three more for the next group. At each depth it takes the lowest
needed sample m over the unmasked lines, keeps words c and c + 1 with c = (m - WS) / 16 clamped to
the window, and interpolates each line's sample from them. The four lines of a group stay within
about 15 samples of each other for line pitches up to 3.5 samples at 20°, so one pair of words
covers all four lines. A pair that falls outside and has a nonzero weight is counted as an
overflow and contributes zero, exactly as the specification defines it.

The receive distance is never computed directly inside the lane. The seed unit gives each line
the exact rounded distance at the group's first two depths and the residual RT - (2 RX - 1)^2. From
then on the lane walks: the next distance is the old one plus a step u, where u differs from the
previous step by -1 to +2 (the second difference of the distance is at most 16 d^2 / r^3 in 1/64
sample, at most 1 for r of 16 samples or more). Of the four candidate steps exactly one keeps the
residual in its range 0 to 8 RX, so the walk gives the exact integer square root at every depth.
This recurrence is the one loop in the block that cannot be pipelined, so the walk keeps the
compares out of it. It holds three forms of the residual as registers, G, G - 8P and G - 16P - 8
against the root P that a kept step gives, and picks the step change from their sign bits alone.
Each form has its own rise to the next depth, formed a depth ahead from the walk's own copy of
t_step, so every candidate next value is a register, its rise and one shifted root, added in one
carry-save level and one carry-propagate add before the 4:1 select. The 26-bit forms are held as
two 13-bit halves whose carry is added on the next step, because a full-width add was built as a
ripple chain. The price is area: a walk holds about twice the adders of the compare form, and a lane
has four walks. The proofs in ``formal/bf_walk`` show that the halves equal the exact recurrence and
that the recurrence picks the rounded root at every step.

The weight index needs a multiply per line and segment (the line's aperture term F \|DX\| times the
segment's reciprocal), so one multiplier per lane is shared by its four lines over the 16 depths of
a segment and computes the next segment's weights ahead. When a segment's first depth takes its
weights, four jobs for the next segment are queued, and they are chosen ahead of the next group's
jobs. A job takes six cycles from its choice to the weight register: operands, the 27 x 17 product
as two carry-save rows, the add of the low half, the add of the high half, and the weight table
lookup. The last segment weight is therefore written 10 cycles after the segment's first depth has
taken its own, well before the next segment starts. The same multiplier gives the walk its first
growth, 4 u (2 RX + u - 1), so the growth needs no correction after the product.

The seed unit forms F \|DX\| with each line's seed (``aperture`` in ``bf_seed_t``), so the lane
reads no geometry register and its job copy needs only the window length and the weight table.

A lane is split into units of one job each, and ``pst_bf_lane`` only wires them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``pst_bf_lane_prep``
     - Next group's seeds and descriptor, bank fields (window start, line mask, buffer half), first
       word search, ``lane_seq_ready``
   * - ``pst_bf_lane_words``
     - Three held words per bank, their slots and present bits, prefetch and next-group fetches,
       the word request to the channel buffer
   * - ``pst_bf_lane_walk``
     - Receive distance of one line, four instances
   * - ``pst_bf_lane_weight``
     - Weight and growth job queue, the shared multiplier, group and segment weights
   * - ``pst_bf_lane_token``
     - Token pipeline from the depth token to the output register, bank parity and release
   * - ``pst_bf_lane_product``
     - A product and its addends reduced to two carry-save rows, used by the token pipeline and
       the multiplier

Every token runs the same pipeline, one stage per cycle, and its products are registered at the
output ``LANE_LATENCY`` = 12 cycles after the token.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Transmit delay plus the rounding 2, walk step
   * - 2
     - Delay TX + RX in 1/64 sample, the bank's window start
   * - 3
     - Sample index against the window start
   * - 4
     - Clamped word index per line (a masked line takes the top word)
   * - 5
     - Lowest word index c over the lines
   * - 6
     - Window test of each line, word change with its prefetch, the pair's slots
   * - 7
     - Each line's sample and the one after it from the held pair
   * - 8
     - Slope, and the interpolation 16 s + (s1 - s) f + 8 as two carry-save rows
   * - 9
     - Interpolation add (the value is the sum shifted right by 4), weight choice
   * - 10
     - Product of value and weight as two carry-save rows
   * - 11
     - Product add and the line mask into the output register

The weight choice takes the group's weights at its first depth, the segment's weights at a
segment's first depth and the held weights otherwise. Every read of a bank's fields and words and
of the group's weights is done by stage 9, and the later stages carry their own copies, so a bank
is released, and the prefetch of its group dropped, when the group's last token leaves stage 9.

The next group is prepared once its seeds are held, its descriptor is valid and its bank is free.
The first depth's delay of each line is formed one line per cycle in a short pipeline. The line's
operands are registered, then its receive term RX - u + 2 is formed, then the delay, which is then
set against the window start, and the lowest clamped word index becomes the bank's first word nine
cycles after the search starts. The three words from there are fetched in the lane's slots, and
the lane is ready when they are present and the group's weight and growth jobs are done.

Seeds
-----

The seed unit takes the next group's command as soon as the current group has started. It forms
the squared lateral offsets of the 4 lines and 128 elements and feeds eight pipelined integer
square-root units, one element (eight roots) per cycle, so all 1,024 roots are out after about 150
cycles. Elements are sent in the order 0, 8, 16, ..., 120, 1, 9, ..., so that every RAM's lanes get
their seeds early and can fetch their first words in their slots well before the group ends. A
band shorter than 256 samples leaves less time, and its groups then wait for their seeds, which
costs throughput on small frames and nothing else.

Sums and compounding
--------------------

Each of the four adder trees adds 128 products of 24 bits. Two carry-propagate adds of about 30
bits do not fit in one 1.74 ns cycle at the slow corner, so the trees stay in carry-save form with
about two 4:2 compressor levels per stage and end in one 31-bit carry-propagate add in a stage of
its own.

The first stage belongs to the lane groups. A ``pst_bf_sum_group`` per group of 16 lanes reduces
each line's 16 products by two compressor levels to 4 rows and counts the group's overflow bits,
and it registers both next to its lanes. Only these 32 rows per line cross the array into
``pst_bf_sum_tree``, which takes two more stages of two levels each (the last with the chunk adds)
and the final select, so the pixel sums come 4 cycles after the products.

The band accumulator holds A for 192 lines by 256 samples, 34 bits each, in 24 single-port
2,048 x 39 RAM macros. They are banked by line of the group and by depth parity, 8 banks of 3
macros, so a cycle's reads (one depth parity) never meet the writes of pixels read an odd number of
cycles earlier (the other parity). A gap of an odd number of cycles in the token stream, for
example when a group waits for its window load or its seeds, can still put a read and a write on
one bank. The write then waits one cycle in a holding register and leaves in the next, because
consecutive reads alternate parity. Three controls are decoded from the angle on their own: read A
when a ≠ 0, write A when a ≠ N - 1, and output when a = N - 1. A one-angle job therefore rounds P
directly and never touches the accumulator. The next angle reads a pixel long after the previous
angle wrote it at full size, and for short bands the sequencer starts an angle's first group at
least ``ANGLE_MIN_CYCLES`` after the previous angle's first group.

The write manager collects a group's four lines in a double-buffered transpose and writes each
line's segment of the band as aligned 256-byte bursts. The sequencer holds two credits, one per
transpose buffer, and spends one on each group of the last angle, so the sum unit never needs to
stall.

Jobs, errors and reset
----------------------

A push copies the job parameters, the geometry and both tables into the queue entry after checking
all of them together, so a job always runs with exactly the set that was checked. A job starts only
when a completion entry is free, so a completion is never lost. On a read error, a write error or a
software abort the sequencer starts no new group or load, lets the running group finish, and posts
the completion once the read manager has drained its bursts, the write manager has finished every
burst it issued and the pipelines are empty.

The read and write managers raise their error pulses from the response at its handshake, so the
sequencer sees an error in the cycle after it, and it sees a software abort in the cycle after the
abort's setup phase. Requests that meet at the ports in one cycle therefore meet in the sequencer
in one cycle too, where a read error wins over a write error and both win over an abort.
``STATUS.aborting`` is taken from that cycle, while ``seq_unit_abort`` to the units is registered
and follows a cycle later.

A group that was held for the lanes when the job stopped is never offered after its completion,
because the lanes would fetch its words into the next job's start. The sequencer offers no group,
load or group command while no job runs.

A group that was already offered when the job stopped can still have lane word reads under way as
the sequencer withdraws it, and the next job's start clears the lanes' record of those reads. A
lane's last word of the group is back at most 5 cycles after the last cycle in which the group was
offered (the distribution stage, the lane's request flop and ``CHBUF_READ_LATENCY``). The quiet
count therefore restarts in every cycle in which a group is offered on ``seq_lane_next_valid``, and
the completion is posted 19 cycles after that cycle at the earliest. This costs an abort at most
``QUIET_CYCLES`` = 17 cycles.

Job completion bound
--------------------

A job always ends, and when the AXI subordinates answer within known times we can bound how long it
takes. We write a for the most cycles that ``axi_arvalid``, ``axi_awvalid`` or ``axi_wvalid``
waits for its READY, r for the most cycles from a read burst's address handshake to its last beat,
and w for the most cycles from a write burst's WLAST to its response. The job has N angles, L lines
in G = ceil(L / 4) groups, and bands of B_b samples.

The job runs as a chain of stages, and each stage waits only for the one before it and for AXI:

.. list-table:: Stages of a job
   :header-rows: 1

   * - Stage
     - Bound in cycles
     - Reason
   * - Start to the first read address
     - 20
     - One cycle from the start condition to ``csr_unit_start``, two sequencer preparation cycles,
       the window start's first cycle and its six stages, a cycle to offer the load and its
       handshake, the read manager's five setup stages, the issue walker's start, the push into the
       AR slice and the slice's output register, which offers the address at the port
   * - Window load of one band and angle
     - T_load = E x W / 16 + ceil(n / 16) x (a + r + 3)
     - Every window word is written once, at most one a cycle. The n bursts of a window (at most
       ceil(W / 128) + 1 per element, because a burst ends at a 256-byte block) leave the read
       manager at most 16 at a time, and each frees its place at most a + r + 3 cycles after it
       enters the address slice (two slice flops and the registered last beat).
   * - One band and angle
     - max(G x B_b + g, T_load + 17)
     - The groups run back to back while the next window loads into the other half, and that
       half's next load is offered 16 + ``DIST_LATENCY`` cycles after the last token that reads
       it. g covers the waits before groups, below.
   * - Last depth to the last output
     - 20
     - ``ARRAY_LATENCY`` = ``DIST_LATENCY`` + ``LANE_LATENCY`` = 13, then 4 cycles to the
       accumulator write and 3 more to ``sum_wdma_out``
   * - Last output to the last response
     - D_w
     - The write manager's drain, proved below at the proof size
   * - Last response to the completion
     - 22
     - The sequencer waits for ``QUIET_CYCLES`` = 17 quiet cycles and 4 cycles of every unit idle
       (``IDLE_HOLD``), and the idle flags and the done pulse are registered. No group is offered
       after the last group starts, so only its tokens restart the quiet count.

The job therefore ends within
20 + T_load + (sum over bands and angles of max(G x B_b + g, T_load + 17)) + 20 + D_w + 22 cycles
of its start. The waits g are zero at full size, because the seed unit takes the next group's
command as soon as a group starts and delivers its last seeds E + 30 = 158 cycles later, well
inside a 256-sample band, and the transpose credits return within one group. For short bands g is
at most ``ANGLE_MIN_CYCLES`` at the first group of each angle, the seed time less B_b at every
other group, and D_w less B_b at each group of the last angle that waits for a credit.

For the throughput geometry (E = 128, W = 368, so 4 bursts per element, 8 bands, 5 angles and 48
groups) with a = 0 and r = 200, T_load is 2,944 + 32 x 203 = 9,440 cycles, every band and angle
takes its 12,288 compute cycles, and the bound comes to about 501,000 cycles plus D_w. This agrees
with the throughput budget below.

The stage bounds are checked as far as the proofs reach. With 4 elements and 32-sample windows
the read manager is proved never to hold more than 16 bursts and to pair the beats of every burst.
For a job of one group of up to 4 lines and one 16-sample band, with AXI waits of at most one
cycle, the write manager is proved to be idle with every response back within D_w cycles of its
last output. For every job of 1 to 8 lines (two groups) and one or two 16-sample bands, it is
proved by induction to write every segment exactly once and in frame order, and after an abort or
an error response to write no segment out of that order.

The fixed latencies of the seed unit, the lanes and the sum unit are proved by induction at small
sizes, each with the inputs free apart from the unit's own input rules:

* A lane's token stands in stage k of its pipeline exactly k cycles after it, the walk loads or
  steps in the cycle after it, a group's last token releases its bank from stage 9, and no product
  or overflow bit leaves except exactly ``LANE_LATENCY`` = 12 cycles after a token. This holds for
  any seeds, descriptors, window words and job fields, at a window of 4 words. The values of the
  products are checked bit-exactly by the lane unit test, not by the proof.
* In the sum unit a token meets the products that arrive ``ARRAY_LATENCY`` cycles after it. Its
  accumulator write is requested 4 cycles after those products, and the sum written in the next
  cycle is the value the accumulator returned plus the sum of exactly those products, for any
  value the accumulator returns. Its output leaves 20 cycles after the token. The proof runs at 4
  elements and 8 lines.
* The seed unit sends the seeds of a group one element a cycle from 31 to E + 30 cycles after it
  takes the group's command, every element exactly once, gives its setup pulse within the same
  time and takes the next command in the cycle after. The proof runs at 16 elements (two RAMs of 8
  lanes) and 256-sample bands, and a job start may come at any time. The 30 cycles are the unit's
  fixed stages (four group stages, the stream start, offset, square, radicand, 20 root stages and
  the seed register), which do not depend on E, so at full size the last seeds leave 158 cycles
  after the command.

Two terms of the band and angle stage are proved for the sequencer by induction, for one job of 1
to 8 lines, 16 or 32 samples in 16-sample bands and 1 or 2 angles, with any load, seed, lane and
credit timing, and with errors and aborts at any cycle. A group's B_b tokens come back to back
once it starts, so its tokens take exactly B_b cycles. A half's next load is never offered earlier
than 16 + ``DIST_LATENCY`` cycles after the last token of a group on that half, and a load that is
waiting for the half is offered exactly then. The same proof shows that no lane read of a half is
in flight while it is filled, that no lane read is in flight when the completion is posted, and
that once the job has ended no group or group command is offered, whatever group was held when it
stopped.

The proof takes the lanes' side as given. A lane reads a half only after a descriptor or token of a
group on it, and its data arrive at most ``DIST_LATENCY`` + ``LANE_LATENCY`` - 1 +
``CHBUF_READ_LATENCY`` = 15 cycles later. This bounds the lane's last request by the last stage of
its pipeline, two stages after stage 9 where the present lane drops it, so the proof covers any lane
that releases its bank within its pipeline. The window is formed from the package's latencies, so an
added lane stage lengthens it. The proof's helpers need the window to end by 15 cycles after the
token, two cycles before the release, and a longer window stops the proof at elaboration with its
length. The simulation checker of the half rules uses the same window.

.. list-table:: Proved stage bounds
   :header-rows: 1

   * - Stage
     - Bound
     - Conditions
     - Make target
   * - Write drain D_w
     - 34 cycles
     - a = 1, w = 2, one group of 1 to 4 lines, bounded to depth 54 (the whole job)
     - ``build/formal/bf_wdma/bf_wdma.result``
   * - Tokens of one group
     - B_b cycles, back to back
     - B_b = 16, one job of up to 2 bands and 2 angles
     - ``build/formal/bf_half/bf_half.result``
   * - Half refill after its last token
     - 16 + ``DIST_LATENCY`` = 17 cycles
     - as above, with the next load waiting
     - ``build/formal/bf_half/bf_half.result``
   * - Write order, each segment once
     - every segment of the frame in order
     - two groups (1 to 8 lines), one or two 16-sample bands, with and without aborts, induction
       of depth 4
     - ``build/formal/bf_wdma/bf_wdma.result``
   * - Lane, token to products
     - ``LANE_LATENCY`` = 12 cycles
     - window of 4 words, every input free, induction of depth 14
     - ``build/formal/bf_lane/bf_lane.result``
   * - Sum unit, products to the accumulator write
     - 4 cycles to the request, 5 to the data, output 20 cycles after the token
     - 4 elements, 8 lines, any accumulator value, induction of depth 22
     - ``build/formal/bf_sum/bf_sum.result``
   * - Seed unit, group command to its last seeds
     - E + 30 cycles (158 at full size)
     - 16 elements, 256-sample bands, induction of depth 50
     - ``build/formal/bf_seed/bf_seed.result``

The sequencer's own fixed latencies, the waits g as a whole and the write drain of jobs with more than one group still rest on the argument
above and have no proof of their own. Every proved latency is also a concurrent assertion in the
unit's bound checker, so it is checked in every simulation at the simulated size.

Clock and budgets
-----------------

At 575 MHz a cycle is 1.74 ns. Every multiply and every wide add has a stage of its own, RAM
outputs are registered, and every AXI and APB input only reaches flop enables, a select or a little
logic before a register. The AR and AW channels leave through two-entry output slices for that
reason.

.. list-table:: Throughput budget, throughput geometry (192 x 2,048, 5 angles)
   :header-rows: 1

   * - Item
     - Cycles per frame
   * - Compute, 8 bands x 5 angles x 48 groups x 256 cycles
     - 491,520
   * - Job start and first window load
     - about 8,500
   * - Last band through the distribution, the trees, the accumulator and the last write response
     - about 1,000
   * - Group changes, with seeds and first words ready ahead
     - 0
   * - Expected total
     - about 501,000
   * - Target
     - at most 821,000, and at most 546,100 for 90 % lane utilization
