Binner
======

The binner turns the projected splats of a job into 2D records and per-tile key
lists. Pass one packs and writes every record and counts the tiles that each
splat covers. Band planning cuts the views into bands that fit a key-buffer
half. Pass two reads the records of a band's view back, two per clock,
recomputes the same coverage and scatters the keys into the half through a
write-combining buffer. One coverage datapath serves both passes, so the
counts of pass one and the keys of pass two agree by construction.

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
     - coverage: two per-splat set-ups and eight row lanes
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
     - record read-back with a 256-beat buffer, one beat (two records) per
       clock
   * - ``dgs_binner_scatter``, ``dgs_binner_wcb``
     - span planning and expansion, and the sixteen write-combining banks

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
``r L / e``) take 60 stages and each row lane 43 stages. The two adds of each
interval end and the tile-column clamp have a stage each. All stages share
one advance enable, which drops only when the consumer stalls.

The fields that ride along the reciprocal, square root and row latencies go
through delay lines. A line of more than 4,096 bits is a circular buffer in a
``dgs_ram_1r1w`` of ``Depth - 1`` words followed by one output register. Each
advance writes one word and reads the oldest one, so the line behaves exactly
like the shift register it replaces, and the consumer sees a register. The
lines past the reciprocals and the square root of each set-up and the row
lanes' group line are in RAMs. The lanes' own lines are below 4,096 bits and
stay in flops.

The lanes take eight tile rows per clock. A splat with more rows holds the
input for one clock per eight rows. Counters are banked by ``ty mod 8``, so the
eight rows of a group always hit different banks.

Pass two feeds the block a pair of records with every take. The second
record runs through a set-up of its own, which advances with the first, and
the lanes split into two halves of four. Each record takes consecutive rows
in its half, and the pair holds the input for one clock per four rows of the
taller record. A group then carries both records' user fields, and lanes 4 to
7 belong to the second one. In pass one the second set-up stays empty and
both halves serve the one record, so the lanes see exactly the rows and
operands of a single-record group. The set-ups are identical logic, so a
record's spans do not depend on the half that it lands in.

Counters
--------

Each bank has a start RAM and an end RAM of 720 words. A word holds three
20-bit counts, those of tiles ``tx``, ``tx + 30`` and ``tx + 60`` of one row
pair, at word ``((ty / 8) * 2 + view) * 30 + tx mod 30`` and slot
``tx / 30`` (both found by comparing ``tx`` with 30 and 60). A span adds one
to ``start[tx_lo]`` and one to ``end[tx_hi]``. Each RAM takes one
read-modify-write of a word per clock. The read data is registered and the
word is written back with one count incremented two clocks after the read, so
the reads of the next two updates miss that write, and the last two written
words are forwarded by word address. The count of a tile is the running sum ``sum
start[<= tx] - sum end[< tx]`` along its row. Two RAMs per bank were chosen
over one RAM with two updates per clock because the wrappers have one write
port. Counts leave the block through a register, and a conversion writes its
word back one clock after the read, with the other two counts as read, so no
path runs from a RAM's read data into a RAM. A conversion walks a row, so the
next tile of a word comes 30 clocks later and never meets the pending write
(``convert_reread`` assertion).

At job start a sweep zeroes the rows in use, ``ceil(TY/8) * 2`` row pairs of
``min(TX, 30)`` words, in all banks at once. ``proj_ready_o`` and ``color_ready_o`` stay low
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
reads the band's counts, writes the table and sets the fill state of every
tile: the position of its next key (the list base in keys at first) and the
number of keys still to come (the count at first). The record read-back starts after
the table writes have their responses. Pass one has already waited for every
record write response, which fences the read-back.

The read-back issues 16-beat bursts (aligned tail as for writes) while its
256-beat buffer has room for them. The buffer covers 150 clocks of latency at
one beat per clock. Beats marked err are counted and dropped. It hands over
both records of a beat per clock, with the valid bit cleared for a culled
record and for the odd tail, which the coverage block then treats as empty.
A beat with no valid record is dropped at once. The key is the record's depth
bits over the Gaussian index.

Scatter
-------

Tile (tx, ty) belongs to write-combining bank ``(tx + 3 ty) mod 16``. A row is
cut into full runs of eight neighbouring tiles and a tail of one to eight
tiles. A run uses eight different banks, and the short spans of neighbouring
rows mostly use different banks. Sixteen banks were chosen over eight because
a group of pass two carries two records, about 11.6 keys on the measured
scene, which eight banks cannot take in one clock.

