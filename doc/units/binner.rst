Binner
======

The binner turns the projected splats of a job into 2D records and per-tile key
lists. Pass one packs and writes every record and counts the tiles that each
splat covers. Band planning cuts the views into bands that fit a key-buffer
half. Pass two reads the records of a band's view back, recomputes the same
coverage and scatters the keys into the half through a write-combining buffer.
One coverage block serves both passes, so the counts of pass one and the keys
of pass two agree by construction.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``dgs_binner``
     - job sequence, input fork, write-port arbiter, band queue, errors
   * - ``dgs_binner_join``
     - two 8-entry FIFOs that pair ``proj_t`` and ``color_t`` by order
   * - ``dgs_binner_pack``
     - record packing (float24, ufloat19, valid bit)
   * - ``dgs_binner_recwr``
     - 1 KB staging per view and buffer, aligned record bursts
   * - ``dgs_binner_cover``, ``dgs_binner_cover_row``
     - coverage: per-splat set-up and eight row lanes
   * - ``dgs_binner_pkg``, ``dgs_binner_recip``, ``dgs_binner_sqrt``
     - number format and pipelined steps of the coverage datapath
   * - ``dgs_binner_delay``
     - delay lines of the coverage datapath, a circular buffer in a RAM above
       4,096 bits
   * - ``dgs_binner_count``
     - banked span-difference counters, sweep, row conversion
   * - ``dgs_binner_plan``
     - band cuts and the band table
   * - ``dgs_binner_table``
     - tile table of a band and the fill state of its tiles
   * - ``dgs_binner_readback``
     - record read-back with a 128-beat buffer, one record per clock
   * - ``dgs_binner_scatter``, ``dgs_binner_wcb``
     - span planning and expansion, and the eight write-combining banks

The binner has one write port. Record writes, tile-table writes and key
bursts go through a fixed-priority arbiter that holds an offered request until
it is taken. Granted sources wait in a 2-entry queue for their beats, so the
next request can be taken while the previous burst's beats are still going
out. Reads come only from the record read-back.

Record packing and writes
-------------------------

A record keeps mean, depth and radius as they come. Conic a, r and e take the
upper 24 bits of their binary32 pattern and opacity and color bits 30:12, both
rounded to nearest even, with the carry running into the exponent. The valid
bit is set only for ``CullNone``.

Records of one view arrive with consecutive indices, so a record lands in
staging slot ``idx mod 32`` of its view's current buffer. Each view has two
1 KB buffers in two 256-bit RAMs (even and odd records). A buffer closes at
index 31 of its block or at the view's last record and is written from the
block start in falling powers of two (16 beats for a full block, for example
8 + 2 + 1 for 22 records). A burst therefore stays aligned to its own size. An
odd record count ends with a beat whose upper 32 bytes have no strobes.

Coverage
--------

For every valid record the bounding rectangle holds the tiles whose pixel
centres lie within the radius of the mean, clamped to the viewport. For every
tile row of the rectangle the block forms the x-interval of the ellipse
``a(dx + r dy)^2 + e dy^2 <= L`` over the row's continuous strip of pixel
centres, ``dy`` in ``[16 ty + 0.5 - v, 16 ty + 15.5 - v]``, and takes every
tile column whose centre range ``[16 tx + 0.5, 16 tx + 15.5]`` meets the
interval widened by the x margin.

The interval is exact. Over a strip, the right end is the largest value of
``-r dy + sqrt((L - e dy^2) / a)``. That function is concave, so the maximum
sits at the ellipse's right extremum ``dy* = -r L / (e X)`` when the strip
holds it, with value ``X = sqrt(L (r^2 / e + 1 / a))``, and otherwise at the
strip edge nearest ``dy*``. The left end is the mirror case at ``-dy*``. The
test ``dy0 X <= -r L / e <= dy1 X`` picks the case without a divide. A row is
empty when both ends fall on edges where ``L - e dy^2`` is negative.

The margin is stated once here:

- Level ``L = k^2 (1 + 2^-8)``. This covers the float24 rounding of a and e
  (relative 2^-17 each) and the binary32 and fixed-point error of the mean.
- Each row's interval is widened by 0.5 pixel on both sides. This covers the
  float24 rounding of r (at most ``X 2^-17``), the fixed-point ends and the
  second-order error of the extremum test.
- Every fixed-point end is rounded outward.

The arithmetic is a custom float with a 24-bit significand and a 10-bit
exponent, with multiplies split into two 24 x 12 partial products and a sum
stage, adds split into align and normalize stages, and reciprocal and square
root as one-bit-per-stage recurrences (25 and 24 stages). Means and strip
edges are signed fixed point with 12 fraction bits, so ``dy`` is exact. An
input register and the per-splat set-up (reciprocals of a and e, ``X``,
``r L / e``) take 60 stages and each row lane 41 stages. All stages share one
advance enable, which drops only when the consumer stalls.

