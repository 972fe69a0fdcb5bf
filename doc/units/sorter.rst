Tile sorter
===========

The tile sorter (``dgs_sorter``) takes one band at a time from the binner,
visits the band's tiles in strip-serpentine order, reads each tile's entry of
the tile table and its list from the key-buffer half, sorts the list and
streams it to splat fetch. Tiles of even sequence tag go out on key stream 0
and odd ones on stream 1, so the current tile and the head of the next one
stream at the same time.

A list of up to S keys (S is ``SortEntries``) is sorted in the on-chip
scratch. A longer list is sorted in chunks of S keys, each chunk is merged
into one run in the spill area, and the runs are merged back from memory,
with spill passes first when there are more than 16 of them.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``dgs_sorter``
     - band hand-off, read requests and their in-order return, chunks of long
       lists and the spill-area check, scratch regions and bank arbitration,
       half release, idle
   * - ``dgs_sorter_seq``
     - tile sequencer, one tile per clock in strip-serpentine order
   * - ``dgs_sorter_load``
     - list beats to groups of four keys, pad keys, four-key network, four
       streaming merges, scratch writer
   * - ``dgs_sorter_merge4``
     - streaming two-way merge with a fixed run length, used for runs of 4 to 64
   * - ``dgs_sorter_merge_core``
     - two-way merge of four keys per clock with one compare per lane in its
       loop, shared by the load stages and the passes
   * - ``dgs_sorter_pass``
     - two-way merge passes between the banks for lists of more than 16 runs
   * - ``dgs_sorter_merger``
     - 16-way streaming merger of one tile or one memory job, 16 leaf buffers
       and 15 nodes, token framing and termination
   * - ``dgs_sorter_merge_node``
     - two-input merge node, one 64-bit compare and a two-entry FIFO
   * - ``dgs_sorter_spill``
     - long-list sequence (run write-back, spill passes, final merge), run
       reads and the leaf prefetch rings, termination of a long tile
   * - ``dgs_sorter_run_writer``
     - merged keys to beats, aligned write bursts, write responses
   * - ``dgs_sorter_pkg``
     - tile contexts and memory jobs passed between the stages

The scratch has two banks of S keys in ``dgs_ram_1rw``, four keys per 256-bit
word. Each bank is split into two halves, which gives four regions of S/2
keys. Region r sits in bank r[0] and half r[1].

Tile order
----------

The sequencer cuts the band into strips of H = ``job.strip_height`` tile rows
(the last strip may be shorter). The first strip is walked left to right and
each following strip reverses direction. Inside a strip the walk goes column by
column, the first column of every strip downwards from the strip's top row, and
each further column reverses. Consecutive tiles therefore share an edge inside
a strip. At a strip change they share an edge when the band has an odd number
of tile columns, or when H is 1. With an even number of columns the walk ends a
strip on its top row and starts the next strip on that strip's top row, H rows
lower. The table index of a tile is t = (ty - first_row) * TX + tx with
TX = ceil(W/16), and sequence tags count from zero at job start.

This is the scan-order reuse of the motion-estimation reference ("A
Hardware-Efficient Multi-Resolution Block Matching Algorithm and Its VLSI
Architecture for High Definition MPEG-Like Video Encoders", Section II-B, the
level C+ data reuse with its zigzag scan), applied to tiles and the record
cache. Our estimate of the reuse for the default H of 4 is below. It is an
estimate from the measured scene's statistics, not a measurement.

- A splat that touches two neighbouring columns of a strip is asked for again
  after at most 2H - 1 other tiles. The cache must hold the distinct splats of
  a window of two tile columns by H tile rows (32 by 16H pixels).
- The measured scene has d = 20,000 / 65,536 splat centres per pixel and view,
  and radii from 3 to 30 pixels (mean about 16.5). A splat meets the window
  when its centre lies within the window grown by its radius, which gives
  about d x (32 + 33) x (16H + 33) distinct splats.
- That is about 1,290 records for H = 2, 1,920 for H = 4 and 3,190 for H = 8.
  H = 4 is the tallest strip whose window fits the 2,048-record cache. Row-major
  order on a 16-column band would need about 5,700.
- Splats that cross a strip boundary are read again in the next strip, about
  2 x 16.5 / (16H) of them, or half for H = 4. A taller strip lowers that share
  but its window no longer fits.

Reads
-----

