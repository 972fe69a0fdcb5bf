Splat fetch
===========

Splat fetch (``dgs_splat_fetch``) turns the two key streams of the sorter into
the two halves of the ping-pong splat queue. Every key is looked up in a record
cache of 2,048 records. A miss reads the 32-byte record of the Gaussian with a
narrow read, and queued entries leave in key order, each only once its record
is present. Output half p carries the tiles whose sequence tag has parity p, and
the raster takes the current tile from one half while the other offers the head
of the next tile. This is the ping-pong buffer of the motion-estimation
reference ("A Hardware-Efficient Multi-Resolution Block Matching Algorithm and
Its VLSI Architecture for High Definition MPEG-Like Video Encoders", Section
V-C, where a ping-pong local search window buffer hands data from one search
stage to the next), with one half per tile.

Behind the two halves sit three queue regions, one for each tile in flight: the
current tile, the next one and the one after next. The regions rotate as the
raster moves on, and each output half is fed by the region of whichever of the
current and the next tile has its parity. The tile after next can therefore be
looked up as soon as its stream has passed the current tile, before it becomes
the next tile.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``dgs_splat_fetch``
     - stream inputs, lookup slots, tag banks, misses and fills, record store,
       queue regions, output halves, raster position, termination, sweep, idle
   * - ``dgs_splat_lookup``
     - tag compare, pending and pin state of the four ways, victim choice and
       the updated set of one lookup
   * - ``dgs_splat_queue``
     - one queue region, a 256-entry RAM FIFO with a prefetched head
   * - ``dgs_splat_pkg``
     - cache geometry, tag and entry formats

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Wrapper
   * - Record store
     - two banks of 1,024 x 256 bits, one line per record
     - ``dgs_ram_1r1w``
   * - Tag store
     - eight banks of 64 sets x 4 ways x 58 bits
     - ``dgs_ram_1r1w``
   * - Queue regions
     - 3 x 256 entries x 62 bits
     - ``dgs_ram_1r1w``

The cache is four-way set-associative. The set of Gaussian g in view v is
g[8:0] XOR (v << 8), and the tag keeps v and g[18:9]. A way holds a valid bit, a
pending bit with the number of its fill, the tag, and the position of the last
queued entry that reads the line (its tile's sequence tag and its index in the
tile). The set's lowest three bits pick the tag bank, and its lowest bit picks
the record bank.

Lookup
------

Each stream has one lookup slot. A slot reads its set in one clock and resolves
it in the next, and both streams issue in the same clock when their sets sit in
different tag banks. On a bank clash the stream of the current tile normally
goes first. The next tile's stream goes first instead while its region is below
the run-ahead cap and the current region is within 64 entries of the cap or
already holds its tile's TokEnd, so that the next tile starts with a deep
run-ahead. This choice is registered, and being a clock old only changes which
stream waits. A stream that retries a held lookup goes second, so that a
retrying next tile cannot shut out the tile after next on the same bank.
A slot keeps its own copy of the set while it waits, and the other slot may not
take the same set meanwhile, so neither update is lost. A read of a set that is
written in the same clock takes the written value.

- On a hit on a present line the entry points at the line.
- On a hit on a pending line the entry waits for the same fill, whose number it
  carries.
- On a miss the victim is an empty way, else a free way from a rotating start.
  The line gets the tag, the next fill number and the pending bit, and the
  narrow read goes to the miss FIFO.
- Every lookup moves the line's last-reader position forward. A line already
  read by a later tile keeps that later position.

A way is free when its fill is not outstanding and the raster has consumed its
last reader, that is the reader's tile is older than the raster's tile, or is
the raster's tile at an index below the count of entries the raster has taken.
A line is therefore never evicted while its fill is outstanding or while a
queued entry still needs it. Fills return in issue order, so fill f is
outstanding exactly when (f - returned) < (issued - returned) in 16-bit
arithmetic. No clear is needed when a fill returns, and every write of a set
refreshes its pending bits.

At most one miss is allocated per clock. If both slots miss, or both write the
same tag bank, the slot of the stream that goes first wins and the other waits a
clock.

Pin limit
---------