On its way into the 2-entry group queue, every row of a group is planned:
whether it lies in the band, its full runs, its tail, the banks of the tail
and the bank of each run's first tile. The pairs of tails that share a bank
are marked too. The expander works from the queue's registers and only makes
choices on these precomputed bits:

- The held group sends, in one clock, every pending tail that shares no bank
  with an earlier tail taken in that clock (row order). When its tails are
  done it sends its full runs, one per clock, each to eight banks.
- The held group's last clock is known without the row-order choice. It is
  the clock where no two pending tails clash and no full run is left, or the
  clock of the last full run.
- In every clock the next group's tails join in row order on banks that no
  pending tail and no current run of the held group touches. The queue head
  keeps a mask of the tails already sent. What is left of the next group
  becomes the held group after the held group's last clock.

Keys of lanes 0 to 3 carry the group's first key and lanes 4 to 7 the second,
and every bank takes the key of the row that feeds it. The keys of one tile
may go out in any order, so list contents match pass one but the order inside
a list depends on the timing. Each bank takes its keys through a 2-entry
queue, so neither the coverage block's stall nor a bank's stall waits on the
expander's decision.

A bank is a four-stage pipeline:

1. Read the tile's fill state.
2. Register the read data.
3. Take the key's position from the state, and write the state back with the
   position advanced and one key fewer to come. The reads of the next two
   keys miss that write, so the last two writes are forwarded. A key that
   finds no keys to come is dropped and raises ``err_internal_o``.
4. Place the key in the slot of its set. The bank has 16 sets, indexed by
   ``ty mod 16``, of one slot each (256 slots in all). A band holds one view,
   so the view needs no place in the index. A slot covers one
   256-byte-aligned block of the key buffer and keeps a mask of the key
   positions written, with the lowest and highest of them.

The fill states of a bank sit in one RAM of 510 words of 49 bits, the 29-bit
next position over the 20-bit count of keys to come. A bank holds the tiles
with ``(tx + 3 ty) mod 16`` equal to its number, in columns ``tx / 16``.
Columns 0 to 4 are kept row by row at word ``5 ty + tx / 16``. Column 5
(``tx`` 80 to 89) has a tile in the bank in only ten rows of every sixteen,
so those tiles follow at word ``450 + 10 (ty / 16) + rank``, where ``rank``
is the place of ``ty mod 16`` among those ten rows, from a constant table of
sixteen entries per bank. The 506 or 507 tiles of a bank then fit four
register-file macros.

Lists start on 64-byte lines, so where the tiles between two tiles of a set are
empty or short, both lists can lie in one block (tiles (0, 0) and (16, 0)
with tiles 1 to 15 empty, for example). A slot is therefore matched by block
alone and takes the keys of every tile of its set that land in the block, in
any order. A hit sets the key's bit in the mask and widens the range to
include the key, so the range never narrows. The flush reads and bursts the
lines of the range, but the strobes follow the mask, because the lines
between two lists can hold the lists of other banks' tiles. The
``slot_range_grows``, ``slot_ends_written``, ``slot_written_outside`` and
``key_written_twice`` assertions hold these rules. The mask adds 32 flops per
slot and per flush queue entry.

A slot is pushed to the bank's 8-entry flush queue when its last key
position (31) is written or the last key of any of its tiles arrives. A key
for another block of the set evicts the slot, which costs one clock. Each set
has two key buffers, so a flush can drain while the set refills. Even and odd
key positions sit in two RAMs, so a flush reads two keys per clock and only
the lines of its range. It writes the smallest aligned burst of 1, 2 or 4
beats that holds those lines, with strobes for its keys. The burst address is registered while the lines
are read.

A round-robin arbiter moves one bank's request per clock into a request
register, and only that register faces the binner's write port. Granted banks
queue up for their beats.

At band end every valid slot is flushed, and a sweep of the fill states
checks that no tile has keys still to come. A mismatch raises ``err_internal_o``
with an assertion unless a memory error has been seen in the job.

Up to sixteen keys are placed per clock, while ``perf_keys_o`` has four bits.
The scatter therefore carries a backlog and reports at most fifteen keys per
clock. A band ends only once the backlog is empty, so the counter is exact at
every band hand-off.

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
``perf_keys_o`` counts the keys placed in the buffer, through the backlog
described under Scatter.