Every tile costs one table read of one beat (the beat holding the tile's 8-byte
entry), whatever the list length. The list is then read in bursts of 1, 2, 4, 8
or 16 beats, each aligned to its own size. Table reads run up to four tiles
ahead of the list reads, and at most 32 read requests are outstanding. A small
FIFO records the kind of every request (table, list or run, and the leaf of a
run read) so that returning beats go to the table decoder, the loader or a
leaf prefetch ring in request order. Table reads and run reads share the
request register ahead of list reads. A table beat with the error flag is
taken as an empty list. A list beat with the error flag becomes zero keys. In
both cases the job ends with status MEM.

Load
----

The loader takes a tile when it can place it in the scratch.

.. list-table::
   :header-rows: 1

   * - List length L
     - Regions taken
     - Merge passes
   * - 0
     - none
     - none
   * - 1 to min(S/2, 1,024)
     - one region, the lowest free one
     - none
   * - S/2 + 1 to 1,024 (S = 1,024 only)
     - both halves of one bank
     - none
   * - 1,025 to S/2 (S = 4,096 only)
     - the same half of both banks
     - one
   * - above S/2 and above 1,024
     - all four regions
     - one or two
   * - above S
     - loaded as chunks of S keys, each placed by the rows above
     - per chunk

Each beat gives two groups of four keys. Keys at or past L, and whole groups up
to the next multiple of 64 keys, are filled with the pad key (all ones). The
pad key sorts after every real key, because a valid depth is a positive finite
binary32 and its bits are never all ones. A list with passes is padded further
so that every pass merges whole pairs of runs. Groups pass a four-key sorting
network of three registered compare levels and four streaming merges with run
lengths of 4, 8, 16 and 32 keys, so the writer stores sorted runs of 64 at one
word per clock. Tiles flow through the stages back to back because every tile
is a whole number of runs.

Each merge keeps the two runs in four lane buffers per side, key k of a run in
lane k mod 4. Every clock lane i compares the head of lane i of the first run
with the head of lane 3 - i of the second and takes the smaller. Both runs
together always have a multiple of four keys taken, so the two heads of a lane
are keys of opposite rank among the next four of each run, and the four
compares are the half-cleaner of a bitonic merge. The four minima are the four
smallest keys left, in a rotated bitonic order, and a two-level network after
the output register sorts them. The loop is one compare and a pop, and a lane
whose run is used up always gives way to its partner.

Lists of more than 16 runs (more than 1,024 keys) take merge passes after the
load. The pass engine reads two runs of the source bank into two small buffers,
merges them at four keys per clock and writes the destination bank. One pass
is enough up to 32 runs and two up to 64. Tiles leave the loader in order, so
the tile after a list with passes is written only once the passes are done.

Stream
------

Sorted tiles wait in one FIFO per sequence parity, and merger p takes the tiles
of parity p. A merger has 16 leaf buffers, one per run, each holding two
256-bit words, and a tree of 15 merge nodes. Every node loop is one 64-bit
compare, a pop of one input and a push into its own two-entry FIFO. Leaves
past the job's run count and leaves whose run is used up deliver the pad key,
so no node needs run-end logic, and the merger sends exactly L items. A tile
is framed TokStart, L items and TokEnd, and empty tiles get both tokens.

The nodes start once every leaf is full (two words, or its whole run). All
leaves ask for words at the start, and without the wait a run that is drained
first (a list stored in sorted order) runs dry while the other leaves take
their second words.

Per bank and clock there is one access. Merger reads come first (the two
mergers alternate when both ask the same bank), then pass reads, then writes
from the loader or the pass engine. A streaming merger needs one scratch word
per four keys, a quarter of a bank, after it has filled its leaves at one word
per clock.

Leaf refill is round robin, which replaces the fixed priority of the earlier
design. The search starts at the leaf after the one served last, so a leaf
that needs a word is served within 16 of its merger's grants. Merger reads
come first at a bank and the two mergers alternate on a conflict, so a merger
is granted at least every other clock and a waiting leaf is served within 32
clocks. This bounds the wait, it does not promise a key in every clock. At one
key per clock the leaves free one word every four clocks in all, so in the
steady state few leaves wait at once, and the streams in the tests show no
empty clock.

Long lists
----------

Run write-back
~~~~~~~~~~~~~~