A way is held by tile t when its last reader is t. The ways of a set held by the
next tile and the tile after next together are at most three, and those held by
the tile after next at most two. A lookup of a later tile that would break
either bound, or that finds no free way, leaves its slot for a held register
and retries from there, so the current tile's stream is never blocked behind
it. A hit on a way that a later tile already holds adds no pin, except that a
way of the next tile read by the tile after next counts against the second
bound.

- The current tile can always allocate: at least one way is not held by a later
  tile, and it is free, pending (a fill returns) or held by an earlier entry of
  the current tile (the raster consumes it).
- The next tile is never shut out by the tile after next, which leaves it at
  least one way of every set.
- The bounds hold across a tile change. The new next tile is the old tile after
  next, with at most two ways, and the new tile after next holds none.

Assertions check both bounds on every tag write. With a limit of two ways for
one next tile, the next tile stalled at its first set with three entries, often
about 100 entries into its run-ahead, because neighbouring tiles share most of
their lines.

Misses and fills
----------------

A miss reads 32 bytes at rec2d_base(view) + 32 x index. Up to 8 misses wait for
the port and up to 128 narrow reads are in flight. Each return is written to
the line recorded for it, from byte lanes [addr[5] x 32 +: 32] of the beat.
``perf_gather_o`` pulses once per read handed to the port. A beat with the
error flag is counted but not written, and the job then ends with status MEM.

A head entry that waits for the fill arriving in this clock leaves at once and
takes its record from a register that holds the beat's lane, instead of reading
the record store one clock later. This saves a clock at the end of every wait
for a fill.

Queue regions and output halves
-------------------------------

An entry holds the token kind, the tile, the line and the fill number that it
waits for. Entries are registered once and then written to the RAM FIFO of
their tile's region. The current tile and the tile after next share a stream,
so a region takes entries from one slot at a time. The head of each region is
prefetched into four registers.

Each output half reads the head of one region, chosen by a one-hot register
that moves on when the raster leaves a tile. The half of the finished tile then
serves the old tile after next, which has become the next tile. An item leaves
the head only when its fill has returned, and its record read fills a
four-entry output FIFO, which drives ``splat_valid_o`` and ``splat_tok_o``. The
current tile's half reads first, and the other half reads in the same clock
when its record sits in the other bank. The current half reads at one item per
clock, so without the second bank the next tile's first item would be read
only after the switch, and the raster would lose a clock at every tile change.
An output half never holds two tiles, so a termination can clear it whole.

A stream's token of tile s is looked up only while s is the raster's tile, the
next or the one after, so a region never holds two tiles. The entries of a
region that are not yet taken by the raster may not exceed ``job.run_ahead``
for items (0 acts as 1, and above 254 as 254), and 256 for all tokens.

The raster's position is kept here as its tile and the count of items it has
taken. It moves to the next tile when the raster takes a TokEnd from the current
half or terminates the tile, and the raster switches halves on the next clock.
The half that the raster leaves offers the TokStart of the new next tile about
three clocks later.

Termination
-----------

On term(s) for the raster's tile s, the region of s and the output half s & 1
are cleared at once: the region's RAM FIFO, prefetch, registered entry and
occupancy, and the half's output FIFO. The region of tile s + 2, on the same
stream, is left as it is. A held lookup of tile s is dropped, a slot that holds
one completes without effect, and the stream then discards tokens of tile s
until a token of another tile arrives. Fills already issued for tile s still
return and install their lines. A term for any other tile is ignored.

Job start, flush and idle
-------------------------

``job_start_i`` starts a sweep that clears the eight tag banks in 64 clocks, resets
the fill counters and the raster position, and empties every queue. The inputs
hold at most two tokens per stream during the sweep. Under ``job_flush_i`` the
inputs are accepted and discarded, the queues and miss FIFO are cleared, no read
is issued, and returns are still accepted. ``idle_o`` is high when no token,
lookup, queued entry or read is held.

Rates
-----

- Two lookups per clock, one per stream, when their sets sit in different tag
  banks, and one miss allocation per clock.
- Up to two record reads per clock, one per half on different banks, and one
  token per half and clock to the raster.
- Counted from the registers of the RTL (not measured), a token is written to
  its region three clocks after its handshake (input FIFO, tag read and
  resolve, entry register). With the region empty and the record present it is
  offered to the raster about eight clocks after the handshake (RAM FIFO,
  prefetch, record read, output FIFO). An entry that waits for a fill is
  offered two clocks after its beat arrives.
