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
     - stream inputs, read stages and lookup slots, tag store copies, way
       states, misses and fills, record store, queue regions, output halves,
       raster position, termination, sweep, idle
   * - ``dgs_splat_lookup``
     - victim choice, pin limit, updated set and queue entry of one lookup
   * - ``dgs_splat_queue``
     - one queue region, a 512-entry RAM FIFO with a prefetched head
   * - ``dgs_splat_pkg``
     - cache geometry, tag, way state and entry formats, way state functions

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Wrapper
   * - Record store
     - two banks of 1,024 x 256 bits, one line per record
     - ``dgs_ram_1r1w``
   * - Tag store
     - two copies, one per stream, of eight banks of 32 sets x 8 ways x 66 bits
     - ``dgs_ram_1r1w``
   * - Queue regions
     - 3 x 512 entries x 62 bits
     - ``dgs_ram_1r1w``

The cache is eight-way set-associative with 256 sets. The set of Gaussian g in
view v is g[7:0] XOR (v << 7), and the tag keeps v and g[18:8]. A way holds a valid bit, a
pending bit with the number of its fill, the tag, and the position of the last
queued entry that reads the line (its tile's sequence tag and its index in the
tile). The set's lowest three bits pick the tag bank, and its lowest bit picks
the record bank.

Lookup
------

Each stream has a read stage, a lookup slot and a tag store copy of its own, so
the two streams never compete for a tag read. A token enters the read stage
when the stage is free or moves on in the same clock, and the stage reads the
set from the stream's copy. In the next clock the set moves into the slot
together with its way state: valid, tag match, fill outstanding, free, held by
a later tile and held by the tile after next, one bit each per way. The slot
resolves the lookup from these bits alone, so the comparisons of fill numbers,
tile numbers and item counts sit in the clock before the decision. A stream
therefore looks up one key per clock while its slot can go.

A way state taken a clock before it is used errs on the safe side. Fills only
return and the raster only moves forward, so an old state shows more ways as
busy, held or not yet consumed. The fills allocated in the clock of the state
are covered by testing fill numbers against the issued count plus two. A slot
that waits takes a new state from its own copy in every clock.

Both slots write both copies of the set they resolve. Every stage that holds
the set written in a clock takes the new set, so the two streams can hold the
same set at once and the stage behind a slot sees its write. The way state of
such a stage is not computed again from the new set but patched from the
writer's lookup: the written way is valid, not free, matches when the writer's
tag equals the stage's own, and after a miss it is busy and held as the
writer's tile. A read of a set that is written in the same clock takes the
written value in the next clock.

- On a hit on a present line the entry points at the line.
- On a hit on a pending line the entry waits for the same fill, whose number it
  carries.
- On a miss the victim is an empty way, else a free way from a rotating start.
  The line gets the tag, a new fill number and the pending bit, and the narrow
  read goes to the miss queues.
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

The stream of the current tile leads until its TokEnd has left the slot. After
that it carries the tile after next, and the stream of the next tile leads. The
two slots can write the same tag bank in a clock, and then the slot of the
stream that leads goes and the other waits a clock. This is the only point at
which one stream waits for the other. Up to two misses are allocated per clock,
the leading slot's first, so nothing else is shared. Within a tile the current
stream thus looks up a key in every clock in which it has one and its region
is below the cap, unless its own slot waits for a free way or for room in the
miss queues.

Pin limit
---------

A way is held by tile t when its last reader is t. The ways of a set held by the
next tile and the tile after next together are at most seven, and those held by
the tile after next at most six. A lookup of a later tile that would break
either bound, or that finds no free way, waits in its slot and takes a new way
state every clock. Only its own stream waits behind it, and that stream carries
no token of the current tile. A hit on a way that a later tile already holds
adds no pin, except that a way of the next tile read by the tile after next
counts against the second bound.

