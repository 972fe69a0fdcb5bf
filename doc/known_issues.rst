Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and known weaknesses. A ``test-...`` name under "Failing tests" runs in ``make
test``, a ``cov-run-...`` name in ``make coverage`` and a ``formal-...`` name
in ``make formal``. Each is reported there, and its failure does not fail the
target.

Failing tests
-------------

No test or proof fails at present.

Missed targets
--------------

- The blend array's layout (``make pnr-raster`` in ``make pnr``, commit
  1133734) misses WC setup by 109.5 ps (TNS -9,794.6 ps) and WC recovery by
  94.9 ps, so ``make pnr`` fails on it; the other 12 runs pass. Setup fails
  inside the feeds, from the broadcast copy ``coef_b_q`` into the constant
  row products ``prod_q``, and inside the setup, from ``rebase1_q`` into
  ``inner01_q``. Recovery fails from ``rst_ni`` through about 55 buffers to
  the feed registers of row 8. Hold, removal, every check at BC, routing and
  DRC are met, and it is proved equal to its RTL. On commit 9496503 it missed
  by 468.7 and 224.3 ps. Of the four layouts (``make pnr-raster``) tried
  with parts of the changes since then (pin places, release registers for
  the rows' resets, placement by timing, the output buffer's read enable
  copies), none of them committed alone, the best missed WC setup by 36.8 ps
  and met recovery by 14.2 ps; each layout missed by other paths, so
  the array's margins are smaller than the spread between its layouts. A
  reset tree for the whole array met recovery, but cannot be proved equal
  (see Weaknesses). What is left: pipelining the feeds' row products and the
  setup's rebase, and a layout of the reset that does not rest on the
  repair's buffer chains.
- Scatter at full size in random storage order: 0.22 keys per clock, for an
  estimated stereo job of about 33 million cycles against the 6.67 million
  of 72 Hz per eye (``make perf-binner-full``). Morton order gives 5.73 keys
  per clock and about 5.5 million cycles. The specification asks for a
  spatially coherent storage order, because meeting random order needs about
  8 MB of combining buffer (``make perf-binner-full-sets``) against 128 KB.
  The job estimates rest on the back-end rate of the measured scene.

Not built or not run
--------------------

- The foveated variable tile rate, the first feature of the later work, is
  not built. Of its design review only R22 is fixed (runs of 256 keys), and
  its test with the feature on is open.
- The default build is synthesized as the block around 16 timing-model
  cells of the lane row and the row alone (``make synth``), not as one
  netlist. Netlist timing of the block fails on
  unbuffered nets, so only the estimate and the layout runs count there.
- The sorter is laid out at 1,024 and 4,096 entries, not at 2,048. The
  whole block is laid out only through its units and the array around its
  16 hardened rows.
- The gate-level runs pass on a netlist of the 64-lane, 1,024-entry build
  of commit 1133734, joined from two synthesis runs (``make
  synth-top_gl``), not on the default build: ``make test-gl-smoke`` renders
  the smoke scene with 100% of RGBA8 channels within 1 LSB in 5,926 cycles,
  and ``make test-gl-reset-x`` leaves reset with no control output unknown.
  Both start from unknown values, because a start from random two-state
  values took over 12 GB of memory and was stopped. The joined netlist was
  not timed.
- Formal proofs of terminations and the spill unit, and of the read side's
  grant bound while eligibility changes. The scratch path has one joined
  proof (``sorter_path``) from the loader's input to the merger's output at
  runs of 2 groups (``RunGroups``), one tile at a time, with a two-region
  case at 16 sort entries. A tile of two runs first ends at step 36, beyond
  the depths that fit the CI time (20 with stalls, 31 at full rate), so its
  end is reached only by cover runs, and the end checks are proved for
  tiles of up to five keys. At the shipped run length of 256 keys
  (``sorter_path_runs256``, depth 36) the proof reaches the first stream
  reads but no item. The loader and the merger are also proved in two parts
  at 512 sort entries (``sorter_load``, ``sorter_scratch_merge``), which
  meet at the hand-off for tiles of one to four keys. In
  simulation ``test-sorter`` checks the joined path at every size
  (``dgs_sorter_path_props``). Per-client read order across IDs rests on two
  proofs (``mem_rd`` and ``mem_rob``). The write side (``mem_wr``) is proved
  to depth 9, where only bursts of up to four beats get their response, and
  its grant bound (``mem_wr_grant``) only for weights of 0 to 3. The
  combining buffer's band end (``binner_wcb_band_end``) is proved for a band
  of one tile only, and a band of two tiles reaches no band end within a
  cover run of depth 24.
