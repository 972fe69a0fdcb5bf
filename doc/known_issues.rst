Known issues
============

This is the one list of failing tests, missed targets and features not yet
built. A test named here runs in ``make test`` and is reported, and its
failure does not fail the target.

Failing tests
-------------

- ``test-top-planes``: with the expected-depth and transmittance planes both
  enabled, some tile rows of those planes are never written and the job hangs
  (the tile writer's request-count assertion fires first).

Mutants waived as equivalent
----------------------------

Two rows of the deliberate test bugs in ``dv/mutants/table.tsv`` survive their
test and are waived, each because no test can tell it from the design.

- ``M08``: splat fetch gives the lookup of a tile-start or tile-end token the
  item count instead of 0. That index is written into a cache line only by an
  item's lookup, so the value for other tokens is never used.
- ``M26``: the raster's tile-parity register resets to 1 instead of 0. Every
  job start sets it to 0 before the first splat, so the reset value is never
  used.
