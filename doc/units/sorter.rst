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
     - list beats to groups of four keys, pad keys, four-key network, six
       streaming merges, scratch writer with a write queue per bank
   * - ``dgs_sorter_merge4``
     - streaming two-way merge of one load stage, used for runs of 4 to 128
   * - ``dgs_sorter_merge_core``
     - two-way merge of four keys per clock with one compare per lane in its
       loop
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
word, and holds four regions of S/2 keys. The regions are interlaced by word:
word w of a region sits in bank w[0] at bank address {region, w >> 1}. Every
tile therefore spreads over both banks, and the loader's writes alternate
between them. The function ``scratch_loc`` of ``dgs_sorter_pkg`` gives this
mapping to the loader and to both mergers.

The pass engine of the earlier design (``dgs_sorter_pass``), its ports, its
read path and its bank priority were removed, because no list takes merge
passes in the scratch any more.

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

The loader writes sorted runs of R = min(256, S/2) keys (``RunKeys`` is 256,
and the loader and the mergers take R/4 as ``RunGroups``). A region therefore
holds whole runs, and a list of S keys is at most 16 runs, one per merger
leaf. The size check of ``dgs_sorter`` refuses a build where that fails, so S
must be a power of two from 128 to 4,096. The shipped builds have runs of 256
keys, and a list of S keys is 4, 8 or 16 runs at S = 1,024, 2,048 or 4,096.
The 128-entry build of ``make test-sorter-two-pass`` has runs of 64.

The loader takes a tile when it can place it in the scratch:

.. list-table::
   :header-rows: 1

   * - List length L
     - Regions taken
   * - 0
     - none
   * - 1 to S/2
     - one region, the lowest free one
   * - S/2 + 1 to S
     - two regions, the lowest two free ones, the first S/2 keys in the first
   * - above S
     - loaded as chunks of S keys, each placed by the rows above

A tile waits only while fewer regions are free than it needs. Two tiles of up
to S keys always fit together, so the current tile and the next one are both
on chip for every list that fits the scratch, and a list above S/2 no longer
waits for the previous tile to end. No list needs a merge pass: a tile of up
to 16 runs streams from the scratch through its merger.

Each beat gives two groups of four keys. Keys at or past L in the last group
are filled with the pad key (all ones), so a list of L keys is ceil(L/4)
groups and loads in ceil(L/4) clocks plus a fixed latency. The pad key sorts
after every real key, because a valid depth is a positive finite binary32 and
its bits are never all ones. Groups pass a four-key sorting network of three
registered compare levels and six streaming merges with run lengths of 4 to
128 keys (``dgs_sorter_merge4``, one stage fewer for each halving of R), so
the writer stores sorted runs of R at one word per clock. Each stage merges a
tile's runs in pairs and passes a lone last run through, so every run of a
tile holds R keys except the last, which holds 1 to R/4 groups. The loader
marks the tile's last group (``in_last_i`` of the first stage), and the last
stage's ``out_last_o`` must fall on the tile's last word. The tile records the
words of its last run, and the merger stops that run's leaf there, as it does
for memory jobs. The stages for runs of 64 and 128 keys keep their run buffers
behind ``dgs_ram_1r1w``. These buffers register a group before its write and
count it among the groups taken from then on, because the previous stage's
output network into the wrapper's write register came within 12 ps of the
clock in the block's synthesis. The register adds a clock to those two
stages.

A stage gives its first group of a pair only once the whole first run and the
head of the second are in, so it adds about Groups clocks of latency to a tile
that has two runs there. The six stages add up to about 63 clocks (a tile of
more than 128 keys), against up to 15 with the four stages for runs of 64.

A stage lists its pairs in a queue of 2 x Groups + 8 entries, each with the
group count of one side and flags for a lone run and for the tile's last
pair. A pair is queued in the clock its first group is taken, and the merge
core reads the head entry's counts. The queue is a ring whose pointers wrap
at its depth, and its read goes through a copy padded with constant entries
to a power of two, so the read index never passes the end of the array. With
no pair queued the head gives two full runs. The core then holds no key and
its counts are zero, so it can neither fire nor end a pair whatever the head
gives. The stage asserts this (``empty_without_pair``). ``make formal``
proves it for the stages of 1, 2, 4 and 8 groups per run
(``sorter_merge4_empty_g*``). The stages of 16 and 32 groups check it in
simulation only (``test-sorter``, ``test-sorter-merge4``).