Rates
-----

Figures below come from ``make perf-binner`` (measured scene of the
specification: 256 x 256, two views, N = 20,000, radii 3 to 30 pixels, fixed
150-cycle memory latency, no backpressure). The first column is the binner
with one record per clock in pass two and eight banks, the second the
current one.

.. list-table::
   :header-rows: 1

   * - Quantity
     - One record, eight banks
     - Two records, sixteen banks
     - Target
   * - pass-one cycles, eight rows per clock
     - 40,258
     - 40,258
     - G = 40,000
   * - keys emitted / float64 required keys
     - 232,571 / 226,466 (+2.7 %)
     - 232,571 / 226,466 (+2.7 %)
     -
   * - pass-two scatter cycles, view 0
     - about 24,600
     - 15,405
     - max(N/2, K/8), about 14,550
   * - pass-two scatter cycles, both views
     - 49,215
     - 30,671
     -
   * - scatter rate
     - 4.73 keys per clock
     - 7.58 keys per clock
     - 8 keys per clock
   * - binner job cycles (start to last band out)
     - 91,659
     - 73,349
     -

Two records per clock with the eight banks of before gave 45,290 scatter
cycles (5.14 keys per clock). The groups of a pair carry about 11.6 keys, and
most needed a second clock in the expander, so we went to sixteen banks.

Each block was checked at two records per clock:

- The read-back hands over one beat per clock while its buffer holds data
  (``beat_rate`` assertion), and its 256 beats cover the 150-clock latency.
- The coverage block takes a pair per clock for records of up to four tile
  rows. On the measured scene the scatter stalled it for 7,318 of the 30,671
  clocks (read with a probe module).
- The counters are not used in pass two, so they see no change in rate.
- The banks of the combining buffer take one key per clock each. On the
  measured scene the expander sent keys to an average of 7.58 of the sixteen
  banks per clock and waited on a full bank queue in 655 clocks (probe). The
  write port then limits the rate, since a beat carries about 7.85 keys on
  this scene.

With four rows per clock, 2,382 cycles of pass one were input stalls of
splats with five rows (read with a probe module, before the pass-two changes,
42,704 pass-one cycles), so we build eight lanes.

Full-size scatter
-----------------

