Tile sorter
===========

The tile sorter (``dgs_sorter``) takes one band at a time from the binner,
visits the band's tiles in strip-serpentine order, reads each tile's entry of
the tile table and its list from the key-buffer half, sorts the list on chip
and streams it to splat fetch. Tiles of even sequence tag go out on key stream
0 and odd ones on stream 1, so the current tile and the head of the next one
stream at the same time.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``dgs_sorter``
     - band hand-off, read requests and their in-order return, scratch regions
       and bank arbitration, half release, idle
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
     - 16-way streaming merger of one tile, 16 leaf buffers and 15 nodes,
       token framing and termination
   * - ``dgs_sorter_merge_node``
     - two-input merge node, one 64-bit compare and a two-entry FIFO
   * - ``dgs_sorter_pkg``
     - tile contexts passed between the stages

The scratch has two banks of SortEntries keys (S) in ``dgs_ram_1rw``, four keys
per 256-bit word. Each bank is split into two halves, which gives four regions
of S/2 keys. Region r sits in bank r[0] and half r[1].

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
FIFO records the kind of every request so that returning beats go to the table
decoder or to the loader in request order. A table beat with the error flag is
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
     - not loaded, ``err_listcap_o`` (status LISTCAP)
     -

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
of parity p. A merger has 16 leaf buffers, one per run, each holding two scratch
words, and a tree of 15 merge nodes. Every node loop is one 64-bit compare, a
pop of one input and a push into its own two-entry FIFO. Leaves past the tile's
run count and leaves whose run is used up deliver the pad key, so no node needs
run-end logic, and the merger sends exactly L items. A tile is framed TokStart,
L items and TokEnd, and empty tiles get both tokens.

Per bank and clock there is one access. Merger reads come first (the two
mergers alternate when both ask the same bank), then pass reads, then writes
from the loader or the pass engine. A streaming merger needs one scratch word
per four keys, a quarter of a bank, after it has filled its leaves at one word
per clock.

Termination and release
-----------------------

A term for the tile that a merger is streaming stops the merger at once. The
tree and leaves are cleared, the tile's regions are freed in the next clock,
and tokens already in the two-entry output FIFO still go out, because the
receivers discard them. A term for any other tile is ignored. A tile is loaded
completely before it streams, so no read of a terminated tile is ever
outstanding in this build.

A half is released when the sequencer has issued the band's last tile and every
tile of the band has had its TokEnd accepted downstream or has been dropped.
Every read of the band precedes its tiles' streams, so none is outstanding at
that point.

Second-review cases
-------------------

Case 2 (list read-ahead deadlocks a tile that streams from memory runs) applies
only to lists above S, which end the job with LISTCAP in this build. The rule
for when memory runs are built: once a tile's list exceeds S, no list read is
issued for a later tile until that tile has issued its last run read or has
been terminated. The read-ahead of table entries may continue.

