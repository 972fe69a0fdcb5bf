Splat fetch
===========

Splat fetch (``dgs_splat_fetch``) turns the two key streams of the sorter into
the two halves of the ping-pong splat queue. Every key is looked up in a record
cache of 2,048 records. A miss reads the 32-byte record of the Gaussian with a
narrow read, and queued entries leave in key order, each only once its record
is present. Half p holds the tiles whose sequence tag has parity p, and the
raster takes the current tile from one half while the other fills with the head
of the next tile. This is the ping-pong buffer of the motion-estimation
reference ("A Hardware-Efficient Multi-Resolution Block Matching Algorithm and
Its VLSI Architecture for High Definition MPEG-Like Video Encoders", Section
V-C, where a ping-pong local search window buffer hands data from one search
stage to the next), with one half per tile.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``dgs_splat_fetch``
     - stream inputs, lookup slots, tag banks, misses and fills, record store,
       queue halves, raster position, termination, sweep, idle
   * - ``dgs_splat_lookup``
     - tag compare, pending and pin state of the four ways, victim choice and
       the updated set of one lookup
   * - ``dgs_splat_queue``
     - one queue half, a 256-entry RAM FIFO with a prefetched head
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
   * - Queue halves
     - 2 x 256 entries x 62 bits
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
goes first. While the current half is within 64 entries of the run-ahead cap
and the next tile's half is below it, the next tile's stream goes first
instead, so that the next tile starts with a deep run-ahead. This choice is
registered, and being a clock old only changes which stream waits.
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
  read by the next tile keeps that later position.

A way is free when its fill is not outstanding and the raster has consumed its
last reader, that is the reader's tile is older than the raster's tile, or is
the raster's tile at an index below the count of entries the raster has taken.
A line is therefore never evicted while its fill is outstanding or while a
queued entry still needs it. Fills return in issue order, so fill f is
outstanding exactly when (f - returned) < (issued - returned) in 16-bit
arithmetic. No clear is needed when a fill returns, and every write of a set
refreshes its pending bits.

The next tile may pin at most three of the four ways of a set. A lookup of the
next tile that would pin the fourth way, or that finds no free way, leaves its
slot for a held register and retries from there, so the current tile's stream
is never blocked behind it. The current tile can then always allocate: at least
one way is not held by the next tile, and it is free, pending (a fill returns)
or held by an earlier entry of the current tile (the raster consumes it). With
a limit of two ways the next tile stalled at its first set with three entries,
often about 100 entries into its run-ahead, because neighbouring tiles share
most of their lines.

At most one miss is allocated per clock. If both slots miss, or both write the
same tag bank, the slot of the stream that goes first wins and the other waits a
clock.

Misses and fills
----------------

A miss reads 32 bytes at rec2d_base(view) + 32 x index. Up to 8 misses wait for
the port and up to 128 narrow reads are in flight. Each return is written to
the line recorded for it, from byte lanes [addr[5] x 32 +: 32] of the beat.
``perf_gather_o`` pulses once per read handed to the port. A beat with the
error flag is counted but not written, and the job then ends with status MEM.

Queue halves
------------

An entry holds the token kind, the tile, the line and the fill number that it
waits for. Entries are registered once and then written to the half's RAM
FIFO. The head of each half is prefetched into four registers. An item leaves
the head only when its fill has returned, and its record read fills a
four-entry output FIFO, which drives ``splat_valid_o`` and ``splat_tok_o``. The
current tile's half reads first, and the other half reads in the same clock
when its record sits in the other bank. The current half reads at one item per
clock, so without the second bank the next tile's first item would be read
only after the switch, and the raster would lose a clock at every tile change.

A stream's token of tile s is looked up only while s is the raster's tile or
the next one, so a half never holds two tiles. The entries of a half that are
not yet taken by the raster may not exceed ``job.run_ahead`` for items (0 acts
as 1, and above 254 as 254), and 256 for all tokens.

The raster's position is kept here as its tile and the count of items it has
taken. It moves to the next tile when the raster takes a TokEnd from the current
half or terminates the tile, and the raster switches halves on the next clock.

Termination
-----------

