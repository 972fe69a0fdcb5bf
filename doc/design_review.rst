Design review
=============

The plan was reviewed before any RTL was written by reviewers who had no part
in it and who saw only the requirements and the plan. Each finding came with a
failing case. A second review of the plan added five more cases (S1 to S5),
and a review of the blend array's distribution tree added R16 to R20. The
review of the foveated tile rate added R21 to R26, of which R22 is fixed so far.
The table keeps each finding, the fix, and the test or run that covers it. A
test marked "open" does not exist yet or does not pass, and is also in the
known-issues list (``doc/known_issues.rst``).

.. csv-table::
   :header: "Row", "Failing case", "Severity", "Fix", "Test or run"
   :widths: 6, 34, 8, 26, 26

   R1, "Pass two reads only the 2D record, which had no depth, so key bits 63:32 had no source.", high, "The record holds the view depth in binary32, with the conic in 24-bit floats.", "``test-binner`` checks every key against its record's depth, and every top-level scene test compares each tile with the model, for example ``test-top-smoke``."
   R2, "The raster waits on a ping-pong half whose entries pin every way of a cache set, and the next key cannot allocate, so nothing moves.", high, "One half per tile, halves switch at tile end, and later tiles may pin at most seven of the eight ways of a set (the tile after next at most six), so one way is always left to the current tile.", "The one-set and same-sets phases of ``test-splat``: keys of two adjacent tiles in one set, 100 to 400 clocks of latency, with a cycle watchdog and an assertion that the current tile always has a way. ``make formal`` proves with ``splat_victim`` (unbounded, at the full eight ways) that the current tile is never pinned and always has a way that will free."
   R3, "A dropped entry freed a line whose fill was in flight, and the old fill landed in a line now tagged for another Gaussian.", high, A line is never evicted while its fill is outstanding., "The one-set phase of ``test-splat``, with terminations while fills are in flight, and ``test-top-random-mem``. ``make formal`` proves with ``splat_victim`` (unbounded) that no victim has a fill outstanding or an unconsumed reader, and the same rule runs as an assertion in ``test-splat``."
   R4, "A half was handed over only when full, so short tiles left the raster idle for about 200 cycles each.", medium, Two tiles in flight with one half per tile., "The rate phase of ``test-splat`` loses no clock at 19 tile changes, and its short phase runs short and empty tiles with three tiles queued. ``test-raster`` runs 32 empty and one-splat tiles back to back at 16 clocks per tile on 256 lanes. ``test-top-throughput`` measures the accept rate (R12)."
   R5, "A one-row coverage block took two clocks for a splat over two tile rows, so pass one took 60,000 to 80,000 cycles instead of 40,000.", medium, Several rows per clock and counting by row-span differences., "``make perf-binner``: pass one takes 40,258 cycles for G = 40,000, and pass two, at two records per clock, scatters view 0 in 15,405 cycles."
   R6, A second job on the same scene hit records cached by the first job and started from its tile counts., high, "Cache valid bits, combining slots and queues are cleared at job start, and the counters are swept to zero before pass one.", ``test-top-queue`` runs back-to-back jobs on one scene from new poses. ``test-splat`` and ``test-mem`` check the clear at job start.
   R7, "A tile of 20 S keys terminated with 64 prefetch beats outstanding, the stale beats reached the next tile, and the half was never released.", high, "Beats issued for a tile are counted and discarded after an abort, and a half is released only when nothing of it is outstanding.", "``test-sorter`` terminates tiles at random points of a merge from memory runs and of a spill pass, and flushes in both. ``test-top-spill-term`` and ``test-top-spill-term-passes`` (1,024-entry build) terminate a tile of 3S + 171 or 20S + 160 keys after 76 splats while it streams from memory runs, between long tiles and before a further band, and compare the image and a clean next job with the model. No formal proof covers the termination. The merger proofs of ``make formal`` (``sorter_merger`` on memory jobs, ``sorter_scratch_merge`` on scratch tiles) drive no term and no kill, and the spill unit has no proof."
   R8, Eight queued jobs and one running job were aborted into a status FIFO of eight entries., medium, "Nine entries, and a submit is accepted only while queued, running and unread number fewer than nine.", "``test-ctrl`` and ``test-top-queue-full``: a full queue, a refused submit and nine ABORTED words after an abort. ``test-top-abort-load`` aborts a popped job at 13 delays after its SUBMIT, and the abort-phase tests check the stop rule of the interface note (at most 7 AR and 6 AW handshakes after the stop point) and the counters of each stopped job."
   R9, "SLVERR on a record read-back gave garbage keys and status INTERNAL, and on a splat-fetch read it installed a valid cache line.", medium, "Error beats are marked and dropped by every client, and the count check is off after a memory error.", "``test-mem`` error phases, the pass-two read error of ``test-binner``, and ``test-top-mem-error`` with errors on all five clients and a clean job after. ``test-top-mem-error`` and ``test-top-spill-mem-error`` also check the stop rule from the fourth clock after the failing response."
   R10, A 256-byte combining slot at list offset 0xF40 and a 128-byte FP16 row at 0xFC0 crossed a 4 KB boundary., medium, "Every burst is aligned to its own size, slots cover 256-byte blocks, and FP16 color planes need 128-byte bases and strides.", "The memory model of every top-level test refuses a burst that crosses 4 KB or is not aligned to its size, and some scene buffers start near page ends. ``test-mem``, ``test-binner`` and ``test-writer`` check bursts at the port."
   R11, "Lists of 414 keys needed a merge pass with runs of 16, about 358 cycles per tile against 177 cycles of blending.", high, "Runs of 64 at load, so lists up to 1,024 keys need no pass, and list reads one tile ahead.", ``test-sorter`` measures cycles per list length (414 keys stream 191 clocks after the band) and runs tiles of 414 keys that terminate after 177.
   R12, "The next tile's keys were looked up only after the current tile ended, so each terminated tile waited a full memory latency.", high, "Two tiles in flight with two merger streams, two lookup ports and a run-ahead cap of 320, with a tag store copy per stream, the current tile's stream leading and eight ways per set.", "``test-top-throughput`` gives an accept rate of 0.937 against at least 0.90 and 192,104 job cycles against 200,035 (commit be5865e). ``make perf-splat-idle`` counts no lookup clock of the current stream lost to the next one, and the same-sets phase of ``test-splat`` fails if one is."
   R13, "A cache model gave 0.82 misses per evaluated pair against 0.5, and the back end needed 1.38 read beats per clock.", "high, partly open", "Run-ahead cap, strip height from the reuse analysis, and the gather target read against evaluated pairs, as the requirements give it, with the ratio to the keys also reported.", "``test-top-throughput``: gather bytes 1,911,296 against 3,610,992 for the keys and 2,027,136 for 16 bytes per evaluated pair (commit be5865e)."
   R14, "At 1440 x 1440 and 512K Gaussians every band re-reads its records and the combining buffer makes short bursts, about 30 Hz per eye.", "high, partly open", "Bands are only a fallback, and the specification asks for a spatially coherent storage order.", "``make perf-binner-full`` (outside CI): at 1440 x 1440 with 524,288 Gaussians the scatter runs at 5.73 keys per clock in Morton order and 0.22 in random order, for an estimated stereo job of 5.5 and 33 million cycles against 6.67 million. The specification asks for a spatially coherent storage order, and the random-order miss is listed."
   R15, "A 16-way tournament replays four levels of 64-bit compares per key, about 4.8 ns against 2.08 ns.", high, A tree of 15 two-input merge nodes with small FIFOs., "``test-sorter`` checks one key per clock per stream, and ``make synth-sorter_merger`` meets 2,080 ps. ``make formal`` proves by induction that a merge node keeps its output sorted and passes every key it takes exactly once (``sorter_merge_node``), and checks the whole merger on memory jobs of up to two runs to depth 19 (``sorter_merger``) and on a scratch tile of one run of up to 4 keys to depth 17 (``sorter_scratch_merge``). ``sorter_path`` joins the loader and the merger at runs of 2 groups, proved to depths 20 and 26 (tiles of one run with fewer than four keys reach their end), and its cover run reaches the end of a two-run tile at step 36."
   R16, "On a scene where every tile terminates, each clock between the terminating splat and the next tile is a lost issue slot, and the tree adds about four such clocks per tile.", medium, "The row flags go straight into the controller's termination register, and the lane's polynomial takes two stages instead of three. The tree of four registers, the lane's input register and the setup's split rebase lengthen the window by four clocks, because the row rebase, every lane input and the setup's constant term needed a register of their own to close in layout. The feeds' product register and the setup's split multiplier stage add one each (1 + floor(46 x Lanes/256) splats, 47 at 256 lanes).", "``test-top-term-points`` and ``test-top-term-points-lanes64`` check the window (47, 24 and 12 splats). ``test-top-throughput`` gives an accept rate of 0.9401 against 0.90 and 192,966 job cycles against 201,396 (commit 41f5c50)."
   R17, "With a register on both sides of a row boundary, a pixel row takes two clocks per row it crosses, and an isolated tile drains at 8 pixels per clock.", low, "A row input goes straight into a register and a row output comes straight from one, so a hop between rows is one register, and the row needs no index.", "``test-raster`` runs short tiles back to back at 256, 128 and 64 lanes and checks that each tile leaves on 16 consecutive clocks, with tiles 16, 18 and 20 clocks apart."
   R18, "A memory error while tile t is half drained leaves t's upper pixel rows in the rows, so the next job waits for banks that never free or writes them into its first tile.", medium, "A flush reaches every row on the same clock and clears its slot control, done flag and shift enables, and the array is idle only when every row and the output buffer are empty.", "``test-top-abort-drain`` and ``test-top-error-drain`` stop a job while a tile is half drained (19 and 21 of 24 sweep points) and check the next job tile by tile. ``test-raster`` flushes while the tree holds splats and while a tile is half drained, and checks idle."
   R19, "A tile whose last splat terminates it is followed at once by the next tile, and the AND of the row flags, still high, terminates the new tile. The same happens to a job's first tile after a terminated last tile.", medium, "Each row returns its flag with the tile sequence of its slot, and the controller accepts a flag only for the current tile.", "``test-raster`` runs terminated tiles followed at once by one-splat tiles, and a job after a terminated last tile, at each lane count. ``test-top-term-next`` and ``test-top-term-next-lanes64`` start jobs after jobs whose last tiles terminated."
   R20, "With all three planes written, each tile needs at least 225 cycles of write bursts against about 270 cycles of array time, so runs of cheap tiles stall the array.", medium, None. The measured scene with all three planes keeps the accept rate of colour alone., "``test-top-throughput`` also runs the measured scene with depth and transmittance written: accept rate 0.9373 and 192,136 job cycles, beside 0.9373 and 192,104 for colour alone (commit be5865e)."
   R22, "A coarse list of about 2,190 keys (pitch 4 of the foveated tile rate) exceeds S/2, so it took both slots and waited for the previous tile, and with runs of 64 it needed two merge passes, which left the array idle for about 1,640 clocks.", high, "The load writes sorted runs of 256 keys, so a list of up to S keys needs no pass, and a list of S/2 + 1 to S keys takes any two free regions of the four.", "``test-sorter`` phase two on chip: two lists just below S stream at once on every build. ``test-top-throughput`` gives the array's wait clocks at tile changes with the feature off (714 on commit b04f580 against 781 with runs of 64). Open: the wait clocks with the foveated tile rate on, which is not built."
   S1, "A 45-degree needle with variances 90,000 and 0.5 px^2 has a conic of 1.0000056, -0.9999944, 1.0000056. With 16-bit significands it becomes singular and the pixel 300 px along the axis gets 230 instead of 139.", high, "The record holds the factored conic a, r = b/a and e = 1/Syy, each computed from the covariance, and q = a(dx + r dy)^2 + e dy^2.", "``test-binner`` and ``test-binner-cover`` (the 45-degree needle), ``test-front`` and ``test-top-needles``."
   S2, "With S = 4,096, a tile of 5,000 keys streams from memory runs while the list of the next tile, read ahead into the same client's share, sits in front of the run data in in-order return, and the job hangs.", high, "When a list exceeds S, no list of a later tile is read until that tile has issued its last run read or has terminated.", "``test-sorter`` runs the shape scaled to S. ``test-top-read-ahead`` (1,250 then 100 keys at S = 1,024) and ``test-top-read-ahead-default`` (5,000 then 400 keys at S = 4,096) render the model's image under random latency and backpressure with no watchdog expiry. The sorter's rule against reading ahead is not proved formally. ``make formal`` proves the port's part of in-order return: ``mem_rd`` (the whole read side, bmc depth 10) shows that no ID in flight is issued again and that each beat fills the share slot reserved for it, and ``mem_rob`` (a 4-beat share, bmc depth 16) shows that a share drains its slots in reservation order, so a client receives its requests' beats in request order."
   S3, "Tiles of 414 keys that terminate after 177 cycles leave only 73 cycles between the first lookup of tile t+2 and its turn, against a 150-cycle miss, so the accept rate falls to 82%.", medium, "The scratch is split into four regions of S/2 keys, so tiles t+2 and t+3 load while t and t+1 stream.", The terminating-tiles phase of ``test-sorter``: 64 tiles of 414 keys cut at 177 lose no raster clock. ``test-top-throughput`` measures the accept rate (R12).
   S4, "With radii of 3 to 30 px a splat spans about three tile rows, so two rows per clock makes pass one about 70,000 cycles instead of 40,000.", medium, "Coverage handles eight tile rows per clock, with the counters banked by tile row modulo 8.", "``make perf-binner``: pass one takes 40,258 cycles for G = 40,000."
   S5, "Two Gaussians 1e-7 apart at depth 4 share one binary32 key, so the hardware orders them by index while a float64 model ordering by its own depth reverses them, a 207 LSB error.", high, "The specification fixes the binary32 operation sequence of the view depth, and the model orders splats by that key and computes all else in float64.", "``model-selftest`` orders two Gaussians 1e-7 apart by the binary32 key, ``test-front`` checks the depth bit-exact, and ``test-top-equal-depths`` compares the image."

The lanes' two-splat transmittance lookahead answers the review's note that
neither a multiply-and-round nor a binary32 add closes in one 2.08 ns cycle.