- The tag sweep at job start holds the first lookup for 64 clocks.

The testbench phases below report the raster model's idle clocks, counted while
it has started a tile, wants an item and finds none, and how many of them fall
in the first tile of the job.

.. list-table::
   :header-rows: 1

   * - Phase (``make test-splat``, seed 1)
     - Tiles
     - Reads
     - Clocks
     - Raster idle clocks
     - In the first tile
   * - one set
     - 12
     - 204
     - 14,831
     - 12,965
     - 1,258
   * - random
     - 60
     - 4,947
     - 13,629
     - 5,057
     - 0
   * - long
     - 8
     - 6,346
     - 14,780
     - 5,887
     - 1,352
   * - after flush
     - 20
     - 1,150
     - 5,073
     - 812
     - 424
   * - rate
     - 20
     - 910
     - 2,218
     - 17
     - 17
   * - overlap
     - 24
     - 1,225
     - 4,794
     - 307
     - 177
   * - short
     - 64
     - 2,249
     - 5,203
     - 2,302
     - 173
   * - term three
     - 40
     - 2,400
     - 7,458
     - 6,811
     - 388
   * - three pins
     - 30
     - 299
     - 33,779
     - 33,351
     - 912

The idle clocks of the one-set, random, long, flush, term-three and three-pins
phases come from memory latencies of 20 to 400 clocks on mostly missing keys,
and in the three-pins phase from 30 tiles that share the four ways of one set.
In the rate phase (latency 20, no backpressure, 150 keys per tile with 110
shared with the previous tile, every second tile terminated after 60 keys) all
17 idle clocks fall at the start of the first tile, and none is lost at the 19
tile changes. In the overlap phase 130 clocks are lost after the first tile for
4,140 items taken (311 with two regions and no fill forwarding, and 1,738 on the
design with two tag banks, two ways for the next tile and the current stream
always first).

Synthesis at the slow corner (``make synth-splat_fetch``, RAMs as black boxes)
meets 2,080 ps with 5 ps to spare by the synthesis estimate of the layout (7,309
registers, area 5,227), and the timing of the whole netlist that follows gives a
setup slack of 276 ps and a hold slack of 13 ps. The worst path runs from the
tag RAM through the lookup and the slot hand-off into the region occupancy
counters. The earlier run of the two-region design gave 6,655 registers and area
4,516. With the same-set forward flag of a slot taken from the tag bank ports,
the estimate missed by 2 ps, so the flag is matched against the slots' own sets
instead. The eight tag banks widen the multiplexer from the tag RAMs into the
lookup, which took 20 ps of margin and 10% of area compared with two banks.
Entries are registered before the queue RAM, because the path from the tag RAM
through the lookup into the queue RAM missed by 51 ps without that register. The
lookup alone (``synth-splat_lookup``, ports unregistered) was not run again
after the pin limit changed. It missed by 26 ps port to port before, and inside
the unit it sits between registers.

Measured scene
--------------

The targets on the measured scene are an accept rate of at least 0.90 and a job
of at most 1.2 x (pairs + projected) clocks, with gather bytes at most 16 x
pairs. The table gives seed 1 of ``make test-top-throughput`` with the earlier
blend array, in which a tile needed a free output bank to finish, for the
design of each step.

.. list-table::
   :header-rows: 1

   * - Design
     - Accept rate
     - Splats, work clocks
     - Job clocks, budget
     - Gather bytes, 16 x pairs
   * - two regions
     - 0.8964
     - 121,604, 135,654
     - 201,515, 193,924
     - 1,739,744, 1,945,664
   * - three regions
     - 0.8970
     - 121,612, 135,578
     - 201,439, 193,934
     - 1,742,208, 1,945,792
   * - three regions, retries second, fill forwarding
     - 0.8974
     - 121,729, 135,652
     - 201,513, 194,074
     - 1,751,968, 1,947,664

Here the accept rate misses its target by about 0.003, or 400 work clocks, and
the job clocks miss theirs by about 7,400. The job spent about 65,700 clocks
before the first tile (pass one, the scatter of view 0 and the first sort), and
the rest was almost all work clocks, so that front end needed an accept rate
near 0.95 for the job target. With the newer units the job misses its budget by
about 460 clocks (see below).