- ``.ci/run`` took 3,364 s on 8 cores with no other job, on a clean clone of
  commit 9e71d9f with an empty HOME, against 2,403 s for commit 96b39b6. The
  longest part was one compile of the top-level coverage model, a single
  C++ file of about 17 MB that compiled for over 30 minutes on one core;
  why it grew was not traced. It was not run on 2 cores on this commit. The
  last 2-core run (``taskset -c 0,1``), of commit da7b416 with four tests
  fewer, took 4,208 s within the 120-minute limit, so a 2-core run of this
  commit may come near that limit. On 2 cores ``make coverage`` is the last
  target to end, and each top-level test added to the suite or to coverage
  lengthens that run.
- ``make coverage`` leaves out twelve long top-level runs
  (``COV_LEFT_OUT``) whose points the other runs reached on commit 4b11741.
  That choice is not checked by the target, so a change of the RTL or of the
  scenes can leave a point that only a left-out run reaches, which the
  report would then list as missed.
- The top-level cover point of a list that needs two spill passes is not
  hit by ``make coverage``, because only ``test-top-one-tile-all`` (41
  minutes) has such a list at the top level. The sorter testbench reaches two
  spill passes at 128 sort entries (``make test-sorter-two-pass`` and its
  coverage run, which counts the unit's own cover point twice), but the
  coverage report reads only the top-level points, so the top-level point
  stays in ``dv/coverage/exclusions.txt``.
- An ABORT after a SUBMIT can meet only the second of the two clocks in
  which a popped job loads, because the sequencer pops one clock after the
  SUBMIT's register write and the earliest following ABORT lands three
  clocks after that write. ``test-top-abort-load`` sweeps the ABORT over 13
  delays and reaches that clock at two of them.
- The sorter does not run below 128 sort entries. At 64 entries the list
  beat count is 4 bits wide, a 16-beat burst is compared with 0, and the list
  read of a chunk never ends. The sorter's size check stops such a build at
  elaboration (``make test-sorter-size-check``). The builds run 1,024 to
  4,096 entries.
- ``make coverage`` does not build the raster testbench, whose 256, 128 and
  64-lane arrays were still verilating after 17 minutes with 2.3 GB. The
  raster is counted at 64 lanes through the top level, and the five group
  selections of the lane that differ only with 256 lanes are excluded.
- The Verilator build of the top-level testbench runs the smoke test on the
  default build in 9 min 24 s (``make test-top-verilator-smoke``) and on the
  64-lane build in 4 min 34 s, so neither is in ``make test``.

Weaknesses
----------

- The view of ``fakeregfile_128x64`` leaves 24 nm between each M4 pin and
  the macro's own supply straps. Without the macro snap and V4 blockage of
  ``syn/macro_snap.tcl`` the router left violations at these pins in every
  run, and with the blockage one cut spacing closer to the via outside the
  pin edge the binner kept 15. The blockage's place rests on the platform's
  34 nm V4 cut spacing, written into the script.
- The equivalence check, as the layout runs call it (``tools/``), gives no
  answer for any register that drives an asynchronous clear: its guard
  against pulses on clears finds no partner of that register in the RTL
  reference. It did so for a tree of reset release registers in the blend
  array and, on a 20-line design written to try it, for a two-stage reset
  synchronizer and for a plain register. No unit may therefore release a reset through a
  register, and the array's shell and output buffer, about 1.6 mm across,
  take their reset from the port in one clock. Only the rows, whose reset
  pins are data pins of black boxes to the check, take release registers.
- The rows of the blend array leave reset one clock after its shell. No job
  can reach the array that early, and no test starts one within a clock of
  reset.
- The release register's simulation model (``dgs_rst_stage``) masks the
  register with its reset input, which synthesis leaves out: in a two-state
  simulation a reset that is low from the first instant gives the register
  no falling edge, so without the mask it kept a random start value until
  the first clock, and 26 runs of ``make coverage`` stopped on a lane
  assertion in their first clock. The cell's clear holds the register low at
  once, and the gate-level reset run, which starts from unknown values,
  takes the netlist without the mask. The mask makes the rows' reset input
  logic in simulation, and Verilator's SYNCASYNCNET warning on it is waived
  (``rtl/lint/verilator.vlt``).
- In the clock of a job start or flush at the blend array's port, the
  output buffer may count a tile place that the controller's finish does
  not take, and the shell's flush register clears it two clocks later. Which
  top-level tests reach that clock was not traced.
- A terminated tile still evaluates up to 1 + floor(46 x Lanes/256) splats
  after the one that terminated its last pixel (47 at 256 lanes), as the
  interface note states. The window is the 45-clock path from the
  controller's intake through setup, the distribution tree and the lane's
  input register to the lane's done flag, and the row's and the controller's
  done registers. The port stage in front of the controller adds at least a
  clock between the port's handshake and the intake, and up to two tokens
  per stream that the port has taken and the discard window then drops. The
  output is unchanged and only time is lost. ``test-top-term-points`` checks
  the window through PERF_PAIRS of the whole job, so its variant 0 is checked
  as a sum over three tiles, and no variant of it fills the window (12 late
  pairs at most).
- A tile can terminate after its ``TokEnd`` was taken at the array's port
  and before the controller reads it. Splat fetch has then moved on and
  ignores the termination, which is correct by the argument in the array
  notes. The cover point ``cp_term_after_port_end`` counts it. At 256 lanes
  only ``test-top-term-port-end`` reaches it (write stalls hold the TokEnd in
  the port stage while the output buffer is full), and its output matches the
  model. Of the term and throughput tests at 256 lanes none reached it.
- Each port stage loads its head register when the controller reads it, and
  that enable is a gate net of about 300 loads per stream (282 to 300 in
  ``make synth-raster_shell``, commit 89f8c82), which the fan-out check
  leaves to layout. The path from the head registers through the
  controller's slot decision into that net is not among the 50 worst ends of
  that run's estimate, and has not been through layout.

- Netlist timing without buffering fails on nets that fan out to many macro
  pins (the sorter's prefetch ring address, the binner's write masks and
  counter sweep, the control unit's queue), and hold fails by up to 22 ps at
  macro inputs driven straight from registers (19.5 ps in ``make
  synth-project`` and 20.7 ps in ``make synth-tile_writer``, where the RAM
  wrappers' write registers drive them, commit 5ed0d76). The synthesis
  estimate, which includes repair, meets the clock in those runs.
  Layout repairs both in every unit run with macros, but at the macros'
  write data pins only with a margin or a repair after routing in the
  memory port, splat fetch, the sorter, the tile writer and the binner,
  where the router took back up to 17 ps.
- The lane row meets setup at WC with 34.1 ps to spare (``make pnr``,
  commit 1133734), the least of the runs that pass, and recovery with
  162.6 ps. The row gave 52.3 ps on commit c6d59d1, 38.8 ps on commit
  5ed0d76 and 5.2 ps on commit 92f845b.
- Every layout run counts its port delays from its own clock tree
  (``PNR_IO_TREE``), which assumes that the far register's clock arrives with
  the same latency as the reference pin, within the 50 ps of setup and 20 ps
  of hold uncertainty. No layout of the whole block has checked that. In the
  call of ``make pnr`` on commit 1133734 the tile writer took 40,808 hold
  buffers and the projection 20,683, most of them after the clock tree.
  Where they sit was not traced.
- Each layout run times its reset input as the reset synchronizer's output
  arriving 250 ps after the clock (1,040 ps at the lane row), for that
  register and the buffer tree across the block, and checks recovery and
  removal from there. No layout of the whole block checks that the
  synchronizer's tree reaches every unit within that budget, as for the
  other registered unit ports.
- The record read-back's output check excuses a change of the Gaussian
  count without a job start, which the sequencer makes when it loads a
  queued job that an ABORT then cancels, while the read-back still holds a
  pair of the stopped job. No test drives an ABORT in pass two with such a
  job queued, so the case is known from reading the RTL only.
- The sorter's run writer clears on the spill unit's kill at a termination,
  a one-clock pulse. Where a burst request is shown to the memory port in that
  clock, the bursts queued behind it are not dropped. A reading of the RTL
  found that they keep their beats in the ring and are written whole, to the
  addresses of the killed tile's runs. A later long tile's run writes queue
  behind them, and every sorter write carries the sorter's AXI ID, so they
  land in order, and the merge reads wait for the writer to go idle. By that
  reading only time is lost, and no test shows the case. Under a job flush
  the clear is a level, and the case does not arise.
- The SDC marks as registered only the unit ports listed in
  ``doc/timing.rst`` ("Constraints"), which give 250 ps in place of 600 ps.
  Ports that we did not trace to a register keep the pessimistic budget.
  ``make synth`` no longer checks on the netlist that a port marked as
  registered meets one register, so only the unit layout runs hold these
  ports to their budgets, and no layout of the whole block checks that the
  far side keeps within the rest of the clock.
- If the repair after routing undoes its last round, the DRC report of the
  run describes the undone round, not the design that was kept. In the
  binner's run the last round was kept.
- The control unit is proved equal to its routed netlist only with an x of
  the RTL taken as any value (``make pnr-ctrl``). The status FIFO and the
  queue's write beat no longer read past an end, but the reference still
  holds an x in the register port (``dgs_ctrl_axil``), where three valid
  flags are set in if and else-if branches that synthesis completes with an
  x. The same holds for splat fetch's item count. On commit 5ed0d76, with x
  kept free, the check gave no answer in 1,800 s.
- The RAM wrappers give the same result whatever a register file returns on
  a read of the row being written and whatever a single-port RAM's read data
  does during a write (``make test-ram`` runs old, new and unknown data). They
  still rely on two behaviours that the platform's files do not state. A
  register file must keep its read data while ``ren_in`` is low, also through
  later writes to that row, and bits outside the write mask must read
  correctly during a masked write of the same row, which the word-packed
  shapes (the binner's counters) use. Both must be checked against the real
  macros.
- The wrappers' own write, forward and hold registers add about 35,000 flops
  to the default build. A two-port wrapper whose user never reads a word in
  the clock after its write can leave out the forward (``Forward``), which an
  assertion then checks. Only the blend array's output buffer does so; the
  other units have not been checked for it.
- Macros hold unused bits. The binner's 341 macros leave 234,976 bits unused
  (``make synth-binner``, commit 114ce44), and the worst shape left is the
  binner's read-back buffer (531 words). ``doc/timing.rst`` gives the
  restructuring proposed for it, which is not made.
- The job queue writes an entry in three beats, which relies on the register
  port taking at least three clocks per write. Only assertions guard this,
  and its head register keeps a second copy of the job beside the
  sequencer's.
- Fetch alone reaches 0.975 beats per clock with its 256-beat read share
  against 0.981 with 192 (``make test-mem``), for a reason not found.
- The blend array's setup expands the quadratic around the pixel nearest the
  mean, which keeps a needle's thin-direction terms out of its own row or
  column. For a needle at an angle the quadratic terms still nearly cancel
  along the needle, and their binary32 rounding can move ``y`` by up to 0.03
  at the dilation bound, 15 pixels from the pivot. ``test-top-dilation`` and
  ``test-top-needles-det``, which hold such needles at the bound, give no
  RGBA8 channel beyond 1 LSB.
- Splat fetch: 4,370 of 59,090 fills on the measured scene take more than the
  320 clocks of run-ahead, the next tile's stream loses 11,145 lookup clocks
  to tag-bank write clashes with the current one, a lookup of a tile that
  terminates in the clock it resolves can still start a fill that nothing
  reads, and the first tile of the rate phase of ``test-splat`` waits 55
  clocks, for a reason not traced (``make perf-splat-idle``).
- The TILING register resets to a run-ahead cap of 192, while the
  specification's measured scene uses 320, which covers the fill latency of
  that scene with margin.
- The stop rule of the interface note bounds the number of memory
  handshakes after a stop point (7 AR and 6 AW), not their time. A request
  held in the memory port went out 39 clocks after the stop point of a fetch
  read error (``test-top-mem-error``, seed 5), so a stopped job's drain is
  bounded only by the testbench's watchdog.
- In the Verilator build ``$assertcontrol`` ignores its scope, so every
  assertion of the top-level model is off from the record rewrite of
  ``cov-run-top-internal`` and ``cov-run-top-internal-more`` until the job
  posts. In the simulator of ``make test`` only ``count_check`` is off.
- The specification gives no legal way to reach status INTERNAL, since both
  binner passes compute coverage in one block and software must leave the
  record arrays alone while a job runs. It does not say which count is
  compared (per tile, per band or per job), or where pass two may write keys
  beyond the counts of pass one. ``test-top-internal`` and
  ``test-top-internal-more`` rewrite the 2D records of view 1 between the
  passes, take keys away and add them, and check the status, the drain, the
  counters of pass one, that STAT_KEYS equals PERF_KEYS and lies below the
  rendered job's keys, and that no byte outside the job's objects is
  written. The binner's assertion
  ``count_check`` fires on these jobs and is turned off for them.
- The ports do not show when the design detects an error, so the rule that
  the first error detected sets the code is checked only with an ABORT
  written 16 clocks after the error response was taken
  (``test-top-abort-error``). A job that an ABORT meets before it starts
  leaves the counters unchanged, which ``test-top-abort-load`` sees at 2 of
  its 13 delays. ``test-top-abort-start`` has none on its seed.
- Only the wide job of ``test-binner`` (1440 pixels) reaches the third slot
  of a binner counter word and the last fill-state column. No top-level test
  does.
- The bind modules of the formal properties in ``dv/unit/sorter`` and
  ``dv/unit/mem`` hold three to five modules per file, so that each unit's
  file list takes one more line.
- Inside a lane row the registered flush clears the control pipeline from
  one register (505 pins). The row's ports are registered and the row is
  laid out alone, so that net stays inside the row.
- The blend array meets hold at the row inputs only through about 118,000
  hold buffers (``make pnr``, commit 5ed0d76). Clock tree synthesis already
  balances the shell's tree against the rows' insertion delay, which the
  row models carry, but gives the rows about 85% of it, and the rows ask
  about 430 ps of hold at BC.
- Every lane registers its inputs once more, so that a register of the row
  drives wires only, which adds 7,144 registers to a row (``make
  synth-raster_row``, 49,819 against 42,675) and about 114,000 to the
  default array.
- ``M49`` of the mutant table stands on the same line as ``M04`` with the
  same fault, because the draw found ``M04`` under its old line number.
  Both are killed by ``test-raster``.
- The second output bank is 73,728 bits of registers spread over the lanes,
  at most 1,152 bits per lane, outside the RAM wrappers.
- With 128 and 64 lanes a run of short tiles takes 18 and 20 clocks per tile
  instead of 16 (``make test-raster``).
- In the sorter, run write-back (about 1.05 to 1.13 clocks per key) and
  spill passes (one clock per key) use one merger, so a 524,288-key tile
  waits 1.06 to 1.60 million clocks for its first key (``make
  test-sorter-huge``). A second
  long tile waits for the spill area before its list is read.
- The memory port's read share for the sorter is 128 beats, below the 512
  beats of leaf prefetch that a merge from memory can ask for at its start.
- Splat fetch looks up the tile after next only once its stream has passed the
  current tile (287 of 510 tiles on the measured scene, ``make
  perf-splat-idle``). Its netlist has a hold slack of -5.7 ps at the fast
  corner with ideal clocks, from the queue pointers to the queue RAM address
  pins (``make synth-splat_fetch``), left to hold repair in layout.
- In pass two of the binner each pair of records holds the coverage input
  for as many clocks as its taller record needs, and the keys counter lags by
  a short backlog inside a band.
- The model decides SPILL only where SPILL_SIZE is clear of the gap between
  the needs of its two list bounds, and a SPILL boundary on a list that needs
  the doubled area is checked only in ``make model-selftest``. Lists above 16S
  are not run at the top level on the default build.
- The binary32 plane and FP16 tolerances are derived for a covariance
  eigenvalue of at least 0.3, a condition of at most 16 and means within 2^9
  pixels. Other pixels rely on the 0.1% allowance. At DILATION = 2^-10 the
  alpha budget is 1.1e-2 relative, mostly from the binary32 mean, and no
  test of the suite renders FP16 output at that dilation.
- The formal proofs run at small sizes, and those of the combining buffer,
  the read side, the reorder buffer, the merge core, the loader, the merger
  and the run writer are bounded (depths 9 to 37). The combining buffer's
  band end is reached only in ``binner_wcb_band_end``, on a band of one
  tile, at depth 19.
  The bounded proofs other than the reorder buffer's start every register
  and RAM word at zero (the merge core proof its data registers), so a fault
  that reads a word before it was written is outside them. ``mem_rd`` runs
  ``dgs_mem_rd`` at its one size, which has no size parameters, and the
  combining buffer proof fixes the two tiles' coordinates. See the formal
  section of the verification plan for what each proof leaves out.
- Synthesis estimates move by tens of picoseconds with small changes of the
  RTL: the 256-lane row's forward select path went from -5 to -163 to +16 ps
  over three versions of the lane, and the array shell's from +2 to -53 ps
  between runs of the same kind. The array shell alone reports a miss of
  53 ps in its summary (``make synth-raster_shell``, commit 5ed0d76), and
  the block's summary gives a larger miss than its worst listed path (-41
  against -34 ps). A late derate of 3% in synthesis did not keep the block's
  estimate from missing.
- The runs that keep equal registers apart (``SYN_KEEP_REGISTERS``) also keep
  registers that hold constants, which costs area and can add loads. Only the
  setup's conic terms were cut to their used width.
- A lane's colour product gives +0 for a slot that does not blend because the
  multiplier reads a zero exponent as zero, and the aligned adder's near path
  reads its operands from the align register because equal exponents leave
  them unshifted. Assertions (``SkipAddsZero``, ``NearUnshifted``) and the
  tests check both, and no proof does.
- The shape list of the RAM wrapper test (``make test-ram``) is kept by hand
  and must grow when a unit adds a wrapper shape.

Surviving mutants
-----------------

None.

Mutants waived as equivalent
----------------------------

Two live rows of the deliberate test bugs in ``dv/mutants/table.tsv``
survive their tests and are waived, because no test can tell them from the
design. Neither has been proved equivalent by an equivalence tool.

- ``M34``: the sorter run writer's fault flag resets to 1 instead of 0. It
  only gates run reads and run beats, no band can arrive before the first job
  start, and every job start clears it, so it reaches no output.
  ``dv/mutants/equiv.sh M34`` proves this on the mutated spill unit by
  induction, under the assumption that nothing but readies, terms and
  flushes reaches the unit before the first job start. The proof and a
  reading of the flags' fanout give the argument, and no equivalence tool
  compared the two netlists.

- ``M56``: a lane row's sum-drain shift enable resets to 1 instead of 0, so
  the lanes' sum banks shift once in the first clock after reset. The banks
  have no reset, the slot control is all zero in that clock, so no capture
  meets the shift, and the output buffer writes only rows of a drain, which
  starts only after a capture of every entry. The mutant's state after that
  clock is one that the design can power up in, so a test cannot kill it.
  An equivalence proof of the row fails at its chain output in that clock,
  and with the lanes as black boxes it leaves the 16 shift inputs unproven.
  No proof over the controller, the tree, the rows and the output buffer
  together was attempted.

Mutants awaiting a test or proof
--------------------------------

- ``M61``: the merge stage's pair-queue head, used only while no pair is
  queued, defaults to a lone run instead of a pair of full runs. It survives
  ``test-sorter``. It cannot be seen if the stage is empty while no pair is
  queued (no key in the run buffers or the core's heads, zero counts in the
  core), because then neither default lets the core fire or end a pair. The
  design asserts that (``empty_without_pair``), and SymbiYosys proves it by
  induction at 1, 2 and 4 groups per run (``make formal``, under 50 s each)
  and at 8 (``make formal-long``, 521 s alone). At 16 and 32 groups, where
  the run buffers sit in the RAM wrapper, a proof with the RAM's read data
  cut gave no answer in 15 and 20 minutes. ``dv/mutants/equiv_M61.sh``
  proves the empty stage at 1, 2 and 4 groups on both copies and then the
  stage and its mutant equal in lockstep at all six sizes, with the run
  buffers as stubs whose outputs are equal in both copies and the empty
  stage assumed (124 s). So the equivalence rests on the empty-stage proof,
  which the script lacks at 8 groups and which no run has at 16 and 32, and
  the script fails on that. Both waivers are taken (M34, M56), so the row
  stays listed here.

Mutants proved equivalent
-------------------------

``M53`` survives ``test-raster``, and ``make mutants`` passes it through its
proof ``dv/mutants/equiv_M53.sh``. The mutant resets the array controller's
capture hold register to 1. The hold registers are read only at slot phases
other than 0 and load at every phase-0 clock, and the phase resets to 0. The
script proves ``dgs_raster_ctrl`` and its mutant equal at 256, 128 and 64
lanes with the equivalence passes of Yosys, with the mutated register left
out of the pairing, so every output and every other register is compared.
It is not an eqy proof.

``M35`` survives ``test-front``, and ``make mutants`` passes it through its
proof ``dv/mutants/equiv_M35.sh``. The mutant widens the leaf test of the SH
adder tree from ``k < NumBasis`` to ``k <= NumBasis``. Both legal builds have
exactly ``NumBasis`` leaves (16 at ``ShDegreeMax`` 3, one at 0), so no leaf
index reaches ``NumBasis``. The script proves ``dgs_sh`` and its mutant
equal at both degrees with the equivalence passes of Yosys (``equiv_make``,
``equiv_simple``, ``equiv_induct``), with the submodules as black boxes. It
is not an eqy proof. eqy stops with "No matched IDs" on the black boxes, and
on the flattened module its partition step had not finished after 17
minutes.
