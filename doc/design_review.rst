Design review
=============

The plan was reviewed before any RTL was written by reviewers who had no part
in it and who saw only the requirements and the plan. Each finding came with a
failing case. A second review of the plan added five more cases (S1 to S5).
The table keeps each finding, the fix, and the test or run that covers it. A
test marked "open" does not exist yet or does not pass, and is also in the
known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - Pass two reads only the 2D record, which had no depth, so key bits
       63:32 had no source.
     - high
     - The record holds the view depth in binary32, with the conic in
       24-bit floats.
     - TESTS_R1
   * - R2
     - The raster waits on a ping-pong half whose entries pin every way of a
       cache set, and the next key cannot allocate, so nothing moves.
     - high
     - One half per tile, halves switch at tile end, and the next tile may
       pin at most two ways of a set.
     - TESTS_R2
   * - R3
     - A dropped entry freed a line whose fill was in flight, and the old
       fill landed in a line now tagged for another Gaussian.
     - high
     - A line is never evicted while its fill is outstanding.
     - TESTS_R3
   * - R4
     - A half was handed over only when full, so short tiles left the raster
       idle for about 200 cycles each.
     - medium
     - Two tiles in flight with one half per tile.
     - TESTS_R4
   * - R5
     - A one-row coverage block took two clocks for a splat over two tile
       rows, so pass one took 60,000 to 80,000 cycles instead of 40,000.
     - medium
     - Several rows per clock and counting by row-span differences.
     - TESTS_R5
   * - R6
     - A second job on the same scene hit records cached by the first job and
       started from its tile counts.
     - high
     - Cache valid bits, combining slots and queues are cleared at job
       start, and the counters are swept to zero before pass one.
     - TESTS_R6
   * - R7
     - A tile of 20 S keys terminated with 64 prefetch beats outstanding, the
       stale beats reached the next tile, and the half was never released.
     - high
     - Beats issued for a tile are counted and discarded after an abort, and
       a half is released only when nothing of it is outstanding.
     - TESTS_R7
   * - R8
     - Eight queued jobs and one running job were aborted into a status FIFO
       of eight entries.
     - medium
     - Nine entries, and a submit is accepted only while queued, running and
       unread number fewer than nine.
     - TESTS_R8
   * - R9
     - SLVERR on a record read-back gave garbage keys and status INTERNAL, and
       on a splat-fetch read it installed a valid cache line.
     - medium
     - Error beats are marked and dropped by every client, and the count
       check is off after a memory error.
     - TESTS_R9
   * - R10
     - A 256-byte combining slot at list offset 0xF40 and a 128-byte FP16 row
       at 0xFC0 crossed a 4 KB boundary.
     - medium
     - Every burst is aligned to its own size, slots cover 256-byte blocks,
       and FP16 color planes need 128-byte bases and strides.
     - TESTS_R10
   * - R11
     - Lists of 414 keys needed a merge pass with runs of 16, about 358 cycles
       per tile against 177 cycles of blending.
     - high
     - Runs of 64 at load, so lists up to 1,024 keys need no pass, and list
       reads one tile ahead.
     - TESTS_R11
   * - R12
     - The next tile's keys were looked up only after the current tile ended,
       so each terminated tile waited a full memory latency.
     - high
     - Two tiles in flight with two merger streams, two lookup ports and a
       run-ahead cap.
     - TESTS_R12
   * - R13
     - A cache model gave 0.82 misses per evaluated pair against 0.5, and the
       back end needed 1.38 read beats per clock.
     - high, partly open
     - Run-ahead cap, strip height from the reuse analysis, and the gather
       target read against the keys with the ratio to evaluated pairs also
       reported.
     - TESTS_R13
   * - R14
     - At 1440 x 1440 and 512K Gaussians every band re-reads its records and
       the combining buffer makes short bursts, about 30 Hz per eye.
     - high, partly open
     - Bands are only a fallback, and the specification asks for a spatially
       coherent storage order.
     - TESTS_R14
   * - R15
     - A 16-way tournament replays four levels of 64-bit compares per key,
       about 4.8 ns against 2.08 ns.
     - high
     - A tree of 15 two-input merge nodes with small FIFOs.
     - TESTS_R15
   * - S1
     - A 45-degree needle with variances 90,000 and 0.5 px^2 has a conic of
       1.0000056, -0.9999944, 1.0000056. With 16-bit significands it becomes
       singular and the pixel 300 px along the axis gets 230 instead of 139.
     - high
     - The record holds the factored conic a, r = b/a and e = 1/Syy, each
       computed from the covariance, and q = a(dx + r dy)^2 + e dy^2.
     - TESTS_S1
   * - S2
     - With S = 4,096, a tile of 5,000 keys streams from memory runs while the
       list of the next tile, read ahead into the same client's share, sits
       in front of the run data in in-order return, and the job hangs.
     - high
     - When a list exceeds S, no list of a later tile is read until that
       tile has issued its last run read or has terminated.
     - TESTS_S2
   * - S3
     - Tiles of 414 keys that terminate after 177 cycles leave only 73 cycles
       between the first lookup of tile t+2 and its turn, against a 150-cycle
       miss, so the accept rate falls to 82%.
     - medium
     - FIX_S3
     - TESTS_S3
   * - S4
     - With radii of 3 to 30 px a splat spans about three tile rows, so two
       rows per clock makes pass one about 70,000 cycles instead of 40,000.
     - medium
     - FIX_S4
     - TESTS_S4
   * - S5
     - Two Gaussians 1e-7 apart at depth 4 share one binary32 key, so the
       hardware orders them by index while a float64 model ordering by its
       own depth reverses them, a 207 LSB error.
     - high
     - The specification fixes the binary32 operation sequence of the view
       depth, and the model orders splats by that key and computes all else
       in float64.
     - TESTS_S5

The lanes' two-splat transmittance lookahead answers the review's note that
neither a multiply-and-round nor a binary32 add closes in one 2.08 ns cycle.