The fields that ride along the reciprocal, square root and row latencies go
through delay lines. A line of more than 4,096 bits is a circular buffer in a
``dgs_ram_1r1w`` of ``Depth - 1`` words followed by one output register. Each
advance writes one word and reads the oldest one, so the line behaves exactly
like the shift register it replaces, and the consumer sees a register. The
lines past the reciprocals and the square root of the set-up and the row
lanes' group line are in RAMs. The lanes' own lines are below 4,096 bits and
stay in flops.

The lanes take eight tile rows per clock. A splat with more rows holds the
input for one clock per eight rows. Counters are banked by ``ty mod 8``, so the
eight rows of a group always hit different banks.

Counters
--------

Each bank has a start RAM and an end RAM (20 bits, 2 x 12 x 90 words, address
``((ty / 8) * 2 + view) * 90 + tx``). A span adds one to ``start[tx_lo]`` and
one to ``end[tx_hi]``. Each RAM does one read-modify-write per clock with a
one-entry forward of the previous write, which the read of the next clock
misses. The count of a tile is the running sum ``sum start[<= tx] - sum
end[< tx]`` along its row. Two RAMs per bank were chosen over one RAM with two
updates per clock because the wrappers have one write port.

At job start a sweep zeroes the rows in use, ``ceil(TY/8) * 2`` row pairs of
TX words, in all banks at once. ``proj_ready_o`` and ``color_ready_o`` stay low
until the sweep ends.

Band planning
-------------

Planning walks the rows of view 0 and then view 1 at one tile per clock,
turns the differences into counts and writes each count back into the start
RAM. A row needs ``sum ceil(count / 8) * 64`` bytes of lists. A band needs its
table, 8 bytes per tile padded to 64 bytes, plus its lists. A band is closed
when the next row would not fit the half, when it has ``band_cap`` rows
(nonzero cap), or at the end of a view. A row whose table and lists alone
exceed the half raises ``err_keybuf_o`` once planning ends, and nothing is
scattered. The band table holds up to 180 bands in flops. The job fields that
planning reads (tile counts, band cap, half size) pass through a register,
because planning starts long after the job start.

Tile table and list placement
-----------------------------

The specification fixes the table and the 64-byte alignment of lists but not
their placement, so we place them densely: the lists follow the padded table
in tile order, each one ``ceil(count / 8) * 64`` bytes long. Table entries of
tiles past the band's end, up to the next 64-byte boundary, are zero. The
table goes out in groups of 32 entries as bursts of 4, 2 and 1 beats from a
256-byte-aligned group start.

Pass two
--------

A band waits until its half is free. The first two bands use halves 0 and 1,
and band b + 2 starts only after the release of band b. The table builder
reads the band's counts, writes the table and sets the fill state (list base
in keys, count, keys emitted) of every tile. The record read-back starts after
the table writes have their responses. Pass one has already waited for every
record write response, which fences the read-back.

The read-back issues 16-beat bursts (aligned tail as for writes) while its
128-beat buffer has room for them. Beats marked err are counted and dropped.
It hands over one record per clock, skipping culled records and the odd tail.
The key is the record's depth bits over the Gaussian index.

Scatter
-------

Tile (tx, ty) belongs to write-combining bank ``(tx + 3 ty) mod 8``. A run of
eight neighbouring tiles of one row therefore uses every bank once, and the
short spans of neighbouring rows mostly use different banks. A row is cut into
full runs of eight tiles and a tail of one to eight tiles.

On its way into the 2-entry group queue, every row of a group is planned:
whether it lies in the band, its full runs, its tail and the banks the tail
touches. The pairs of tails that share a bank are marked too. The expander
works from the queue's registers and only makes choices on these precomputed
bits:

- The held group sends, in one clock, every pending tail that shares no bank
  with an earlier tail taken in that clock (row order). When its tails are
  done it sends its full runs, one per clock, each to all eight banks.
- The held group's last clock is known without the row-order choice. It is
  the clock where no two pending tails clash and no full run is left, or the
  clock of the last full run.
- In that clock the next group's tails join in row order wherever their banks
  are free. What is left of the next group becomes the held group.

For rows of up to eight tiles this packs the tails first-fit in row order.
The keys of one tile may go out in any order, so full runs can follow the
tails. The expander's choice is two short chains of gates over eight rows.
Each bank takes its keys through a 2-entry queue, so neither the coverage
block's stall nor a bank's stall waits on the expander's decision.

