Tile writer
===========

``dgs_tile_writer`` takes the 16 ``pix_row_t`` rows of each tile from the
blend array, composites them over the job's background, converts them to the
output formats and writes every enabled plane as one burst per tile row. A row
passes a fixed-latency binary32 pipeline, is cut into beats by a serializer
and waits in a 32-beat buffer until the memory port takes it. The writer never
waits for write responses per tile. It counts them and raises ``job_done_o``
once the final tile is written and every response of the job is back.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``dgs_tile_writer``
     - job field copies, intake and beat reservation, addresses and clipping, serializer, beat buffer, requests, responses, job done
   * - ``dgs_writer_format``
     - composition, expected depth and the RGBA8 and binary16 conversions for 16 pixels
   * - ``dgs_delay``
     - datapath delay lines, shared with the blend array

The job fields that the writer uses (background, view bases and strides,
viewport, format and plane enables) are copied into local registers every
clock. The job is held from ``job_start_i`` to its end, so the copies and
the row shape derived from them are exact two clocks later. Intake stays
closed in the clock of ``job_start_i`` and the two after it. The copies keep the input port away from the operator inputs and the
wide beat multiplexers.

Composition and formats
-----------------------

Per pixel the format pipeline computes, with the shared binary32 operators:

- colour ``C + T*background`` (multiply then add, rounded at each step)
- alpha ``(1 - T) + T*background_A``
- expected depth ``Dsum * rcp(1 - T)``, and 0 when ``T`` is exactly 1
- transmittance ``T`` unchanged.

RGBA8 clamps to [0, 1] and computes ``floor(v*255 + 0.5)`` exactly in fixed
point from the binary32 value (NaN gives 0). Binary16 goes through
``dgs_fp32_to_fp16`` without a clamp. The pipeline is 14 clocks long:

- an input register per pixel, holding the pixel, its own copy of the
  background and a copy of the transmittance for each of the five operators
  that read it
- add, reciprocal and multiply for the depth (``DepthLat`` = 3 + 5 + 3 = 11
  clocks), with the reciprocal on the multiplier's a side
- two format registers, because the RGBA8 scaling and its rounding do not fit
  one clock together.

Every adder of the pipeline uses the align stage and every multiplier the
split stage of the shared operators. That covers the colour multiply-adds,
the ``1 - T`` and alpha adders, the ``T*background_A`` product and the depth
product. The first stages of the ``1 - T`` adder, behind a transmittance
copy, and of the multipliers, behind a background copy, were the latest paths
of the writer. Colour and alpha are ready 6 clocks after the input register
and wait in delay lines for the depth. The ``T*background_A`` product takes as long as
``1 - T`` and meets it at the alpha adder without a delay.

The writer sets ``PortLat`` of ``dgs_writer_format`` to its own
``FormatLat``, and an elaboration check stops the build if that differs from
the operators' ``Latency`` plus the three registers.

Every operator input comes straight from a register that feeds one pixel
only.

Bursts and addresses
--------------------

.. list-table::
   :header-rows: 1

   * - Plane
     - Bytes per pixel
     - Row burst
     - Byte layout of pixel ``c``
   * - colour, RGBA8
     - 4
     - 64 B, 1 beat
     - R, G, B, A at ``4c``
   * - colour, binary16
     - 8
     - 128 B, 2 beats
     - R, G, B, A halves at ``8c`` of the row
   * - expected depth
     - 4
     - 64 B, 1 beat
     - binary32 at ``4c``
   * - transmittance
     - 4
     - 64 B, 1 beat
     - binary32 at ``4c``

A row's address in a plane is ``base + y*stride + 16*tx*bytes``, with the base
and stride of the tile's view and ``y = 16*ty + row``. The stride product and
the column offset take one clock, and the base is added in the next two, the
low 20 bits with their carry first. With bases and strides
that are multiples of the burst size (checked by the control unit), every
burst is aligned to its own size and none crosses 4 KB. The bursts of a row go
out in the order colour, depth, transmittance. Pixels with ``x`` at or beyond
the viewport width get zero byte strobes. Rows with ``y`` at or beyond the
height produce no burst.

Flow control
------------