Case 3 (two slots leave too little time to fetch the next tile's records) is
settled by the four regions. A list of up to min(S/2, 1,024) keys takes one
region, so tiles t + 2 and t + 3 load while t and t + 1 stream, and t + 2 is
sorted when t ends. The test below has tiles of 414 keys that terminate after
177 and shows no clock in which the raster finds no key of its tile.

Job start, flush and errors
---------------------------

``job_start_i`` and ``job_flush_i`` clear the sequencer, the queues, the
loader, the mergers and the region and release state. Under a flush the sorter
takes and drops any band offered, issues no new read, drops the key streams'
valid, and accepts and discards read beats until its outstanding count is zero. ``idle_o`` is high
when no band, tile, read or token is held.

``err_listcap_o`` pulses for one clock when a tile's list exceeds S, and the
sorter then waits for the flush. Lists above S, their run write-back, the spill
passes and ``err_spill_o`` are not built in this round. ``err_spill_o`` is
held low and the write port never requests.

Rates
-----

The figures below come from ``make test-sorter`` (seed 1, memory latency 20
clocks, no backpressure, one tile per job). "Band to start" runs from the band
hand-off to TokStart and includes the table read, the list read and the
merger's fill. "Start to end" runs from TokStart to TokEnd.

.. list-table::
   :header-rows: 1

   * - Keys
     - Band to start (clocks)
     - Start to end (clocks)
   * - 1
     - 95
     - 7
   * - 63
     - 95
     - 69
   * - 64
     - 95
     - 70
   * - 65
     - 111
     - 73
   * - 128
     - 111
     - 136
   * - 256
     - 143
     - 268
   * - 414
     - 191
     - 432
   * - 512
     - 207
     - 532
   * - 1,024
     - 335
     - 1,061
   * - 1,025 (one pass)
     - 673
     - 1,047
   * - 2,048 (one pass)
     - 1,133
     - 2,084
   * - 4,096 (two passes)
     - 3,236
     - 4,134

- Load: four keys per clock, L/4 clocks per list plus padding, about 95 clocks
  of fixed latency at a memory latency of 20.
- Stream: one key per clock per stream without backpressure. The test checks
  that no clock between the first and the last item of a tile is empty.
  TokStart leaves as soon as the merger takes the tile, and the first item
  follows once the leaves and the tree have filled (6 clocks for one run, about
  35 for 16 runs).
- Passes: L/4 clocks per pass.
- Termination-heavy case: 64 tiles of 414 keys terminated after 177 keys, at a
  memory latency of 150 and with the next tile held at a run-ahead of 192, take
  11,803 clocks (64 x 177 = 11,328 plus the first tile's fill), and the raster
  model finds a key of its tile in every clock after the first.

Synthesis at the slow corner (``make -f syn/syn.mk synth-sorter_node``,
``synth-sorter_merger`` and ``synth-sorter``, RAMs as black boxes) gives the
figures below. The estimate is the synthesis estimate of the layout, and the
setup slack is from the timing of the whole netlist that follows it.

.. list-table::
   :header-rows: 1

   * - Target
     - Estimate at 2,080 ps
     - Setup slack of the netlist
   * - ``synth-sorter_node``
     - met, 29 ps to spare
     - 136 ps
   * - ``synth-sorter_merger``
     - met, 30 ps to spare
     - 293 ps
   * - ``synth-sorter``
     - met, 4 ps to spare (46,147 registers, area 26,245)
     - 251 ps

Testing
-------

The testbench ``dv/unit/sorter/tb_sorter.sv`` plays the binner, the memory
port and splat fetch. Its memory model accepts requests with random
backpressure, returns each request's beats in order after a random latency,
with random gaps, and checks that every request is a 1, 2, 4, 8 or 16-beat
burst aligned to its size. The binner side writes a tile table and unsorted
lists into a half, hands the band over only after the half was released, and
checks every release: all tiles of the band must have ended or been terminated,
no read to the half may be outstanding, and no read may reach a half after its
release. The write port and ``err_spill_o`` must stay idle. The expected order
of every list comes from sorting the generated keys in the testbench, and the
testbench models the walk to get the expected tile order.

.. list-table::
   :header-rows: 1

   * - Phase
     - What is checked
   * - cycles per list
     - lengths 1 to S, table above, no empty clock inside a stream
   * - rate
     - back-to-back tiles with lengths from 0 to 200 and from 0, 1, 63, 64, 65,
       300 and 414, no empty clock inside any stream
   * - terminating tiles
     - 414-key lists cut at 177 with the raster model pacing both streams
   * - random
     - six jobs, random widths, heights, strip heights and band splits,
       lengths drawn from 0 to 200 and from 0, 1, 63, 64, 65, 1,024, S/2 and S,
       random keys, equal depths, all-equal keys and few distinct depths,
       random backpressure everywhere, terminations at random points
   * - listcap
     - a list of S + 1 keys raises ``err_listcap_o``, then a flush and a clean
       job
   * - flush
     - a flush in the middle of a job, a band taken under the flush, idle with
       nothing outstanding, then a clean job
   * - long lists
     - lists of S/2 and S keys without errors

In every phase the checker takes each stream token by token: tiles appear on
the stream of their parity in increasing sequence, with the right coordinates,
view and last flag, and every item equals the next key of the sorted list, so
order and exactly-once delivery are both checked. A tile that was not
terminated must end after exactly L items. A job ends only when all bands were
released and the unit is idle, under a cycle watchdog.

.. list-table::
   :header-rows: 1

   * - Run (``make test-sorter``, seed 1)
     - Tiles ended
     - Terminated
     - Keys checked
     - Errors
   * - SortEntries 1,024
     - 168
     - 91
     - 54,680
     - 0
   * - SortEntries 2,048
     - 173
     - 87
     - 57,755
     - 0
   * - SortEntries 4,096
     - 170
     - 92
     - 84,921
     - 0

The testbench also builds and passes in Verilator 5 with ``--binary --assert
--timing``. A formal proof of the sort order and of exactly-once delivery was
not run.

Known weaknesses
----------------

- The synthesis estimate of ``dgs_sorter`` meets 2,080 ps with only 4 ps to
  spare, although the netlist timing has 251 ps. The estimate's slowest path
  runs in a merger from a scratch read into a leaf pointer. The synthesis
  report taken with longer wires has the output sort of the first load merge
  into the lane buffers of the second about 60 ps over, so layout may need a
  register there.
- Lists above S are not built (memory runs, run write-back, spill passes).
- A list with passes holds up the loading of later tiles until its passes end.
- With an even number of tile columns and H above 1, consecutive tiles at a
  strip change do not share an edge (see the tile order).
- Leaf refills of a merger use a fixed priority. The demand of one key per
  clock is a quarter of the read capacity, so this costs nothing in the tests,
  but it is not proven starvation-free.