A bank is a three-stage pipeline:

1. Read the tile's fill state.
2. Form the key's position (list base plus keys emitted), write the state back
   with one forward for back-to-back keys of a tile. A key past the tile's
   count is dropped and raises ``err_internal_o``.
3. Place the key in the slot of its set. The bank has 32 sets, indexed by
   ``{ty[3:0], tx[3]}``, of one slot each (256 slots in all). A band holds one
   view, so the view needs no place in the index. A slot covers one
   256-byte-aligned block of one tile's list and keeps the range of key
   positions written.

A slot is pushed to the bank's 8-entry flush queue when its last key position
(31) is written or the tile's last key arrives. A key for another block of the
set evicts the slot, which costs one clock. Each set has two key buffers, so a
flush can drain while the set refills. Even and odd key positions sit in two
RAMs, so a flush reads two keys per clock and only the lines it touched. It
writes the smallest aligned burst of 1, 2 or 4 beats that holds those lines,
with strobes for its keys.

At band end every valid slot is flushed, and a sweep of the fill states
compares keys emitted with the counts. A mismatch raises ``err_internal_o``
with an assertion unless a memory error has been seen in the job.

Hand-off, flush and idle
------------------------

A band is pushed into the 2-entry band queue once every write of the band has
its response (own count of requests minus responses, and
``mem_wr_outstanding_i``). ``band_t.last`` marks the final band. On
``job_flush_i`` the binner accepts and drops its inputs, issues no new memory
request, finishes a burst whose request was taken, takes the remaining read
beats and write responses and then raises ``idle_o``. Its sources stay quiet
until the next job start clears them. The write sources see the flush one
clock late, from the drain state, because the flush input would otherwise run
through the request multiplexer to the port. The port's request valid drops in
the flush clock itself. ``perf_pass1_o`` is high from job start
until the last splat is counted and the record writes have their responses.
``perf_keys_o`` counts the keys placed in the buffer each clock.

Rates
-----

Figures below come from ``make perf-binner`` (measured scene of the
specification: 256 x 256, two views, N = 20,000, radii 3 to 30 pixels, fixed
150-cycle memory latency, no backpressure).

.. list-table::
   :header-rows: 1

   * - Quantity
     - Result
     - Target
   * - pass-one cycles, eight rows per clock
     - 40,258
     - G = 40,000
   * - pass-one cycles, four rows per clock (variant of the top with ``RowLanes = 4``)
     - 42,704
     - G = 40,000
   * - keys emitted / float64 required keys
     - 232,571 / 226,466 (+2.7 %)
     -
   * - pass-two scatter cycles, both views
     - 49,215
     - max(N/2, K/8) per view, about 14,500
   * - scatter rate
     - 4.73 keys per clock
     - 8 keys per clock peak
   * - coverage latency (record in to row spans out)
     - 101 clocks (first record of the coverage testbench, read with a probe module)
     -

With four rows per clock, 2,382 cycles of pass one were input stalls of
splats with five rows (read with a probe module), so we build eight lanes.

Pass two falls short of the plan's two records per clock. The read-back and
the coverage block take one record per clock, and the scatter needs about 1.23
clocks per record on this scene, mostly because some groups need a second
clock in the expander. The scatter of view 0, about 24,600 cycles, is
therefore exposed for about 1.7 times its budget. On wide views with records in random
order the direct-mapped sets evict often, so the rate falls to about 0.67 keys
per clock (the ``wild`` job of ``make test-binner``, 1440 x 1000, with random
memory latency and backpressure).

Verification
------------

The testbench in ``dv/unit/binner`` drives ``proj_t`` and ``color_t`` streams
with independent random gaps into the binner and serves its client port with a
memory model (random latency 20 to 150 clocks, 20 % backpressure on every
channel, in-order return, optional error beat). Expected values come from
float64 reference code written from the specification: record packing, and
for every splat the required tiles (a pixel centre with ``q <= k^2`` on the
packed values) and the allowed tiles (continuous strip, level
``k^2 (1 + 2^-7)``, 0.75 pixel widening).

Each band handed over is checked against memory: half parity, view and row
order, last flag, cap, fit in the half, table offsets (aligned, in order, not
overlapping), every key a valid splat of the view with its depth, each key at
most once per tile, no key outside the allowed tiles and every required key
present. After the job the records are compared bit by bit, the band cuts are
checked to be greedy and ``perf_keys_o`` is summed against the lists. Every
burst is checked for size, alignment to its size and 4 KB crossings.