A row takes as many clocks in the serializer as it has beats (1 to 4), so the
writer accepts at most one row per that many clocks. Because the format
pipeline cannot stall, a row is accepted only when its beats fit the 32 beats
of reservation. A beat holds its reservation from intake until the port takes
it, so the beat buffer, the read in flight and the output FIFO together never
hold more than 32 beats. ``pix_ready_o`` does not depend on ``pix_valid_i``.

The serializer writes one beat per clock into the buffer (a ``dgs_ram_1r1w``
of 32 x 577 bits) and pushes the row's requests into a 32-entry request FIFO
when the last beat of each burst is written, so a request is raised only with
its whole burst buffered. A queued request has all its beats unsent, so the
reservation also bounds the queued requests by 32 and the request FIFO cannot
overflow, however long the port holds requests back. Beats leave the buffer
through a four-entry FIFO and are presented only for requests that the port
has already accepted. A buffer read is counted against the FIFO entries that
are free two clocks later, so at least three entries are needed for a beat
per clock. Four are used because the count check of ``dgs_fifo`` is constant
at a depth of three and fails lint.

With a port that never stalls, ``make test-writer`` measured these intake
rates over 128 rows (the ``rate`` lines of its log):

.. list-table::
   :header-rows: 1

   * - Planes
     - Clocks for 128 rows
     - Clocks per row
   * - RGBA8 colour
     - 129
     - 1
   * - binary16 colour
     - 255
     - 2
   * - RGBA8, depth, transmittance
     - 382
     - 3
   * - binary16, depth, transmittance
     - 509
     - 4

Job end, flush and idle
-----------------------

``job_done_o`` is set when row 15 of the tile with ``tile.last`` has been
serialized, the buffers and the request FIFO are empty, and the count of
accepted requests without a response is zero. ``job_start_i`` clears it.

Under ``job_flush_i`` the writer takes and drops every row, raises no new
request, sends the beats of requests that the port has already accepted, and
then clears its buffers and the request FIFO. A request that the port saw
before the flush and has not taken stays valid until it is taken, as the
stop rule of the interface note expects of the tile writer, and its beats go
out like those of the others. It forgets that the final tile
was seen, so ``job_done_o`` stays low for the flushed job. It keeps counting
responses, and ``idle_o`` rises once nothing is buffered, in flight or
outstanding.

A response with ``mem_wr_resp_err_i`` set is counted like any other. The
memory port reports the error to the control unit, which then flushes the job.

Verification
------------

``make test-writer`` runs ``tb_writer``, a directed test at the client port.
The memory model accepts requests and beats with a random ready, keeps at most
a set number of writes in flight, answers each burst in order after a random
delay counted from its last beat, and records every byte written. Eight tiles
in a 40 x 20 viewport cover full tiles and tiles clipped on the right, at the
bottom and on both sides, in both views. Pixel values include ``T = 1``,
colour above 1 and negative colour.

.. list-table::
   :header-rows: 1

   * - Case
     - Port behaviour
     - Jobs
   * - formats and planes
     - request ready 60%, beat ready 70%, responses after 5 to 40 clocks, 32 writes in flight
     - RGBA8 with all planes, binary16 with all planes, RGBA8 colour only, binary16 colour with transmittance
   * - backpressure
     - 4 writes in flight, responses after 20 to 80 clocks, beat ready 50%
     - RGBA8 with all planes, binary16 with all planes, depth and transmittance only
   * - error responses
     - as formats, with 30% of responses flagged
     - RGBA8 with all planes
   * - rate
     - ready always, responses after 5 to 10 clocks
     - the four plane sets of the rate table
   * - flush
     - backpressure, and once with flagged responses
     - flush after 12, 70 and 40 rows, then a normal job

For every completed job the testbench checks burst alignment to the burst
size, 4 KB crossings, ``last`` flags, beats only after their request, that no
colour pixel outside the viewport is written and none at all when colour is
disabled, that every colour pixel inside is written exactly once, the values
of every enabled plane (RGBA8 within 1 LSB, binary16 within 0.2% or 1.3e-4,
depth within 1e-5 relative of a float64 computation, transmittance bit-exact),
``job_done_o``, ``idle_o`` and one ``perf_tile_o`` per tile. The rate jobs
fail if 128 rows take more than ``127 * n + 1`` clocks for ``n`` beats per
row.

