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
     - intake and beat reservation, addresses and clipping, serializer, beat buffer, requests, responses, job done
   * - ``dgs_writer_format``
     - composition, expected depth and the RGBA8 and binary16 conversions for 16 pixels
   * - ``dgs_raster_delay``
     - datapath delay lines, shared with the blend array

Composition and formats
-----------------------

Per pixel the format pipeline computes, with the shared binary32 operators:

- colour ``C + T*background`` (multiply then add, rounded at each step)
- alpha ``(1 - T) + T*background_A``
- expected depth ``Dsum * rcp(1 - T)``, and 0 when ``T`` is exactly 1
- transmittance ``T`` unchanged.

RGBA8 clamps to [0, 1] and computes ``floor(v*255 + 0.5)`` exactly in fixed
point from the binary32 value (NaN gives 0). Binary16 goes through
``dgs_fp32_to_fp16`` without a clamp. The pipeline is 11 clocks long: add,
reciprocal and multiply for the depth, then two format registers, because the
RGBA8 scaling and its rounding do not fit one clock together.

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
and stride of the tile's view and ``y = 16*ty + row``. With bases and strides
that are multiples of the burst size (checked by the control unit), every
burst is aligned to its own size and none crosses 4 KB. The bursts of a row go
out in the order colour, depth, transmittance. Pixels with ``x`` at or beyond
the viewport width get zero byte strobes. Rows with ``y`` at or beyond the
height produce no burst.

Flow control
------------

A row takes as many clocks in the serializer as it has beats (1 to 4), so the
writer accepts at most one row per that many clocks. Because the format
pipeline cannot stall, a row is accepted only when the beats of every row in
flight and of this one fit the beat buffer. The serializer writes one beat per
clock into the buffer (a ``dgs_ram_1r1w`` of 32 x 577 bits) and pushes the
row's requests into a 32-entry request FIFO when the last beat of each burst
is written, so a request is raised only with its whole burst buffered. Beats
leave the buffer through a two-entry FIFO and are presented only for requests
that the port has already accepted.

By construction, the writer takes a row per clock with RGBA8 colour alone,
and a row per four clocks with all three planes and binary16 colour, which is
the rate of the write data port. These rates have not been measured yet.

Job end, flush and idle
-----------------------

``job_done_o`` is set when row 15 of the tile with ``tile.last`` has been
serialized, the buffers and the request FIFO are empty, and the count of
accepted requests without a response is zero. ``job_start_i`` clears it.

Under ``job_flush_i`` the writer takes and drops every row, raises no new
request, sends the beats of requests that the port has already accepted, and
then clears its buffers. It keeps counting responses, and ``idle_o`` rises
once nothing is buffered, in flight or outstanding.

Verification
------------

``make test-writer`` runs ``tb_writer``, a directed test at the client port.
The memory model accepts requests and beats with random ready, answers each
burst after 5 to 40 clocks and records every byte written. Three tiles in a
40 x 20 viewport cover a full tile, a tile clipped on the right (view 1) and a
tile clipped at the bottom. Pixel values include ``T = 1``, colour above 1 and
negative colour. Four jobs run back to back: RGBA8 with all planes, binary16
with all planes, RGBA8 colour only, and binary16 colour with transmittance.

The testbench checks burst alignment to the burst size, 4 KB crossings,
``last`` flags, beats only after their request, that no pixel outside the
viewport is written, that every pixel inside is written exactly once per
plane, the values (RGBA8 within 1 LSB, binary16 within 0.2% or 1.3e-4, depth
within 1e-5 relative of a float64 computation, transmittance bit-exact),
``job_done_o``, ``idle_o`` and one ``perf_tile_o`` per tile.

.. list-table::
   :header-rows: 1

   * - Job
     - Pixels checked
     - Mismatches
   * - RGBA8, depth, transmittance
     - 448
     - 0
   * - binary16, depth, transmittance
     - 448
     - 0
   * - RGBA8 colour only
     - 448
     - 0
   * - binary16, transmittance
     - 448
     - 0

The ``synth-tile_writer`` target of ``syn/syn.mk`` gives 350,249 cells (56,784
registers) and an area of 48,501 um2, and misses the 2.08 ns clock by 684 ps
in the layout estimate. The worst register paths, about 300 ps short, lie
inside the binary32 adders and multipliers of the format pipeline. The
writer's own logic is not among them. This is an open timing issue.

Not yet tested: a flush with requests outstanding, and write responses with
an error flag (they are counted like any other response).
