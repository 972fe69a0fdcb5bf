Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and known weaknesses. A test named under "Failing tests" runs in ``make test``
and is reported there, and its failure does not fail the target.

Failing tests
-------------

None at present.

Missed targets
--------------

- Blend accept rate on the measured scene: 0.896 against at least 0.90
  (``test-top-throughput``). About 12,000 work cycles are still lost with the
  current tile's first entry waiting for its record fill. Two rounds of
  changes to splat fetch have been made, and the miss is kept at its best
  figure.
- Job cycles on the measured scene: 201,515 against 1.2 x (pairs +
  projections) = 193,924 (``test-top-throughput``). It follows mostly from the
  accept rate and from the exposed scatter of view 0.
- Timing of the projection at 480 MHz: the synthesis estimate misses by
  211 ps (``make synth-project``) on paths from job fields into the first
  adder and multiplier stages. A registered copy of the job fields was tried,
  and the estimate still missed by 207 ps, now from the floor of the
  eigenvalue discriminant into the seed lookup of the reciprocal square root,
  so the copy was not kept.
- Timing margins elsewhere: the tile writer's estimate misses by 39 ps while
  its netlist timing passes with 110 ps (``make synth-tile_writer``), the
  binner's estimate misses by 57 ps while its netlist timing passes with
  122 ps (``make synth-binner``), and splat fetch meets the estimate with no
  margin (``make synth-splat_fetch``).

Not built or not run
--------------------

- Lists longer than the build's sort entries: the run write-back, the merge
  from memory runs, the spill passes and status SPILL. Such a job ends with
  status LISTCAP. Design-review row R7 and second-review case S2 cannot occur
  until this is built.
- Mapping of the RAM wrappers to the PDK's macros. The wrappers hold
  behavioural arrays, so synthesis treats them as black boxes.
- Whole-block synthesis at full size, layout of the whole block, equivalence
  of any netlist with the RTL, and the gate-level run from unknown state.
- The coverage and formal targets (line and branch coverage in Verilator and
  SymbiYosys proofs of sort order and exactly-once delivery).
- The scatter-rate run at 1440 x 1440 in random and Morton order (review row
  R14).

Weaknesses
----------

- The blend array's output banks (two banks of 73,728 bits) are flops outside
  the RAM wrappers, above the project's 4,096-bit limit for flop arrays.
- Several RAM wrappers have depths that are not powers of two (160, 192,
  1,080, 2,160 and the 9-entry status FIFO), so synthesis lint warns that a
  read past the end is undefined. Assertions check every address in
  simulation.
- Pass two of the binner reads one record per clock where the plan asks for
  two, so the scatter of view 0 takes about 24,600 cycles.
- The write-combining buffer is direct mapped per bank. On wide views in
  random storage order the scatter falls to about 0.67 keys per clock.
- Setup works in binary32, so a long thin splat evaluated far from its center
  loses some precision. A splat whose scale needs an exponent above 22, or a
  tile more than 2^13 pixels from the splat's center, is skipped for that
  tile.
- A tile needs a free output bank to finish, so a long run of tiles shorter
  than about 30 clocks each stalls the array.
- In the sorter, a list that needs merge passes holds up the loading of the
  tiles behind it, and the merger's leaf refill uses a fixed priority that has
  not been shown to be free of starvation.
- The control unit's memory-error capture sees only the first error of each
  job, so clearing MEMERR_INFO in the middle of a job arms it for the next job.
- The top-level testbench compares the depth and transmittance planes after
  rounding both sides to binary16, because the specification gives no
  tolerance for those binary32 planes.
- The Verilator build of the top-level testbench finished for the 64-lane
  build only. The 256-lane build did not finish compiling in 30 minutes.

Surviving mutants
-----------------

- ``M01``: in the sorter's merge pass, a scratch read that is requested but
  not granted is counted as pending. No test makes a merge pass lose a
  scratch bank to a stream read, so ``test-sorter``, ``test-top-random-mem``,
  ``test-top-term-merge-passes`` and ``test-top-sort2048`` all pass with it.
  A directed sorter case with that contention is needed. It has not been
  shown to be equivalent, and it is not waived.

Mutants waived as equivalent
----------------------------

One row of the deliberate test bugs in ``dv/mutants/table.tsv`` survives its
test and is waived, because no test can tell it from the design.

- ``M26``: the raster's tile-parity register resets to 1 instead of 0. Every
  job start sets it to 0 before the first splat, so the reset value is never
  used.