Each merge keeps the two runs in four lane buffers per side, key k of a run in
lane k mod 4. Every clock lane i compares the head of lane i of the first run
with the head of lane 3 - i of the second and takes the smaller. Both runs
together always have a multiple of four keys taken, so the two heads of a lane
are keys of opposite rank among the next four of each run, and the four
compares are the half-cleaner of a bitonic merge. The four minima are the four
smallest keys left, in a rotated bitonic order, and a two-level network after
the output register sorts them. The loop is one compare and a pop, and a lane
whose run is used up always gives way to its partner.

The writer has a queue of two words per bank. A word enters the queue of its
bank and leaves it when no merger reads that bank, so a merger read holds back
only the writes to its own bank, and the ready signal of the last merge stage
comes from a queue count register rather than from the bank arbitration. A
tile is handed to the sorted-tile FIFO of its parity once all its words are
written, and the next tile's words enter the queues after that, which costs
about two clocks per tile.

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
mergers alternate when both ask the same bank), then load writes. A streaming
merger reads one scratch word per four keys after it has filled its leaves at
up to one word per clock, and the bank of a read follows the word
(``scratch_loc``). Two streaming mergers therefore take about a quarter of the
two banks together, and the load needs half, which leaves the load close to
four keys per clock beside two streams (see the rates).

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
with the chunk flag and is placed and loaded like any other tile. A chunk of S
keys takes two regions, so the next chunk loads while the previous one is
merged out.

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
A landed beat counts in its ring one clock after its write, so no word is read
in the clock after its write and the rings need no forwarding.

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
1 - p, while t sends its last keys if the load is quick enough. In case S2 of
``make test-sorter`` the short tile starts 78 and 38 clocks before the long
tile ends at S = 1,024 and 2,048, and 23 clocks after it at S = 4,096 (see the
known weaknesses).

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
settled by the four regions. A list of up to S/2 keys takes one region, so
tiles t + 2 and t + 3 load while t and t + 1 stream, and t + 2 is sorted when
t ends. A list of up to S keys takes two regions, so at least the next tile is
on chip while the current one streams. The test below has tiles of 414 keys
that terminate after 177 and shows no clock in which the raster finds no key
of its tile.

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
read, the load and the merger's fill. "Start to end" runs from TokStart to
TokEnd. The last column is the same figure with runs of 64 keys and merge
passes (commit 0db29c8), where the lists of 1,025 and 2,048 keys took one pass
and 4,096 keys two.

.. list-table::
   :header-rows: 1

   * - Keys
     - Band to start (clocks)
     - Start to end (clocks)
     - Band to start, runs of 64
   * - 1
     - 77
     - 8
     - 95
   * - 63
     - 131
     - 71
     - 95
   * - 64
     - 131
     - 72
     - 95
   * - 65
     - 137
     - 73
     - 111
   * - 128
     - 167
     - 136
     - 111
   * - 256
     - 203
     - 264
     - 143
   * - 414
     - 243
     - 424
     - 191
   * - 512
     - 267
     - 522
     - 207
   * - 1,024
     - 395
     - 1,038
     - 335
   * - 1,025
     - 396
     - 1,040
     - 670
   * - 2,048
     - 651
     - 2,070
     - 1,126
   * - 4,096
     - 1,163
     - 4,134
     - 3,217

- Load: four keys per clock, ceil(L/4) clocks per list, and 77 clocks from
  band to start for a list of one group at a memory latency of 20. Longer
  lists add the latency of the merge stages (see the load), so the lists of 63
  to 1,024 keys in the table are ready 26 to 60 clocks later than with runs of
  64 keys, and the longer ones much earlier, since they take no pass.
