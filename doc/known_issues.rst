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