On term(s) for the raster's tile s the half s & 1 is cleared at once: its RAM
FIFO, prefetch, output FIFO and registered entry, and its occupancy. A held
lookup of tile s is dropped, a slot that holds one completes without effect,
and the stream then discards tokens of tile s until a token of another tile
arrives. Fills already issued for tile s still return and install their lines.
A term for any other tile is ignored.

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
  its half three clocks after its handshake (input FIFO, tag read and resolve,
  entry register). With the half empty and the record present it is offered to
  the raster about eight clocks after the handshake (RAM FIFO, prefetch, record
  read, output FIFO).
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
     - 206
     - 15,222
     - 13,413
     - 1,478
   * - random
     - 60
     - 5,010
     - 17,195
     - 8,240
     - 0
   * - long
     - 8
     - 6,336
     - 15,375
     - 6,472
     - 1,328
   * - after flush
     - 20
     - 1,150
     - 6,181
     - 1,825
     - 390
   * - rate
     - 20
     - 910
     - 2,219
     - 18
     - 18
   * - overlap
     - 24
     - 1,233
     - 4,994
     - 489
     - 178

The idle clocks of the first four phases come from memory latencies of 20 to
400 clocks on mostly missing keys. In the rate phase (latency 20, no
backpressure, 150 keys per tile with 110 shared with the previous tile, every
second tile terminated after 60 keys) all 18 idle clocks fall at the start of
the first tile, and none is lost at the 19 tile changes. In the overlap phase
311 clocks are lost after the first tile for 4,140 items taken. The same phase
on the design with two tag banks, two ways for the next tile and the current
stream always first lost 1,738.

Synthesis at the slow corner (``make -f syn/syn.mk synth-splat_fetch``, RAMs as
black boxes) meets 2,080 ps with no time to spare by the synthesis estimate of
the layout (6,655 registers, area 4,516), and the timing of the whole netlist
that follows gives a setup slack of 51 ps and a hold slack of 10 ps. The eight
tag banks widen the multiplexer from the tag RAMs into the lookup, which took
20 ps of margin and 10% of area compared with two banks. Entries are registered
before the queue RAM, because the path from the tag RAM through the lookup into the queue RAM
missed by 51 ps without that register. The lookup alone
(``synth-splat_lookup``, ports unregistered) misses by 26 ps port to port, and
inside the unit it sits between registers.

Measured scene
--------------

On the measured scene (``make test-top-throughput``, seed 1) the blend array
takes 121,604 splats in 135,654 work clocks, an accept rate of 0.896 against
the target of at least 0.90, and the job takes 201,515 clocks against
1.2 x (pairs + projected) = 193,924. With two tag banks, two ways for the next
tile and the current stream always first, the same run gave 0.751 and 229,414
clocks. The next tile's stream then stopped at its first set with a third
entry and lost about half of its lookups to bank clashes with the current
stream, so a tile started with about 110 entries looked up instead of 192, and
its later entries waited for their fills.

Most of the clocks still lost find the head entry of the current tile waiting
for its fill. Under the load of the back end a fill takes about 172 clocks from
request to data, close to the run-ahead cap of 192 entries, and the current
stream falls below the cap when it waits for a free way, a tag bank or the one
miss per clock.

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
     - 8 tiles of about 1,000 keys, more than a half holds, some terminated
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

.. list-table::
   :header-rows: 1

   * - Run (``make test-splat``, seed 1)
     - Records checked
     - Reads in flight at most
     - Errors
   * - all phases
     - 25,154
     - 128
     - 0

The testbench also builds and passes in Verilator 5 with ``--binary --assert
--timing``.

Known weaknesses
----------------

- A line whose fill number lies 65,536 fills back can look pending until the
  fill of the same number returns. This delays its readers but never returns a
  wrong record.
- A bounced lookup of the next tile retries every clock. While a retry holds a
  set, a lookup of the same set by the current stream waits a clock.
- With three ways of a set held by the next tile, the current tile has one way
  left there, and its stream waits while that way holds an entry that the
  raster has not yet taken.
- When both streams ask the same tag bank, or both slots miss, one of them
  waits a clock.
- The accept rate on the measured scene is below its target (see below).