- Load beside two streams: ``dgs_sorter_load_rate_props`` in
  ``make test-sorter`` counts the clocks in which the last merge stage offers
  a word while both mergers stream scratch tiles. The write queues took 98.8,
  98.7 and 98.4 % of those words at S = 1,024, 2,048 and 4,096 (3.95, 3.95 and
  3.94 keys per clock). We expect the lost clocks in the mergers' fills, which
  read one bank for up to 16 clocks, but did not measure where they fall.
- Stream: one key per clock per stream without backpressure. The test checks
  that no clock between the first and the last item of a tile is empty.
  TokStart leaves as soon as the merger takes the tile, and the first item
  follows once the leaves and the tree have filled (8 clocks for one run,
  about 38 for 16 runs).
- Termination-heavy case: 64 tiles of 414 keys terminated after 177 keys, at a
  memory latency of 150 and with the next tile held at a run-ahead of 192, take
  11,846 clocks (64 x 177 = 11,328 plus the first tile's fill), and the raster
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
     - 22,100
     - 16
     - 20,000
     - 1.000
   * - stored sorted
     - 22,100
     - 16
     - 20,000
     - 1.000

"Band to start" holds the write-back of the five runs at one key per clock,
the write-response fence and the filling of the rings. With runs of 64 keys
(commit 0db29c8) it was 36,673 and 36,831 clocks, because a chunk of S keys
took all four regions and two merge passes. The same test in
``make test-sorter`` has no empty clock inside the streams of case S2 (latency
150) or of a sorted list of 16S keys (latency 20 to 60), on all three builds.

From the band hand-off to TokStart, a list of 16S random keys in the long-list
phase of ``make test-sorter`` (random latency and backpressure on both ports)
takes 1.13, 1.08 and 1.05 clocks per key at S = 1,024, 2,048 and 4,096. This
time holds the write-back at one key per clock, the table and list reads, the
write-response fence and the filling of the rings. Every spill pass and the
final merge take one clock per key.
``make test-sorter-huge`` runs one tile of 524,288 keys on each build (memory
latency 20 to 60, no backpressure):

.. list-table::
   :header-rows: 1

   * - Build
     - Band to start (clocks)
     - Start to first key
     - First key to end
   * - S = 1,024 (two spill passes)
     - 1,602,636
     - 10
     - 524,288
   * - S = 2,048 (one spill pass)
     - 1,065,926
     - 38
     - 524,288
   * - S = 4,096 (one spill pass)
     - 1,060,248
     - 22
     - 524,288

With runs of 64 keys (commit 0db29c8) the three builds took 1,614,911,
1,345,730 and 1,466,034 clocks from band to start. The target took about a
minute for the three builds and is not part of ``make test``.

At the top level, ``make test-top-one-tile-all`` renders one 1440 x 1440 view
in which one tile holds all 524,288 Gaussians, on the 1,024-entry build with
the testbench's default memory model. On RTL commit c0cb89a the job took
5,094,026 clocks, of which pass one took 1,304,515, and its list of 512 runs
took two spill passes. The image matches the model within the top-level
tolerances. The run took 41 minutes of wall time on a loaded machine and is
not part of ``make test``. An earlier run, before the splat fetch lookup and
blend array setup changes, took 5,088,787 clocks and wrote 8,388,608 bytes of
runs to the spill area.

Synthesis and layout of both sorter builds ran on commit a270e93, with the
RAMs mapped to the platform's macros by the wrappers. The estimate is the
synthesis estimate of the layout, and the layout runs are those of ``make
pnr-sorter`` and ``make pnr-sorter1024`` (slacks in ps, WC and BC corners,
each proved equal to its RTL).

.. list-table::
   :header-rows: 1

   * - Figure
     - S = 4,096 (``synth-sorter``, ``pnr-sorter``)
     - S = 1,024 (``synth-sorter1024``, ``pnr-sorter1024``)
   * - cells, registers, area after synthesis
     - 234,138, 60,050, 68,896
     - 233,739, 59,985, 52,331
   * - estimate at 2,080 ps
     - met, 39 ps to spare
     - met, 27 ps to spare
   * - layout setup / hold, WC
     - +207.4 / +19.6
     - +214.8 / +15.4
   * - layout setup / hold, BC
     - +594.0 / +6.1
     - +552.1 / +5.3
   * - macros, cells and area after layout
     - 72, 261,207, 72,457.8 um2
     - 66, 257,708, 55,257.9 um2

Two changes of that commit brought the estimate to the clock. The prefetch
rings count a landed beat one clock after its write, so no ring word is read
in the clock after its write and the ring RAMs drop their forwarding compare,
which sat behind the leaf pick and the ring address. The key-buffer half base
takes its sum a clock after copies of its operands, because the job register
drives most of the unit. The netlist timing before repair still misses by
1,720 ps on the ring address, a net to the macros' address pins that has no
buffers until layout. The targets ``synth-sorter_node`` and
``synth-sorter_merger`` were not run again.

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
     - tiles of S/4 and S/2 keys in turn, one region each, so that tiles load
       beside two scratch streams and the load's writes meet both mergers'
       reads at the banks (the name dates from the merge passes)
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
   * - list lengths
     - 1, 255, 256, 257, 1,024, S/2 + 1, S - 1, S and S + 1 keys, each alone at
       latency 20 with no empty clock inside the stream, then back to back,
       then shuffled under random latency and backpressure
   * - equal keys across runs
     - identical keys around every multiple of 64 and 256 list positions, in
       lists of S, 777, 2S + 5 and S - 1 keys, quiet and under stress
   * - two on chip
     - S - 1 then S - 2 keys and the reverse: the second tile's TokStart and
       first item must come before the first tile's TokEnd
   * - term in list
     - a term at a random item of a one-region list (S/4), a two-region list
       (S - 3) and a long list (2S + 5, in its final merge), each followed by
       S - 1 and S - 2 keys checked in full, quiet and under stress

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
     - 220
     - 92
     - 464,907
     - 0
   * - SortEntries 2,048
     - 218
     - 96
     - 328,207
     - 0
   * - SortEntries 4,096
     - 215
     - 97
     - 614,284
     - 0
   * - SortEntries 128 (``make test-sorter-two-pass``)
     - 6
     - 1
     - 68,016
     - 0

``make test-sorter`` takes about a minute for the three builds on a machine
shared with other jobs.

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

- The new read address of a scratch tile goes from the leaf pick through
  that leaf's word count and ``scratch_loc`` to the bank address. Its timing
  is inside the figures above and was not traced on its own.
- The tile after a long list is read only after the long tile's last run
  read, and its load passes six merge stages, about 63 clocks of latency for
  a list of more than 128 keys. In case S2 at S = 4,096 (``make test-sorter``)
  the 400-key tile starts 23 clocks after the 5,000-key tile ends, where it
  started 25 clocks before with runs of 64 keys (commit 0db29c8), so the two
  tiles are not in flight together there. Runs of 64 keys for lists of up to
  1,024 keys, taken from the fourth stage past the last two, would restore
  the shorter latency. That was not built, because it changes the run length
  of the design.
- The scratch writer hands a tile over only once both write queues are empty,
  and the next tile's words enter only after that, which costs about two
  clocks per tile.
- All runs of a tile start at even words, so a merger's fill reads the first
  word of every run from bank 0 and then the second from bank 1. During a
  fill the load's writes to that bank wait.
- Run write-back and spill passes go through one merger at one key per clock
  or slower, so a list of 524,288 keys waits 1.06 to 1.60 million clocks for
  its first key, while the other stream idles once its earlier tile has ended.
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
- The testbench also built and passed in Verilator 5 with ``--binary --assert
  --timing`` for the S = 1,024 build with runs of 64 keys (405,741 keys
  checked, no error). It was not run there on runs of 256 keys, nor on the
  other two builds, and no make target runs it.
- ``make formal`` proves the sort order of the merge node, the merge core and
  the merger on memory jobs, and exactly-once delivery through the merge node,
  the merger and the run writer, at small sizes and partly bounded (see the
  verification plan). The loader, the spill unit and terminations of
  scratch tiles are not covered by a proof. The scratch path's proofs run on
  this design at runs of 2 and 64 groups (see the verification plan), and
  reach a tile's end only at runs of 2 groups and up to five keys.