``make perf-binner-full`` runs pass one and pass two on a stereo job of
1440 x 1440 pixels per view with N = 524,288 Gaussians from the testbench's
generator (the measured scene's radii, aspects and depths, fixed seed). View 1
sees each splat shifted by the disparity of a 0.064 baseline at fx = 1440.
Memory has a fixed 150-clock latency, and at most 32 writes are in flight, as
at the memory port. The same splats run once in random storage order and once
sorted by the Morton code of their view-0 mean. The key buffer holds each view
in one band. The run takes about eleven minutes and 4 GB, so it is not part of
``make test``.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Random order
     - Morton order
   * - pass-one cycles (G = 1,048,576)
     - 1,050,930
     - 1,050,930
   * - keys, view 0 / view 1
     - 3,294,492 / 3,272,478
     - 3,294,492 / 3,272,478
   * - scatter cycles, view 0 / view 1
     - 15,273,388 / 15,168,335
     - 574,595 / 575,739
   * - scatter rate, view 0
     - 0.22 keys per clock
     - 5.73 keys per clock

The job at this size is estimated from these rates. The back end is taken at
0.58 clocks per key, the rate of the measured scene's job in
``make test-top-throughput`` (201,515 cycles, less pass one, planning, the
scatter of view 0 and the tail, over 232,571 keys). The full-size scene has
about 406 keys per tile and view, against 454 on the measured scene. The
scatter of view 1 hides under the back end of view 0 when it is shorter.

.. list-table::
   :header-rows: 1

   * - Phase
     - Random order
     - Morton order
   * - pass one
     - 1,050,930
     - 1,050,930
   * - planning (2 x 8,100 tiles) and the tile table of view 0
     - 24,300
     - 24,300
   * - scatter of view 0
     - 15,273,388
     - 574,595
   * - back end of view 0, or scatter of view 1 if longer
     - 15,168,335
     - 1,910,805
   * - back end of view 1
     - 1,898,037
     - 1,898,037
   * - job
     - about 33.4 million
     - about 5.46 million
   * - frame time, 72 Hz per eye at 480 MHz
     - 6.67 million
     - 6.67 million

In Morton order the job fits the frame time with about 18 % to spare. In
random order it takes about five frame times. There the scatter is bound by
the write port: 32 writes in flight over 150 clocks allow about 0.21 bursts
per clock, and random order leaves about one key per burst, because a bank's
16 slots serve 506 tiles of the band. To fit the frame time the random job
needs about 1.84 keys per clock, so 8.6 keys per burst, more than one full
line per burst. More ways in the same 256 slots would not change this,
because the misses come from capacity rather than from the mapping. It takes
a slot for nearly every tile of the band, kept until it has collected more
than a line, which at this size means at least 8,100 x 128 bytes, about 1 MB,
sixteen times the plan's buffer. We did not try set associativity for that
reason.

The ``WcbSets`` parameter sizes the buffer for this question only. Sets past
64 per bank keep their tags in flops above the project's limit for flop
arrays, so such a build would need the tags in a RAM.
``make perf-binner-full-sets WCB_SETS=<n>`` runs the random-order job with n
sets per bank, and the first row below is the random job of
``make perf-binner-full``:

.. list-table::
   :header-rows: 1

   * - Sets per bank
     - Slots
     - Key RAM, with the second buffers
     - Scatter rate, view 0
     - Scatter cycles, view 0 / view 1
     - Job estimate
   * - 16 (built)
     - 256
     - 128 KB
     - 0.22 keys per clock
     - 15,273,388 / 15,168,335
     - about 33.4 million
   * - 256
     - 4,096
     - 2 MB
     - 0.32 keys per clock
     - 10,336,515 / 10,234,028
     - about 23.5 million
   * - 1,024, a set for every tile
     - 16,384
     - 8 MB
     - 6.11 keys per clock
     - 539,208 / 536,270
     - about 5.42 million

We therefore keep 16 sets per bank (256 slots, 64 KB of slots and 64 KB of
second buffers), and the specification asks for spatially coherent storage
order.

Macros
------

The RAM wrappers build every array of more than 4,096 bits from the
platform's register-file macros. The counters and the fill states were the
two shapes that mapped worst: a counter RAM of 20 x 2,160 took nine macros
for two counts per row, and a fill state of 69 bits took two macro columns
for 5 bits. Three counts per word and a 49-bit fill state in 510 words
(sections above) keep the data and the output of the binner as before.
Unused bits are the bits of the macros that hold no word of the wrapper.
Both columns are counted in the netlists of ``make synth-binner``, on the RTL
before and after the change. Before it the binner had 659,703 cells and an
area of 227,540 um^2, met the estimate with 23 ps to spare and failed netlist
setup by 23,024 ps on the write-mask nets of the macros.

.. list-table:: Macros of the binner
   :header-rows: 1

   * - Arrays
     - Bits x words, before / after
     - Macros, before / after
     - Unused bits, before / after
   * - counters, 16
     - 20 x 2,160 / 60 x 720
     - 144 / 96
     - 488,448 / 95,232
   * - fill states, 16
     - 69 x 540 / 49 x 510
     - 160 / 64
     - 714,560 / 124,448
   * - key buffers, 32
     - 64 x 512
     - 128
     - 0
   * - read-back buffer
     - 256 x 531
     - 18
     - 11,520
   * - record write buffers, 2
     - 64 x 256
     - 8
     - 0
   * - delay lines in RAMs, 5
     - 32 x 226 (2), 32 x 298 (2), 64 x 161
     - 27
     - 3,776
   * - binner
     -
     - 485 / 341
     - 1,218,304 / 234,976

The counters keep 48 of the 768 rows of their six macros and 4 bits of each
row unused, and the fill states 2 of 512 words and 15 bits of each word.

Verification
------------

The testbench in ``dv/unit/binner`` drives ``proj_t`` and ``color_t`` streams
with independent random gaps into the binner and serves its client port with a
memory model (random latency 20 to 150 clocks, 20 % backpressure on every
channel, in-order return, optional error beat). Expected values come from
float64 reference code written from the specification: record packing, and
for every splat the required tiles (a pixel centre with ``q <= k^2`` on the
packed values) and the allowed tiles (continuous strip, level
``k^2 (1 + 2^-7)``, 0.75 pixel widening). The reference evaluates only the
splat's bounding tile range, which keeps the full-size job within minutes.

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
   * - shared
     - 288 x 256, splats of radius 3 inside single tiles. Every row keys
       tiles (0, ty) and (16, ty), and most rows also (1, ty) and (17, ty),
       with the tiles between them empty, so lists of one bank and set share
       a block. A key of (16, ty) comes first and the others follow in random
       order.
   * - sparse, sparse2
     - 304 x 256 and 304 x 512, lists of 1 to 4 keys, 60 % of the tiles in
       columns 0 to 2 and 16 to 18 and 4 % of the others, keys in random
       order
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
checks the keys against the float64 model of the unpacked conic. It feeds
single records and pairs at random, with four lanes, and credits the spans
of each half of the lanes to that half's record.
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
   * - ``make test-binner-fix``
     - 0 errors, 60,002 conversions checked
   * - ``make test-binner`` with the shared and sparse jobs (seed 1)
     - 0 errors
   * - ``make perf-binner``
     - 0 errors, figures above
   * - ``make perf-binner-full``
     - 0 errors, figures above
   * - ``tb_binner`` and ``tb_binner_delay`` built with ``verilator --binary
       --assert --timing -Wall -Wno-SYNCASYNCNET -Wno-UNUSEDPARAM`` and run
       with seed 1, before the pass-two changes
     - build without warnings, 0 errors on the same jobs. Not repeated since.
       A Verilator lint of ``dgs_binner`` with the same options is clean.

The shared and sparse jobs were also run, with seed 1, against a copy of the
combining buffer from before the slot mask. The lists then held 54 keys too
few in shared, 8 in sparse and 20 in sparse2, and ``no_key_left`` fired in
most banks, so the run ended with exit status 1.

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

Assertions on the two-record path check that the second set-up holds a
record only beside a pair, that every lane's row lies in its own record's
rows, that a single record fills both halves with consecutive rows, that
pairs start at an even index and leave out the odd tail, that the read-back
hands over a beat per clock while it holds data, that no bank takes two runs
in one clock and that the key backlog never wraps.

Design-review rows covered here: R1 (keys take their depth from the record and
are checked against it), R5 (pass-one cycles against G above), R10 (every
binner burst is checked for alignment to its size, with the key-buffer base
placed 256 to 4,096 bytes before a page end) and R14 (the full-size run
above).

Known limits
------------

- The scatter of view 0 on the measured scene takes 15,405 cycles against
  the plan's max(N/2, K/8), about 14,550. It is exposed after pass one.
- Pairs advance in lockstep, so a pair holds the coverage input for as many
  clocks as its taller record needs.
- At full size in random storage order the scatter runs at 0.22 keys per
  clock and the job is estimated at about five frame times. The
  specification asks for spatially coherent order instead. The estimate of
  the whole job rests on the back-end rate of the measured scene, not on a
  full-size run of the back end.
- The key order inside a list now depends on timing. The specification
  leaves it free, and the sorter sorts it.
- The two deliberate test bugs above were run by hand, before the pass-two
  changes. No make target runs them.
- The RAM depths of the counters (720) and fill states (510) are not
  powers of two. Synthesis lint warns that the wrapper's read can pass the end
  of the array.
- The delay lines in RAMs round their depth up to a power of two (23 and 24
  words in each set-up and 42 in the group line, to 32, 32 and 64), and the
  words past the line's length are never used.
- The binner meets the 2,080 ps clock by the synthesis estimate of the
  layout, with 21 ps to spare (``make synth-binner`` on RTL commit 591d277,
  with the combining buffer's slot mask: 735,515 cells, 172,992 of them
  registers, area 200,325 um^2 with 341 macros). The run before the slot
  mask gave 659,302 cells and 14 ps. For it the counters register the RAM read data before the
  increment, counts leave the counter block through a register, the fill
  states of the banks take a register stage after the RAM read, the burst
  address of every bank and the scatter's request are registered, the half
  base and the record base are registered per band, and every row lane has
  two more stages.
- Netlist timing of the same run passes setup with 150 ps and fails hold by
  22 ps (``make synth-binner``). The hold failures run from registers into the
  data pins of macros with ideal clocks and are left to layout.
- Lint of the binner alone reports ``SYNCASYNCNET`` on ``rst_ni``. The shared
  FIFO shows the same warning, so it comes from the common assertion macros.
  The Verilator build of the testbench shows it too, together with the
  unused parameters of the shared package, and needs a waiver for both.