A table entry with L > S is checked against the spill area one clock after it
reaches the head of the entry FIFO (R = ceil(L/S) runs, A = 8S x R bytes, 2A
for R > 16). When SPILL_SIZE is smaller, or L is above the 524,288 keys that
one tile can hold, ``err_spill_o`` pulses for one clock and the sorter issues
no further list read until the flush. Otherwise the list start waits until no
earlier long tile uses the spill area, and the list is then read in R chunks
of S keys (the last one shorter). Each chunk enters the load queue as a tile
with the chunk flag and is placed, loaded and passed like any other tile.

The merger of the tile's parity takes each sorted chunk and sends its keys to
the run writer instead of the key stream, with no framing tokens. The writer
packs eight keys into a beat (pad keys after the last key of a run), stores
the beat in a 32-beat ring and plans each burst when its first beat is
stored: the largest burst of 1 to 16 beats that is aligned to its own size and
stays inside the run. A write request is raised only with its whole burst in
the ring, and W beats are read out only for granted bursts. Run c is written
at SPILL_BASE + c x 8S. A merger takes a chunk only with its output FIFO empty,
so that a kill can drop that FIFO whole.

Leaf prefetch
~~~~~~~~~~~~~

A memory job is a merge of up to 16 runs with a key count, the length of every
run but the last and the length of the last. The spill unit walks the 16
leaves in 16 clocks to set each leaf's run address and beat count, then issues
run reads and offers the job to the merger of the tile's parity. In a memory
job the merger takes leaf words from the prefetch rings instead of the
scratch, with the same leaf buffers, tree, framing and termination.

Each leaf has a prefetch ring of 32 beats (256 keys). The 16 rings sit in two
``dgs_ram_1r1w`` of 512 words x 256 bits (131,072 bits each), one for the low
and one for the high half of every beat, addressed by leaf and beat. A run read
is issued for a leaf when its ring has 4 free slots, or room for the rest of
its run. It is the largest burst of up to 8 beats that is aligned, fits the run
and fits the free slots, and it reserves its slots at issue. Leaves are served
round robin. A slot is freed when the merger has read both words of its beat.

A run drained alone consumes one beat every 8 clocks. When its refill is
issued, at least 28 beats (224 keys) are in the ring or in flight, which
covers the 150-cycle memory latency, the port's pipeline and the return of an
8-beat burst. The job is offered to the merger only when every ring is full
or holds its whole run and no run beat is in flight, so the first keys do not
depend on refills either.

Spill passes
~~~~~~~~~~~~

With R > 16 a pass merges groups of 16 consecutive runs of one half of the
spill area into one run each in the other half. The runs of pass k hold
16^k x S keys in slots of 16^k x 8S bytes, the group merges are memory jobs
whose keys go to the run writer, and each output run is padded to a whole beat
like a chunk. The passes alternate between the halves until at most 16 runs
remain, and the final job, framed like a tile, streams those to splat fetch.
Every pass reads and writes L keys at one key per clock.

.. list-table::
   :header-rows: 1

   * - L
     - S = 1,024
     - S = 2,048
     - S = 4,096
   * - S + 1 to 16S
     - no pass
     - no pass
     - no pass
   * - 16S + 1 to 256S
     - one pass
     - one pass
     - one pass
   * - 524,288
     - two passes (512, 32, 2 runs)
     - one pass (256, 16 runs)
     - one pass (128, 8 runs)

Read ordering
~~~~~~~~~~~~~

Read data returns in request order on one path, so a beat that cannot be
taken holds back every beat behind it. We went through each kind of beat:

- Table beats. A table read is issued only when the table-wait and entry
  FIFOs together have room for it, so its beat is always taken.
- Run beats. A run read reserves its ring slots when it is issued, so its
  beats are always taken.
- List beats. They wait when the loader cannot place the next tile. While a
  long tile has run reads to issue (from its list start until the final job
  has issued its last run read, or until the tile is dropped), no list read of
  a later tile is issued. The long tile's own chunk reads all come before its
  first run read, because a run is read only after every chunk is written. A
  chunk's beats can wait for the scratch while the previous chunk is merged
  out, and only table beats queue behind them. That merge depends on the
  scratch and the write side only, so it finishes and frees the scratch.
- Write responses. The writer counts its granted bursts and the responses. A
  phase (the first spill pass or the final merge after the write-back, or the
  next pass or the final merge after a pass) issues its first run read only
  once the writer is idle, with every burst sent and every response back.
  Within a pass, the reads and the writes use different halves.