- The current tile can always allocate: at least one way is not held by a later
  tile, and it is free, pending (a fill returns) or held by an earlier entry of
  the current tile (the raster consumes it).
- The next tile is never shut out by the tile after next, which leaves it at
  least one way of every set.
- The bounds hold across a tile change. The new next tile is the old tile after
  next, with at most six ways, and the new tile after next holds none. A way
  state from before the change counts the ways of the new current tile as held
  by a later tile, which only makes a later lookup wait.

Assertions check both bounds on every tag write.

Misses and fills
----------------

A miss reads 32 bytes at rec2d_base(view) + 32 x index. The two slots allocate
fill numbers in lookup order, the leading slot first, and each miss goes to
one of two miss queues of 8 entries by the parity of its fill number. The
request side takes the queues in turn, so reads leave in fill order, one per
clock. Up to 128 narrow reads are in flight. Each return is written to the line
recorded for it, from byte lanes [addr[5] x 32 +: 32] of the beat.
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
for items (0 acts as 1, and above 510 as 510), and 512 for all tokens.
Region numbers are two bits wide, and value 3 never occurs, which an
assertion checks. The occupancy and end flag selects read region 2 for it,
which is the three-way mux they need anyway, so they are never x.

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
stream, is left as it is. The stream then discards tokens of tile s until a
token of another tile arrives. A lookup of tile s that resolves in the clock of
the term still writes its set and may allocate a fill, and its entry is lost
with the region. Later, a lookup of s in the read stage or the slot completes
without effect, as does any lookup of a tile behind the raster. Fills already
issued for tile s still return and install their lines. A term for any other
tile is ignored.

Job start, flush and idle
-------------------------

``job_start_i`` starts a sweep that clears every tag bank in 32 clocks, resets
the fill counters and the raster position, and empties every queue. The inputs
hold at most two tokens per stream during the sweep. Under ``job_flush_i`` the
inputs are accepted and discarded, the queues and miss queues are cleared, no read
is issued, and returns are still accepted. ``idle_o`` is high when no token,
lookup, queued entry or read is held.

Rates
-----

- Two lookups per clock, one per stream, unless both slots write one tag bank,
  and up to two miss allocations per clock. One read request per clock.
- Up to two record reads per clock, one per half on different banks, and one
  token per half and clock to the raster.
- Counted from the registers of the RTL (not measured), a token is written to
  its region four clocks after its handshake (input FIFO, tag read, way state
  and resolve, entry register). With the region empty and the record present it
  is offered to the raster about nine clocks after the handshake (RAM FIFO,
  prefetch, record read, output FIFO). An entry that waits for a fill is
  offered two clocks after its beat arrives.
- The tag sweep at job start holds the first lookup for 32 clocks.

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
     - 222
     - 9,178
     - 8,040
     - 771
   * - random
     - 60
     - 4,475
     - 13,019
     - 5,760
     - 0
   * - long
     - 8
     - 6,422
     - 14,912
     - 6,004
     - 1,590
   * - after flush
     - 20
     - 1,150
     - 5,047
     - 795
     - 417
   * - rate
     - 20
     - 910
     - 2,225
     - 55
     - 55
   * - overlap
     - 24
     - 1,220
     - 4,659
     - 193
     - 193
   * - short
     - 64
     - 2,252
     - 5,172
     - 2,285
     - 174
   * - term three
     - 40
     - 2,400
     - 7,518
     - 6,749
     - 373
   * - three pins
     - 30
     - 329
     - 15,169
     - 14,772
     - 730
   * - current set
     - 1
     - 120
     - 5,054
     - 1,388
     - 1,388
   * - paused raster
     - 1
     - 24
     - 708
     - 42
     - 42
   * - same sets
     - 12
     - 4,174
     - 5,646
     - 753
     - 430