.. list-table::
   :header-rows: 1

   * - Job
     - Content
   * - scene
     - 3,000 Gaussians, two views, 256 x 256
   * - wild
     - 300 Gaussians, 1440 x 1000, eigenvalues from 0.05 to about 31,600
       px^2, needles, means off the viewport, culled records
   * - needles
     - 64 needles of eigenvalues 90,000 and 0.5 px^2 at 0, 45, 90 and 135
       degrees
   * - smallkb
     - 64 KB key buffer, nine or ten bands
   * - cap3
     - band cap 3
   * - keybuf
     - 512-byte key buffer: KEYBUF, no write into the key buffer, flush
   * - again
     - one view, band cap 1
   * - readerr
     - an error beat in pass two, the band ends without an INTERNAL error,
       then a flush
   * - abort
     - flush during pass one while the streams still run
   * - after
     - a normal job after the abort

``make test-binner-cover`` runs the coverage block alone on 3,000 splats,
including the 45-degree needle of eigenvalues 90,000 and 0.5 px^2, and also
checks the keys against the float64 model of the unpacked conic.
``make test-binner-delay`` runs four delay lines, three in RAMs and one in
flops, with a random advance enable against a queue model.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make test-binner`` (seeds 1 to 5)
     - 0 errors
   * - ``make test-binner-cover`` (seeds 1 to 4)
     - 0 errors, about 1 % extra tiles
   * - ``make test-binner-delay`` (seeds 1 and 2)
     - 0 errors, about 40,000 words checked
   * - ``make perf-binner``
     - 0 errors, figures above
   * - ``tb_binner`` and ``tb_binner_delay`` built with ``verilator --binary
       --assert --timing -Wall -Wno-SYNCASYNCNET -Wno-UNUSEDPARAM`` and run
       with seed 1
     - build without warnings, 0 errors on the same jobs

Two deliberate test bugs were applied by hand to copies of the RTL (never to
the files in ``rtl/binner``) to see that the count check catches them. Both
runs ended with the ``count_check`` assertion and exit status 1.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Caught by
   * - scatter drops the last tile row of every band
     - ``count_check`` assertion, ``err_internal_o``, missing keys in the
       testbench
   * - tile fill state set to one key less than the count
     - ``count_check`` assertion, ``err_internal_o``

Design-review rows covered here: R1 (keys take their depth from the record and
are checked against it), R5 (pass-one cycles against G above) and R10 (every
binner burst is checked for alignment to its size, with the key-buffer base
placed 256 to 4,096 bytes before a page end).

Known limits
------------

- Pass two runs at one record per clock and about 4.7 keys per clock on the
  measured scene, below the plan's two records and eight keys per clock. The
  read-back alone could hand over both records of a beat, but the coverage
  block takes one record per clock and the eight banks already limit the
  scatter. Two records per clock would need a second coverage set-up and
  eight more row lanes, an expander that takes two groups per clock, and
  about twice the banks to sustain eight keys per clock at the packing seen
  here.
- The write-combining sets are direct mapped, so wide views thrash.
- The two deliberate test bugs above were run by hand. No make target runs
  them.
- The RAM depths of the counters (2,160) and fill states (1,080) are not
  powers of two. Synthesis lint warns that the wrapper's read can pass the end
  of the array.
- The delay lines in RAMs round their depth up to a power of two (23, 24 and
  40 words to 32, 32 and 64), and the words past the line's length are never
  used.
- The binner meets the 2,080 ps clock in synthesis with the RAMs as black
  boxes (``make -f syn/syn.mk synth-binner``, which also runs static timing).
  The run gives 504,818 cells and an area of 75,527 um^2. Static timing at the
  slow corner gives a worst setup slack of 122 ps with no failing endpoint,
  and the fast corner a hold slack of 8 ps with ideal clocks. The worst setup
  paths run from the job port into the read-back and through the coverage row
  lanes. The synthesis estimate of the layout still misses the clock by
  57 ps. Its worst paths are in the coverage row lanes, from counter read data
  into RAM writes, and from the scatter's burst arbiter to the write-request
  port. Static timing has no
  access times for the black-box RAMs, so the paths that start or end at a RAM
  must be checked again with the macros' timing models.
- ``make -f syn/syn.mk synth-binner_cover`` stops, because that target does
  not leave the RAMs as black boxes and the coverage block now has RAMs in its
  delay lines. With the RAMs added as black boxes to that target, the run gave
  181,836 cells, an area of 27,811 um^2 and a worst setup slack of 121 ps.
- Lint of the binner alone reports ``SYNCASYNCNET`` on ``rst_ni``. The shared
  FIFO shows the same warning, so it comes from the common assertion macros.
  The Verilator build of the testbench shows it too, together with the
  unused parameters of the shared package, and needs a waiver for both.