A job whose responses carry the error flag must complete like any other, with
the same checks. The flush is raised while a burst has been accepted and not
fully sent, a sent burst waits for its response and another request waits for
the port. The testbench then checks that no request but the waiting one is
accepted under the flush, that every accepted burst gets all its beats, that rows are taken while
the flush is high, that ``job_done_o`` stays low, and that ``idle_o`` does not
rise before the last response has returned.

The backpressure case fails on the writer without the reservation of beats
until they are sent (request FIFO overflow, wrong data and a watchdog), and
the rate case fails with a two-entry output FIFO. Both were run on copies of
the design.

Synthesis
---------

The ``synth-tile_writer`` target of ``syn/syn.mk`` gave these results. The
first three rows were synthesized with black-box RAM wrappers, the others
with the beat buffer built from the platform's register file macros. Netlist
timing uses ideal clocks, setup at the slow corner and hold at the fast one.

.. list-table::
   :header-rows: 1

   * - Design
     - Cells
     - Registers
     - Layout estimate
     - Netlist setup slack
     - Netlist hold slack
   * - job fields taken from the port
     - 350,249
     - 56,784
     - misses 2.08 ns by 684 ps
     - -588 ps
     - not recorded
   * - local job copies, one background copy per four pixels
     - 357,680
     - 58,957
     - misses 2.08 ns by 39 ps
     - +110 ps
     - not recorded
   * - input register per pixel with its own background copy, reciprocal into the multiplier's a side
     - 368,545
     - 63,705
     - misses 2.08 ns by 90 ps
     - +95 ps
     - -9 ps
   * - the same design, run again with macros
     - 370,279
     - 63,705
     - misses 2.08 ns by 67 ps
     - +77 ps
     - -9.1 ps
   * - adder aligning both operands before the compare
     - 364,946
     - 63,705
     - misses 2.08 ns by 93 ps
     - +83 ps
     - -9.1 ps
   * - a transmittance register per reader, beat buffer writes registered in the RAM wrapper
     - 372,415
     - 67,330
     - misses 2.08 ns by 85 ps
     - +112 ps
     - -20.7 ps

With the job fields taken from the port, a path from the background input
into the multipliers missed the clock by far, and synthesis relaxed the whole
clock, which left the paths inside the operators short as well. A single
local copy of the background still missed by about 200 ps, because each of
its bits fed the multipliers of all 16 pixels. With four kept copies the worst
paths of the layout estimate (39 ps short and less) ran from a background
copy, from the row register and from a reciprocal output into the first stage
of a multiplier.

Each pixel now has an input register, so no register feeds more than one
pixel's operators. A register between the reciprocal and the depth multiplier
was tried first. Synthesis built that multiplier's first stage as a ripple
chain, the estimate missed by 525 ps, and the register was taken out again.

The same design missed the estimate by 90 ps in one run and by 67 ps in the
next, so differences of a few tens of picoseconds between runs are not
significant. In the 67 ps run the latest path ran from the ``1 - T`` adder
into the alpha adder's first stage. After the adder was reorganized it ran
from the transmittance field of the pixel register, whose bits drive four
multipliers and an adder through a buffer tree, into the ``1 - T`` adder.
With a kept transmittance copy for each of these readers it runs from a
background copy into the first stage of a colour multiplier. The first
stages of the multipliers and adders are all within a few tens of
picoseconds of the worst path, because synthesis trades the time left over
for area, so no single path is left to shorten. The timing of 480 MHz is
therefore still open, and the best estimate with macros is the 67 ps miss
of the design before these changes. Every row of the table predates the align
and split stages. The runs with them are reported in ``doc/timing.rst`` and
``doc/known_issues.rst``.

The beat buffer's wrapper now registers its writes (see the RAM wrappers in
``doc/timing.rst``), so the serializer's multiplexer no longer reaches the
macro pins in the same clock. Hold at the fast corner fails at those pins,
now by 20.7 ps, because the wrapper's write register drives them through one
inverter (49 ps against the 70 ps of the macro's hold time and the hold
uncertainty). Neither registering the inputs nor splitting the stage can
lengthen that path, so hold at the macro pins is left to the hold buffers of
layout, which has not been run for this unit.