The idle clocks of the one-set, random, long, flush, term-three and three-pins
phases come from memory latencies of 20 to 400 clocks on mostly missing keys,
and in the three-pins phase from 30 tiles that share the eight ways of one set.
In the rate phase (latency 20, no backpressure, 150 keys per tile with 110
shared with the previous tile, every second tile terminated after 60 keys) all
55 idle clocks fall at the start of the first tile, and none is lost at the 19
tile changes. The first tile waits longer than before (17 clocks). A token now
takes a clock more to reach its region, which explains only part of it, and
the rest was not traced. In the overlap phase no clock is lost after the first
tile (130 before this change).

Timing
------

Synthesis at the slow corner (``make synth-splat_fetch``, RAMs as macros) meets
2,080 ps with 5 ps to spare by the synthesis estimate of the layout (59,043
cells, 10,221 registers, area 45,003). Synthesis trades spare time for area, so
that figure says little about depth. The same run against a 1,980 ps clock (a
copy of ``syn/dgs_top.sdc`` with that period, not committed) meets it with 33 ps
to spare, so the unit has at least 133 ps of margin at 2,080 ps. The worst path
of that run starts at the read stage, takes the set from the tag RAM, computes
the way state and ends at the way state register of the slot. The decision of
the slot starts from registers and ends in the tag write, the miss queues and
the issue of the next token. The design before this change met 1,980 ps as
well, with 33 ps to spare, so its 2 ps at 2,080 ps were not a limit either.

The timing of the whole netlist at the fast corner, with ideal clocks, gives a
hold slack of -5.7 ps from the queue pointers to the address pins of the
512-entry queue RAMs, which layout repairs with hold buffers. Setup on the
netlist is not used, because the macro and reset nets are not buffered before
layout.

Three changes keep the lookup off the long paths. The way state is computed a
clock before the decision, and a write in that clock is patched into it rather
than recomputed. A region's count takes an issue a clock late and adds it back
for the cap test, which keeps the count adder off the lookup. The termination
input no longer stops a slot's tag write in its own clock. The lookup alone
(``synth-splat_lookup``) was not run again.

Measured scene
--------------

The targets on the measured scene are an accept rate of at least 0.90 and a job
of at most 1.2 x (pairs + projected) clocks, with gather bytes at most 16 x
pairs. The table gives seed 1 of the scene for each step of the lookup
redesign, from ``make perf-splat-idle``, which runs ``make
test-top-throughput`` with a probe and prints the same figures.

.. list-table::
   :header-rows: 1

   * - Design
     - Accept rate
     - Job clocks, budget
     - Gather bytes, 16 x pairs
   * - three regions, shared tag banks (before)
     - 0.8842
     - 194,488, 194,030
     - 1,751,808, 1,947,072
   * - a tag store copy per stream, the current stream leads, two misses per
       clock
     - 0.8740
     - 196,762, 194,731
     - 1,845,984, 1,956,416
   * - the same with a read stage and way states a clock old
     - 0.8655
     - 198,129, 194,714
     - 1,844,224, 1,956,192
   * - the same with a run-ahead of 254
     - 0.8632
     - 198,565, 194,774
     - 1,874,848, 1,956,992
   * - the other stream waits only when the leading slot goes
     - 0.8727
     - 196,927, 194,668
     - 1,844,224, 1,955,584
   * - eight ways of 256 sets, regions of 512 entries, run-ahead 320 (final)
     - 0.9305
     - 188,969, 195,512
     - 1,890,880, 1,966,832

The final design meets all three targets on seed 1, and on seeds 2 and 3 of the
same scene (``make test-top-throughput-seed2`` and
``make test-top-throughput-seed3``, outside the test run). The table above
was taken on splat fetch alone. With the blend array's pivot stages, which
came after it and make a terminated tile evaluate a few more pairs, the
figures are these:

.. list-table::
   :header-rows: 1

   * - Seed
     - Accept rate
     - Job clocks, budget
     - Gather bytes, 16 x pairs
   * - 1
     - 0.9332
     - 190,533, 197,688
     - 1,899,488, 1,995,840
   * - 2
     - 0.9331
     - 190,717, 197,762
     - 1,886,720, 1,996,832
   * - 3
     - 0.9344
     - 190,945, 198,224
     - 1,914,848, 2,002,992