Where the clocks are lost
~~~~~~~~~~~~~~~~~~~~~~~~~

``make perf-splat-idle`` runs the same scene with a probe that sorts every work
clock without an accepted splat by what the current output half shows. For the
two-region design it was adapted to the old signal names.

.. list-table::
   :header-rows: 1

   * - Lost work clocks
     - Two regions
     - Final design
   * - head entry waits for its fill
     - 12,069
     - 13,199
   * - nothing ready in the half
     - 1,981
     - 724
   * - a splat offered and not taken
     - 0
     - 0

Of the 12,069 fill waits of the two-region design, 1,086 fall on the first 16
items of a tile (225 of them in the first tile of the job), 1,732 on items 0 to
63, 3,705 on items 64 to 127, 3,286 on items 128 to 191 and 3,346 later. In
10,773 of them the current region held 96 or more entries, and in 11,123 the
awaited fill was among the next 16 to return. The lost clocks are therefore
spread over the middle of the tiles, where the raster catches up with fills
while its region still holds a deep run-ahead, and not on the first entries of
a tile after a short one. A fill takes about 172 clocks from request to data
under the load of the back end, which leaves little of the 192-entry cap.

Choice of the third region
~~~~~~~~~~~~~~~~~~~~~~~~~~

We chose a third queue region over a prefetch of the first keys of the tile
after next, because the prefetch needs a third key stream or a reordered stream
from the sorter, and the sorter interface cannot change now. The region works
as intended but gains 0.0006 on this scene, for two reasons.

- Stream p carries tile s + 2 only behind the rest of tile s. The median list
  has 370 keys, the median tile is cut after 236 items (500 of 512 tiles
  terminate), and a region holds at most 192 untaken items, so the stream
  reaches tile s + 2 about 60 clocks before tile s ends. Only 97 of 510 tiles
  had their first lookup while two tiles ahead (98 with the new blend array),
  on average 95 clocks earlier than before.
- The waits that an earlier start can remove, those at the first items of a
  tile, are under a tenth of the lost clocks.

The figures do not show that a prefetch through the sorter would do better,
since the bulk of the waits lies in the middle of tiles. They point at the
lookup rate of the current stream. With the new blend array, ``make
perf-splat-idle`` counts 100,293 lookups of the current stream in about 137,600
work clocks. The stream loses 14,683 clocks to the next tile's stream (a lost
miss or tag-write arbitration, or a tag-bank read clash), 8,165 to a set
without a free way, 954 to a full miss queue and only 2,259 to the cap. Two
miss allocations per clock or a second tag read port would attack this, but
both lie on the tag path, which has 5 ps of margin.

Two smaller changes came with the third region. A retry of a held lookup goes
second, so that a bouncing next tile does not shut out the tile after next, and
a head entry takes its record from the arriving beat, which saves a clock in
each wait for a fill (1,015 waits with the new blend array). The priority margin of 64 entries was checked again
with three regions: margins of 16, 32, 96 and 128 entries gave accept rates of
0.8932, 0.8958, 0.8947 and 0.8918. A rule that let the tile after next look up
only in clocks that the next tile left unused gave 0.8948 (with the retry rule,
before fill forwarding) and was dropped.

With the new blend array hand-off
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The blend array now lets tiles of any length follow back to back. With it, and
with the other units as they stood at the same time, seed 1 of ``make
test-top-throughput`` gives the figures below.

.. list-table::
   :header-rows: 1

   * - Design
     - Accept rate
     - Splats, work clocks
     - Job clocks, budget
     - Gather bytes, 16 x pairs
   * - two regions
     - 0.8825
     - 121,504, 137,680
     - 194,546, 193,804
     - 1,743,264, 1,944,064
   * - final design
     - 0.8842
     - 121,692, 137,622
     - 194,488, 194,030
     - 1,751,808, 1,947,072

``make perf-splat-idle`` on the final design sorts the 15,930 lost work clocks
into 15,162 fill waits (613 in the first tile, 1,333 at items 0 to 15 of a
tile, in 1,015 waits), 768 with nothing ready and none with a splat offered.
Every lost clock is thus one in which splat fetch has nothing to offer, and the
faster blend array meets more of the fills before they arrive.