- The port's read share. The port takes a read only when the sorter's share
  of its reorder buffer (128 beats) has room for all its beats, and a read
  that does not fit holds the request register, so no other read is issued
  meanwhile. The share still drains. From the first run read of a phase to
  the last run read of the final merge only table and run beats are
  outstanding, and both are always taken. The list reads of later tiles
  follow the last run read, so their beats return behind every run beat. A
  small share fills the rings more slowly, which delays the first key of a
  merge but cannot stop it.

A second long tile waits for the spill area to be free before its list is
read, which is earlier than needed, since only its runs must wait. The tile after a long one is read as soon
as the long tile's last run read is issued, at most 16 x 256 keys before its
end.

Termination, flush and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A term for the long tile in a spill pass, between two jobs or in the final
merge kills it one clock later (the match is registered to keep the term port
off the drop count). Its run reads stop, the beats in flight are counted and
dropped as they return (the next long tile can start only once that count is
zero), the merger clears its leaves and tree, a merger running a spill-pass
job also drops its output FIFO, and the writer drops the burst it is filling.
Bursts already granted still send their W beats, and the next long tile also
waits for their responses. The tile counts as dropped for the half release,
and later tiles read their lists at once. A long tile holds scratch regions
only while a chunk is in the scratch, and each chunk frees its regions when
its merge ends. A term while the runs are still being written is ignored,
because the tile has not sent TokStart yet.

A flush (ABORT, or a memory error seen by the control unit) clears the
long-list sequence and the rings in the same way. Read beats of every kind are
discarded until the kind FIFO is empty, and granted write bursts are completed,
so ``idle_o`` rises only with no read, write or response outstanding.

A run beat with the error flag, or a write response with the error flag, sets
a fault that stops all run reads and drops every later run beat. The merger
then waits for data that does not come, and the control unit's flush ends the
job. The fault clears at the next job start.

The second merger
~~~~~~~~~~~~~~~~~

While tile t writes its runs, runs spill passes or streams from memory on
merger p, merger 1 - p finishes tile t - 1 if that is still streaming and then
waits, because the list of tile t + 1 is read only once t has issued its last
run read. Tile t + 1 then loads into the free scratch and streams on merger
1 - p while t sends its last keys. In case S2 at S = 4,096 the 400-key tile
sends TokStart 51 clocks before the 5,000-key tile ends.

Termination and release
-----------------------

A term for the tile that a merger is streaming stops the merger at once. The
tree and leaves are cleared, the tile's regions are freed in the next clock,
and tokens already in the two-entry output FIFO still go out, because the
receivers discard them. A term for any other tile is ignored, except for a
long tile as described above.

A half is released when the sequencer has issued the band's last tile and every
tile of the band has had its TokEnd accepted downstream or has been dropped.
Every list read of the band precedes its tiles' streams, so none is
outstanding at that point. Run reads use the spill area, not the half.

Second-review cases
-------------------

Case 2 (list read-ahead deadlocks a tile that streams from memory runs) is
settled by the read ordering above. Table read-ahead continues while a long
tile streams. The test phase "case S2" runs a long tile with a short one
behind it.