On the 64-lane build (``make test-top-throughput-lanes64``, seed 1) the scene
takes 497,499 clocks (504,084 before this change) at an accept rate of 0.2506,
where a splat takes four clocks of the array, and RGBA8 is 100% within 1 LSB.
After the blend array's setup gained its pivot stages it took 499,515 clocks
at the same accept rate, with 1,895,232 gather bytes (RTL commit c0cb89a).
Gather bytes are 1,898,688 (1,769,216 before), which is above 16 x pairs
(1,760,544) on that build, because it evaluates fewer pairs. The gather target
is stated for the default build.

Where the clocks are lost
~~~~~~~~~~~~~~~~~~~~~~~~~

``make perf-splat-idle`` sorts every work clock without an accepted splat by
what the current output half shows, and every clock of the two lookup streams
by what holds them back. It also times every fill from its lookup and from its
request to its data.

.. list-table::
   :header-rows: 1

   * - Clocks (seed 1)
     - Before
     - Copies, current leads
     - Read stage
     - Other waits on go
     - Final
   * - blend: head entry waits for its fill
     - 15,162
     - 16,773
     - 18,024
     - 17,017
     - 8,674
   * - blend: nothing ready in the half
     - 768
     - 847
     - 976
     - 819
     - 501
   * - current stream: lookups
     - 100,293
     - 111,779
     - 112,809
     - 110,961
     - 94,441
   * - current stream: lost to the next stream
     - 14,683
     - 0
     - 0
     - 0
     - 0
   * - current stream: no free way
     - 8,165
     - 8,988
     - 9,285
     - 9,852
     - 72
   * - current stream: miss queue full
     - 954
     - 1,578
     - 1,555
     - 1,599
     - 4,769
   * - current stream: at the cap
     - 2,259
     - 3,806
     - 3,926
     - 3,910
     - 596
   * - next stream: held at the pin limit
     - not counted
     - 9,773
     - 11,103
     - 12,081
     - 62
   * - next stream: behind the current stream
     - not counted
     - not counted
     - 17,283
     - 10,486
     - 11,145

Giving the current stream its clocks back did not by itself raise the accept
rate. With the lookup rate no longer the limit, the waits were set by the fill
latency against the run-ahead. On the read-stage design a fill took 179 clocks
on average from lookup to data (176 from request to data), 92% of fills took
128 to 191 clocks, and 3,489 of 57,632 took more than 320 clocks. The cap of 192
entries left almost no margin over the bulk, and a tile lost its run-ahead for
good in every clock that its stream waited for a free way (9,852 clocks).
Raising the cap alone to 254 did not help, because the stream then waited for
free ways more often (10,901 clocks).

Eight ways of 256 sets for the same 2,048 records remove almost all waits for a
free way (72 clocks) and pin-limit holds (62 clocks), and 512-entry regions let
the run-ahead grow. We set the run-ahead of the measured scene to 320 entries,
the measured latency of the bulk (up to 191 clocks) plus about 130 clocks of
margin. The final design takes 186 clocks on average from lookup to data (181
from request), and 4,370 of 59,090 fills take more than 320 clocks, which leave
8,674 fill waits. The longer run-ahead fetches more records for items beyond a
termination, and gather bytes rise by 2.5% over the read-stage design (7.9%
over the design before), still 3.9% under the target. The design with eight
ways and the earlier regions was not measured.

The miss queues are now full in 4,769 clocks of the current stream, in bursts
in which the port takes the read requests more slowly than one per clock.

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
   * - paused raster
     - one tile of 24 Gaussians in one cache set, latency 5 to 20, the raster
       stops for 600 clocks after the first item. A way may be reused only once
       the raster has taken the item that last read it, so an item still queued
       must keep its record.
   * - same sets
     - 12 tiles of 480 keys, cut after 400 items, in which both streams send
       keys of the same sets in the same order, latency 150. The phase fails if
       the current tile's stream has a key below the cap and does not issue it
       while its own slot could move.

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