Testing
-------

The testbench ``dv/unit/splat/tb_splat.sv`` plays the sorter, the memory port
and the raster. Records are a hash of the view, the index and the job number,
so the checker computes the record that every item must carry. The memory model
returns narrow reads in order after a random latency with random gaps and
request backpressure, with the record in the lane of addr[5] and random bytes in
the other. The raster model takes only from the half of its current tile,
checks TokStart, every item's record in key order and TokEnd, and terminates
chosen tiles after a given item count. After a termination the sorter model may
still send a few tokens of that tile. Every phase runs under a cycle
watchdog and ends only when the unit is idle with no read outstanding, and the
gather pulses must equal the reads.

.. list-table::
   :header-rows: 1

   * - Phase
     - What it covers
   * - one set
     - 12 adjacent tiles of up to 40 keys each, all in one cache set, drawn
       from 60 Gaussians so that neighbouring tiles share lines, latency 100 to
       400 clocks, every third tile terminated after 4 to 13 items while reads
       are in flight, later tiles reusing the set (design-review R2 and R3). The
       phase fails unless at least one termination meets a read in flight.
   * - random
     - 60 tiles of 0 to 300 keys over a pool of 3,000 Gaussians in both views,
       one tile in three terminated at a random point, latency 20 to 300
   * - long
     - 8 tiles of about 1,000 keys, more than a region holds, some terminated
   * - flush
     - a flush in the middle of a job, then a job over the same indices with
       new record contents, which catches any record kept across jobs
       (design-review R6)
   * - rate
     - latency 20, no backpressure, idle clocks at tile changes
       (design-review R4)
   * - overlap
     - latency 150, no backpressure, 24 tiles of 300 keys over random sets,
       neighbours sharing 260 keys, every tile terminated after 180 items. The
       phase fails if the raster idles after the first tile for more than a
       tenth of the items it takes (design-review R12).
   * - short
     - latency 150, 64 tiles in which every fifth has 250 keys, every third of
       the rest none and the others up to 6, so that a stream reaches the tile
       after next while the current tile renders. The phase fails unless entries of
       three tiles are queued at once in some clock.
   * - term three
     - 40 tiles of 60 keys that all miss, latency 100 to 400, every tile cut
       after 3 to 20 items. The phase fails unless some termination meets reads
       in flight with the tile after next already queued.
   * - three pins
     - 30 tiles of 12 keys, all in one cache set and drawn from 40 Gaussians,
       latency 100 to 400, every fourth tile cut after 4 items. The phase fails
       unless a lookup of the tile after next is held back at the pin limit.
   * - current set
     - one tile of 120 Gaussians, all in one cache set, drained by a raster
       ready on 30% of clocks, so that the tile's lookups run while it is the
       current tile and every way is reused. Every record is checked.

.. list-table::
   :header-rows: 1

   * - Run (``make test-splat``, seed 1)
     - Records checked
     - Reads in flight at most
     - Errors
   * - all phases
     - 28,697
     - 128
     - 0

The coverage conditions of the last three phases read the region occupancy,
the fill counters and the held lookups from the design. Expected records and
tile order come from the testbench's own model. The pin bounds, the one-hot
region choice of each output half, one push per region and clock, and the tile
of every entry pushed and offered are checked by assertions in the design.

Known weaknesses
----------------

- A line whose fill number lies 65,536 fills back can look pending until the
  fill of the same number returns. This delays its readers but never returns a
  wrong record.
- A bounced lookup of a later tile retries every clock. While a retry holds a
  set, a lookup of the same set by the other stream waits a clock.
- With three ways of a set held by later tiles, the current tile has one way
  left there, and its stream waits while that way holds an entry that the
  raster has not yet taken.
- When both streams ask the same tag bank, or both slots miss, one of them
  waits a clock. On the measured scene this costs the current stream 14,683
  clocks (``make perf-splat-idle``).
- The tile after next is looked up only once its stream has passed the current
  tile, which on the measured scene happens for 98 of 510 tiles
  (``make perf-splat-idle``).
- After a tile change the half that the raster leaves offers the next tile's
  TokStart about three clocks later (counted from the registers, not
  measured), which a run of empty tiles may pay at each tile.
- The accept rate and the job clocks on the measured scene are below their
  targets (see above).