Case 3 (two slots leave too little time to fetch the next tile's records) is
settled by the four regions. A list of up to min(S/2, 1,024) keys takes one
region, so tiles t + 2 and t + 3 load while t and t + 1 stream, and t + 2 is
sorted when t ends. The test below has tiles of 414 keys that terminate after
177 and shows no clock in which the raster finds no key of its tile.

Job start and idle
------------------

``job_start_i`` and ``job_flush_i`` clear the sequencer, the queues, the
loader, the mergers, the long-list sequence and the region and release state.
Under a flush the sorter takes and drops any band offered, issues no new read,
drops the key streams' valid, and accepts and discards read beats until its
outstanding count is zero. ``idle_o`` is high when no band, tile, read, write,
write response or token is held.

Rates
-----

The figures below come from ``make test-sorter`` (S = 4,096 build, seed 1,
memory latency 20 clocks, no backpressure, one tile per job). "Band to start"
runs from the band hand-off to TokStart and includes the table read, the list
read and the merger's fill. "Start to end" runs from TokStart to TokEnd.

.. list-table::
   :header-rows: 1

   * - Keys
     - Band to start (clocks)
     - Start to end (clocks)
   * - 1
     - 95
     - 9
   * - 63
     - 95
     - 71
   * - 64
     - 95
     - 72
   * - 65
     - 111
     - 75
   * - 128
     - 111
     - 138
   * - 256
     - 143
     - 270
   * - 414
     - 191
     - 434
   * - 512
     - 207
     - 534
   * - 1,024
     - 335
     - 1,062
   * - 1,025 (one pass)
     - 670
     - 1,049
   * - 2,048 (one pass)
     - 1,126
     - 2,086
   * - 4,096 (two passes)
     - 3,217
     - 4,134

- Load: four keys per clock, L/4 clocks per list plus padding, about 95 clocks
  of fixed latency at a memory latency of 20.
- Stream: one key per clock per stream without backpressure. The test checks
  that no clock between the first and the last item of a tile is empty.
  TokStart leaves as soon as the merger takes the tile, and the first item
  follows once the leaves and the tree have filled (8 clocks for one run,
  about 38 for 16 runs).
- Passes: L/4 clocks per pass.
- Termination-heavy case: 64 tiles of 414 keys terminated after 177 keys, at a
  memory latency of 150 and with the next tile held at a run-ahead of 192, take
  11,804 clocks (64 x 177 = 11,328 plus the first tile's fill), and the raster
  model finds a key of its tile in every clock after the first.

Long lists stream at one key per clock once their runs are in memory.
``make perf-sorter-long`` (S = 4,096, seed 1, memory latency 150, no
backpressure) measures a list of 20,000 keys (5 runs):

.. list-table::
   :header-rows: 1

   * - Key order in the list
     - Band to start (clocks)
     - Start to first key
     - First key to end
     - Keys per clock
   * - random
     - 36,673
     - 16
     - 20,000
     - 1.000
   * - stored sorted
     - 36,831
     - 16
     - 20,000
     - 1.000

"Band to start" holds the write-back of the five runs at one key per clock,
the write-response fence and the filling of the rings. The same test in
``make test-sorter`` has no empty clock inside the streams of case S2 (latency
150) or of a sorted list of 16S keys (latency 20 to 60), on all three builds.

The write-back takes about 1.3 to 1.75 clocks per key, because a chunk of S
keys takes all four regions and the next chunk loads only after it has been
merged out. Every spill pass and the final merge take one clock per key.
``make test-sorter-huge`` runs one tile of 524,288 keys on each build (memory
latency 20 to 60, no backpressure):

.. list-table::
   :header-rows: 1

   * - Build
     - Band to start (clocks)
     - Start to first key
     - First key to end
   * - S = 1,024 (two passes)
     - 1,614,911
     - 10
     - 524,288
   * - S = 2,048 (one pass)
     - 1,345,730
     - 38
     - 524,288
   * - S = 4,096 (one pass)
     - 1,466,034
     - 22
     - 524,288

The target took 1 minute 51 seconds for the three builds and is not part of
``make test``.

At the top level, ``make test-top-one-tile-all`` renders one 1440 x 1440 view
in which one tile holds all 524,288 Gaussians, on the 1,024-entry build with
the testbench's default memory model. On RTL commit c0cb89a the job took
5,094,026 clocks, of which pass one took 1,304,515, and its list of 512 runs
took two spill passes. The image matches the model within the top-level
tolerances. The run took 41 minutes of wall time on a loaded machine and is
not part of ``make test``. An earlier run, before the splat fetch lookup and
blend array setup changes, took 5,088,787 clocks and wrote 8,388,608 bytes of
runs to the spill area.

Synthesis at the slow corner (``make -f syn/syn.mk synth-sorter``, RAMs
mapped to the platform's macros by the wrappers) gives the figures below for
the S = 4,096 build. The estimate is the synthesis estimate of the layout, and
the slacks are from the timing of the netlist that follows it, which has no
repair buffers.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells, registers, area
     - 204,340 cells, 50,413 registers, area 61,262
   * - estimate at 2,080 ps
     - met, 59 ps to spare
   * - setup slack of the netlist, slow corner
     - -1,691 ps, on the read address of the prefetch rings
   * - hold slack of the netlist, fast corner
     - -17.6 ps, from the run writer's beat register into its ring macro

The netlist's setup path runs from a merger's leaf pick through the ring
pointer of the picked leaf to the ring address, which drives the address pins
of 32 register-file macros. In the netlist that net has no buffers, and two of
its cells take over 1 ns each. The estimate, which buffers such nets, meets
the clock. A register ahead of the ring address (a two-clock leaf read in
memory jobs) would take this path off the macro pins, and was not built. The
hold miss is on a flop-to-macro path that hold repair in the layout fixes. The
targets ``synth-sorter_node`` and ``synth-sorter_merger`` were not run again.

Testing
-------

The testbench ``dv/unit/sorter/tb_sorter.sv`` plays the binner, the memory
port and splat fetch. Its memory model accepts read requests with random
backpressure, returns each request's beats in order after a random latency,
with random gaps, and checks that every request is a 1, 2, 4, 8 or 16-beat
burst aligned to its size. Its write side accepts requests and W beats with
random backpressure, checks the same burst rules, full strobes and the last
flag, refuses any write outside [SPILL_BASE, SPILL_BASE + SPILL_SIZE), and
returns responses in order after a random latency. It flags a run read of a
line whose write response has not returned, and a run read of a line never
written in the job. In the read-share phases the model takes a read only when
the beats requested and not yet taken, the new ones included, stay within 128,
as the port's share for the sorter does. A beat counts there until the sorter
takes it, which is slightly stricter than the port. SPILL_BASE is one beat
past a 1 KB boundary, so runs start with short bursts. The binner side writes
a tile table and unsorted lists into a half, hands the band over only after
the half was released, and checks every release: all tiles of the band must
have ended or been terminated, no read to the half may be outstanding, and no
read may reach a half after its release. The expected order of every list
comes from sorting the generated keys in the testbench, and the testbench
models the walk to get the expected tile order.

.. list-table::
   :header-rows: 1

   * - Phase
     - What is checked
   * - after reset
     - idle, and no read, write, key token, release or SPILL in the three
       clocks between reset and the first job start
   * - cycles per list
     - lengths 1 to S, table above, no empty clock inside a stream
   * - rate
     - back-to-back tiles with lengths from 0 to 200 and from 0, 1, 63, 64, 65,
       300 and 414, no empty clock inside any stream
   * - terminating tiles
     - 414-key lists cut at 177 with the raster model pacing both streams
   * - random
     - six jobs, random widths, heights, strip heights and band splits,
       lengths drawn from 0 to 200 and from 0, 1, 63, 64, 65, 1,024, S/2, S,
       S + 1 and 2S + 5, random keys, equal depths, all-equal keys and few
       distinct depths, random backpressure everywhere, terminations at random
       points
   * - pass beside stream
     - tiles of S/4 and S/2 keys in turn, so that at S = 4,096 a merge pass
       reads the bank that a merger streams from
   * - long lists
     - S + 1, 2S, 16S and 16S + 1 keys (one pass) under random latency and
       backpressure on both ports
   * - two spill passes
     - 256 x 1,024 + 1 keys, S = 1,024 build only
   * - case S2
     - 5,000 x S/4,096 keys then 400 x S/4,096, latency 150, no empty clock
   * - sorted long list
     - 16S keys stored in sorted order, no empty clock
   * - read share
     - a read share of 128 beats with lists of 300, 16S + 1, 65, 2S + 5, S/2,
       0 and 414 keys under random latency and backpressure, then 16S + 1 keys
       stored sorted and 300 keys at latency 150, no empty clock in the long
       stream
   * - term in merge
     - lists of 2S + 5, 3S + 1, 300, 17S and 100 keys, every tile terminated
       at a random point, under backpressure
   * - term in pass
     - 16S + 1 keys terminated at a random point after the first write of the
       spill pass, then 300 keys, the long tile must never start
   * - flush in merge, flush in pass
     - a flush at a random item of a streaming merge and at a random clock of
       a spill pass, then a clean job
   * - run read error, run write error
     - an error on a random run beat or on a random write response, the flush
       a few clocks later, then a clean job
   * - spill size
     - a spill area one beat too small for 2S keys and one of A bytes for
       16S + 1 keys raise SPILL with no write at all, then a clean job. An
       area of exactly 2A for 16S + 1 keys completes.
   * - flush
     - a flush in the middle of a job, a band taken under the flush, idle with
       nothing outstanding, then a clean job

In every phase the checker takes each stream token by token: tiles appear on
the stream of their parity in increasing sequence (skipping only a long tile
that was terminated before it started), with the right coordinates, view and
last flag, and every item equals the next key of the sorted list, so order and
exactly-once delivery are both checked. A tile that was not terminated must
end after exactly L items. A job ends only when all bands were released and
the unit is idle with no read or write outstanding, under a cycle watchdog.
The clean jobs after errors and flushes hold lists of 300, S + 3, 0 and 65
keys.

.. list-table::
   :header-rows: 1

   * - Run (``make test-sorter``, seed 1)
     - Tiles ended
     - Terminated
     - Keys checked
     - Errors
   * - SortEntries 1,024
     - 202
     - 97
     - 439,904
     - 0
   * - SortEntries 2,048
     - 198
     - 102
     - 340,476
     - 0
   * - SortEntries 4,096
     - 198
     - 103
     - 610,393
     - 0

``make test-sorter`` takes about a minute for the three builds on a machine
shared with other jobs.

The deliberate fault in ``dgs_sorter_pass.sv`` that lets a pass push a word
after losing its bank to a stream read (``read_valid_o || read_grant_i`` for
``read_valid_o && read_grant_i`` in the update of ``read_pending_q``) makes
``make test-sorter`` fail on the S = 4,096 build, in the pass-beside-stream
phase. The assertion ``push_after_grant`` of the pass engine fires at the
first lost grant, and the phase then runs into its cycle watchdog. The
S = 1,024 and 2,048 builds pass with the fault, because there a list with a
pass takes all four regions and no merger reads the scratch while it runs.

A reset value of 1 for the spill unit's descriptor flag (``desc_valid_q``)
fails the after-reset phase, because the writer then opens a run and
``idle_o`` stays low until the first job start. A reset value of 1 for the run
writer's fault flag (``fault_q``) cannot be told apart from 0 by any test that
keeps to the interface. The flag and the spill unit's copy of it only gate run
reads and run beats, and no band arrives before the first job start, so until
then they reach no output. Every job begins with ``job_start_i``, which clears
both, and from that clock on the two designs hold the same state.

Known weaknesses
----------------

- The netlist timing of ``dgs_sorter`` misses by 1,691 ps on the ring read
  address, a net to 32 macro pins without buffers, although the estimate meets
  2,080 ps with 59 ps (see above).
- A chunk of S keys takes all four regions, so the load of the next chunk
  waits until the previous chunk has been merged out, and the write-back runs
  at about 1.3 to 1.75 clocks per key.
- Run write-back and spill passes go through one merger at one key per clock
  or slower, so a list of 524,288 keys waits 1.3 to 1.6 million clocks for its
  first key, while the other stream idles once its earlier tile has ended.
- A second long tile waits for the spill area before its list is read, and
  the tiles behind a long tile are read only after its last run read.
- A term for a long tile while its runs are being written is ignored.
- The memory port's read share for the sorter is 128 beats, and the 16 rings
  can ask for 512 beats at the start of a merge. The port then holds the
  sorter's requests back, which lengthens the fill before the first key. The
  read-share phase of the testbench completes on all three builds, but the
  fill time was not measured at the top level.
- At the top level a tile of more than 8,192 keys stops streaming soon after
  its 8,192nd item (``make test-top-exact-lists-pass``, tile (2, 1) of 16,385
  keys, stops after 8,333). Splat fetch counts the items of a tile in 13 bits,
  and after the count wraps the ways last read by items just below 8,192 seem
  never consumed, so the record cache finds no free way. With the count
  widened to 20 bits in a copy of the tree the test passes.
- The run writer's ring (32 x 513 bits) and the prefetch rings are behind
  ``dgs_ram_1r1w``. The leaf state (16 run addresses, counts and pointers) is
  in flops, about 1,200 bits.
- With an even number of tile columns and H above 1, consecutive tiles at a
  strip change do not share an edge (see the tile order).
- The testbench also builds and passes in Verilator 5 with ``--binary --assert
  --timing`` for the S = 1,024 build (405,741 keys checked, no error). The
  other two builds were not run there, and no make target runs it.
- ``make formal`` proves the sort order of the merge node, the merge core and
  the merger on memory jobs, and exactly-once delivery through the merge node,
  the merger and the run writer, at small sizes and partly bounded (see the
  verification plan). The loader, the pass engine, the spill unit and
  terminations of scratch tiles are not covered by a proof.