The coverage conditions of the short, term-three, three-pins and same-sets
phases read the region occupancy, the fill counters, the slots and the lookup
issue from the design. Expected records and tile order come from the
testbench's own model. The pin bounds, the one-hot region choice of each output
half, one push per region and clock, and the tile of every entry pushed and
offered are checked by assertions in the design. So are the properties of the
proofs below: no victim with an outstanding fill or an unconsumed reader, no
current-tile lookup held at the pin limit, and no set without a victim for the
current tile unless one of its ways will free itself. A bind module
(``dv/unit/splat/splat_queue_watch.sv``) watches one entry of every queue
region, drawn at random after each flush, and checks that it leaves once, with
its data, within 519 ready clocks.

Proofs
~~~~~~

Two proofs run with SymbiYosys, each from a harness in its own folder of
``dv/formal``. Both pass.

.. list-table::
   :header-rows: 1

   * - Proof
     - Size
     - Properties
     - Method, run time
   * - ``splat_queue``
     - one queue region of 4 entries with its 4-entry head, 2-bit entries
     - Two watched entries, marked by their data, leave once, in order and
       within 11 ready clocks, unless a flush (a termination or a job flush)
       drops them.
     - ``abc pdr``, unbounded, 469 s
   * - ``splat_victim``
     - one lookup at the full geometry (8 ways, 16-bit fill and tile numbers)
       with its way state a clock old and a write of the other slot in that
       clock
     - R3: a miss never takes a way whose fill is outstanding or whose last
       reader is still queued, by the live counters. R2: a current-tile lookup
       is never held at the pin limit, and a set without a victim for it holds
       a way that is busy, read by the current tile or free. Every write keeps
       both pin bounds.
     - k-induction (``smtbmc bitwuzla``), the harness holds no state, so the
       proof is unbounded, 182 s

The victim harness assumes what the rest of the unit keeps: tile numbers and
item counts do not wrap within a job, fills return in order and at most 146
are outstanding, a set holds a tag once, no line is read by a tile beyond the
window, and the set met both pin bounds in the window of the last clock and of
this one. A copy of the lookup whose victim may be any valid way fails the
proof. Exactly-once delivery through the whole unit, from a key to the raster,
is not proved. The testbench checks it by the record and order of every item.

Known weaknesses
----------------

- A line whose fill number lies 65,536 fills back can look pending until the
  fill of the same number returns. This delays its readers but never returns a
  wrong record.
- A lookup of a later tile held at the pin limit waits in its slot and holds
  back its own stream, which on the current stream is the tile after next.
- With seven ways of a set held by later tiles, the current tile has one way
  left there, and its stream waits while that way holds an entry that the
  raster has not yet taken.
- When both slots write one tag bank in a clock, the slot of the stream that
  does not lead waits. On the measured scene this costs the next tile's stream
  11,145 clocks (``make perf-splat-idle``).
- A way state is a clock old, so a way freed in the last clock is seen a clock
  later, and a written way counts as not free until the stage takes a new
  state.
- A lookup of a tile that is terminated in the clock it resolves still writes
  its set and may issue a fill that no entry reads.
- The tile after next is looked up only once its stream has passed the current
  tile, which on the measured scene happens for 287 of 510 tiles
  (``make perf-splat-idle``).
- After a tile change the half that the raster leaves offers the next tile's
  TokStart about three clocks later (counted from the registers, not
  measured), which a run of empty tiles may pay at each tile.
- 4,370 of 59,090 fills on the measured scene take more than 320 clocks from
  lookup to data, longer than the run-ahead covers. The probe does not tie the
  remaining 8,674 fill waits to single fills.
