Interface
=========

Dubno-GSR has one clock, one reset and three ports: an AXI4-Lite subordinate
for registers, an AXI4 manager for all memory traffic and a level interrupt.
Software stages a job in registers, submits it to an 8-entry queue and reads
one status word per job from a status FIFO. This note gives everything seen at
the ports, registers and memory. The numerics behind the output values are in
:doc:`spec`. The C header ``include/dgs_regs.h`` holds the same offsets and
fields.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Function
   * - ``clk_i``
     - 1
     - in
     - the only clock, 480 MHz target
   * - ``rst_ni``
     - 1
     - in
     - asynchronous reset, active low
   * - ``s_axil_*``
     - 12-bit address, 32-bit data
     - sub
     - AXI4-Lite register port (AW, W, B, AR, R with PROT)
   * - ``m_axi_*``
     - 40-bit address, 512-bit data, 8-bit ID
     - man
     - AXI4 memory port (AW, W, B, AR, R; CACHE, PROT, no LOCK, QOS or USER)
   * - ``irq_o``
     - 1
     - out
     - level interrupt

Build parameters of ``dgs_top`` are ``Lanes`` (256, 128 or 64),
``SortEntries`` (4,096, 2,048 or 1,024) and ``ShDegreeMax`` (3 or 0). The
file lists ``rtl/dgs_<build>.f`` set them. None of them changes the output
values, except that a job asking for an SH degree above ``ShDegreeMax`` is
refused.

The sorter supports ``SortEntries`` of 128 to 4,096, a power of two. The
shipped builds and the top-level tests use 1,024 to 4,096, and the sorter
testbench also runs 128 (256 and 512 are not run). Any other value stops elaboration with a message
that gives the size, because below 128 entries the list read of a chunk
never ends (``make test-sorter-size-check``).

Memory port
~~~~~~~~~~~

- Every burst is INCR and aligned to its own size, so no burst crosses a
  4 KB boundary. Bursts have 1, 2, 4, 8 or 16 beats of 64 bytes
  (AxSIZE 6). Splat fetch also issues single 32-byte reads (ARSIZE 5,
  ARLEN 0) at 32-byte aligned addresses. Writes are always full-size beats,
  with byte strobes where only part of a beat is written.
- AxCACHE is 0011 and AxPROT is 000.
- Up to 128 reads and 32 writes are in flight. Read IDs are unique among reads
  in flight, and responses may return in any order across IDs. Write IDs may
  repeat.
- W beats follow AW order at up to one beat per clock.
- SLVERR or DECERR on any beat ends the job with status MEM after all
  outstanding transfers have completed. The data of such a beat is never used.
- A later job starts only after every write of the previous job has its
  response, so it sees all of that job's memory writes.
- Reads stay inside the job's objects, except that a read may cover the rest
  of the 64-byte line that holds an object's last byte.

Reset
-----

``rst_ni`` resets all control state. It is released inside the block through
a two-flop synchronizer. The AXI4-Lite ready signals are low from reset
assertion through the third rising edge of ``clk_i`` after ``rst_ni`` rises,
so the first transfer can be accepted at the fourth edge. No AXI4 valid signal
is high in that time. A reset in mid-traffic abandons outstanding
transactions, so the interconnect and the memory must be reset with the block.
The first access after reset completes normally. Registers take their reset
values, the queue and status FIFO are empty, and no job runs.

Registers
---------

Every register is 32 bits. Address bits 1:0 are ignored. A write changes only
the bytes whose strobe is set, and a command or write-one-to-clear bit acts
only when its byte's strobe is set.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x44475352
     - block identifier
   * - 0x004
     - BUILD
     - RO
     - build
     - lanes 8:0, sort entries 27:12, SH degree maximum 29:28
   * - 0x008
     - CMD
     - WO
     - 
     - bit 0 SUBMIT, bit 1 ABORT
   * - 0x00C
     - STATE
     - RO
     - 0
     - bit 0 a job runs, 7:4 jobs queued, 11:8 unread status words
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 job done, bit 1 submit refused
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - enables for IRQ_STATUS bits 1:0
   * - 0x018
     - ERR_STICKY
     - W1C
     - 0
     - bit 0 submit refused
   * - 0x01C
     - STAT_HEAD
     - RO
     - 0
     - oldest unread status word: valid 31, code 19:16, tag 15:0
   * - 0x020
     - STAT_KEYS
     - RO
     - 0
     - keys emitted by the job of STAT_HEAD
   * - 0x024
     - STAT_POP
     - WO
     - 
     - bit 0 removes the oldest status word
   * - 0x028
     - MEMERR_INFO
     - RO, bit 31 W1C
     - 0
     - valid 31, write 4, client 2:0
   * - 0x02C
     - MEMERR_ADDR_LO
     - RO
     - 0
     - address bits 31:0 of the first failed transfer
   * - 0x030
     - MEMERR_ADDR_HI
     - RO
     - 0
     - address bits 39:32
   * - 0x034
     - MEM_RD_WEIGHT
     - RW
     - 0x00014244
     - read weight of client c in bits 4c+3:4c
   * - 0x038
     - MEM_WR_WEIGHT
     - RW
     - 0x00041241
     - write weight of client c in bits 4c+3:4c
   * - 0x040-0x070
     - PERF_*
     - RO
     - 0
     - performance counters, see below
   * - 0x100-0x15C
     - job fields
     - RW
     - see below
     - staged job parameters
   * - 0x160-0x19C
     - PLANE(p, i)
     - RW
     - 0
     - cull plane p, coefficient i (nx, ny, nz, d), binary32
   * - 0x200-0x268, 0x280-0x2E8
     - view fields
     - RW
     - 0
     - staged parameters of view 0 and view 1

The clients of the memory port are numbered fetch 0, binner 1, sorter 2,
splat fetch 3 and tile writer 4. A weight of 0 acts as 1.

Job fields
~~~~~~~~~~

Floating-point fields are binary32. Addresses are 40 bits, split into a low
word and a high word whose bits 7:0 are used.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Contents
   * - 0x100
     - JOB_TAG
     - 0
     - tag 15:0, returned in the status word
   * - 0x104
     - JOB_CFG
     - 0x00000132
     - view count 1:0, FP32 records 2, FP16 output 3, SH degree 5:4,
       color plane 8, depth plane 9, transmittance plane 10, cull plane
       enables 15:12
   * - 0x108, 0x10C
     - SCENE_BASE
     - 0
     - address of Gaussian record 0
   * - 0x110
     - GAUSS_COUNT
     - 0
     - N, 1 to 524,288
   * - 0x114
     - VIEWPORT
     - 0
     - width 10:0, height 26:16, each 1 to 1,440
   * - 0x118-0x124
     - BG_R, BG_G, BG_B, BG_A
     - 0
     - background color
   * - 0x128
     - DILATION
     - 0.3
     - added to the 2D covariance diagonal, pixels squared
   * - 0x12C
     - K_SIGMA
     - 3.0
     - support radius in standard deviations
   * - 0x130
     - ALPHA_CAP
     - 0.99
     - upper limit of alpha
   * - 0x134
     - ALPHA_MIN
     - 1/255
     - smaller alphas are skipped
   * - 0x138
     - T_TERM
     - 1e-4
     - termination transmittance
   * - 0x13C
     - NEAR
     - 0.2
     - near plane, view-space z, above zero; other values give undefined
       output
   * - 0x140
     - GUARD
     - 256.0
     - guard band in pixels
   * - 0x144
     - TILING
     - 0x00C00400
     - band-height cap 7:0 (0 is off), strip height 15:8, run-ahead cap
       24:16 (0 acts as 1, above 510 as 510)
   * - 0x148, 0x14C
     - KEYBUF_BASE
     - 0
     - key buffer
   * - 0x150
     - KEYBUF_SIZE
     - 0
     - key buffer bytes, split into two halves
   * - 0x154, 0x158
     - SPILL_BASE
     - 0
     - sort spill area
   * - 0x15C
     - SPILL_SIZE
     - 0
     - spill area bytes

The reset value of JOB_CFG gives two views, FP16 records, RGBA8 output, SH
degree 3 and the color plane only. The per-view block of view v starts at
0x200 + 0x80*v.

.. list-table::
   :header-rows: 1

   * - Offset in block
     - Name
     - Contents
   * - 0x00-0x2C
     - MAT(r, c)
     - world-to-view matrix, 3x4, element 4r+c at 0x00 + 4(4r+c)
   * - 0x30, 0x34
     - FX, FY
     - focal lengths in pixels
   * - 0x38, 0x3C
     - CX, CY
     - principal point in pixels
   * - 0x40, 0x44
     - REC2D_BASE
     - 2D splat record array of the view
   * - 0x48, 0x4C, 0x50
     - COLOR_BASE, COLOR_STRIDE
     - color plane and its row stride in bytes
   * - 0x54, 0x58, 0x5C
     - DEPTH_BASE, DEPTH_STRIDE
     - expected-depth plane
   * - 0x60, 0x64, 0x68
     - TRANS_BASE, TRANS_STRIDE
     - transmittance plane

Access rules
~~~~~~~~~~~~

- Any offset not listed above, including 0x26C-0x27C, 0x2EC-0x2FC and every
  offset from 0x300, reads as 0 with SLVERR, and a write there is ignored with
  SLVERR.
- A write to a read-only register is ignored with SLVERR. A write-only
  register reads as 0 with OKAY.
- AW and W may arrive in either order or together. The write takes effect when
  both have been accepted, and B follows.
- The port handles one write and one read at a time, and the two directions
  are independent. Out of reset, AWREADY is low only while a write address is
  held or a B response waits, and WREADY only while write data is held or a B
  response waits. ARREADY is low only while a read waits for its R handshake.
  A waiting B response never holds ARREADY low, and a waiting R response never
  holds AWREADY or WREADY low.
- At any offset, a read whose AR handshake comes in or before the clock of a
  write's last AW or W handshake returns the values from before that write,
  and a later read the values after it.
- When an event sets an IRQ_STATUS or ERR_STICKY bit in the same cycle as a
  write clears it, the bit stays set.
- Read-write registers hold all 32 bits and read back what was written. Bits
  that a field does not use are ignored by the job.
- Staging registers keep their values after a submit, so the next job needs
  only the fields that change. Writing them never affects a queued or running
  job.

Job queue and status
--------------------

A write of CMD with bit 0 set copies every staging register into the job
queue. The submit is accepted only while the queued jobs, the running job and
the unread status words number fewer than nine. Otherwise the job is not
queued and ERR_STICKY bit 0 and IRQ_STATUS bit 1 are set. Because every job
posts exactly one status word and the status FIFO has nine entries, no status
word is ever lost.

Jobs run one at a time in submit order. The next job starts once the previous
one has posted its status word. A starting job is validated first. An invalid
job posts PARAM at once and accesses no memory. A job is invalid when:

- the view count is not 1 or 2;
- the SH degree is above the build's maximum, or above 1 with FP32 records;
- the width or height is 0 or above 1,440;
- GAUSS_COUNT is 0 or above 524,288;
- SCENE_BASE is not a multiple of 64;
- REC2D_BASE of a used view is not a multiple of 1,024;
- KEYBUF_BASE is not a multiple of 256, or KEYBUF_SIZE is 0 or not a
  multiple of 512;
- SPILL_BASE is not a multiple of 64, or SPILL_SIZE is 0 or not a multiple
  of 64;
- for a used view and an enabled plane, the base or stride is not a multiple
  of 64 (128 for the color plane with FP16 output), or the stride is below
  ceil(width/16) x 64 bytes (x 128 for the color plane with FP16 output);
- the strip height is 0;
- DILATION is not a finite binary32 value of at least 2^-10 (0x3A80_0000).
  Every eigenvalue of a projected covariance is at least the dilation, so the
  bound keeps the largest conic coefficient below 2^10. The blend lanes
  evaluate the quadratic in fixed point scaled to that coefficient, and the
  bound keeps their rounding within the error budget of the specification's
  accuracy targets, which also says which pixels of a job below the default
  dilation fall to the targets' allowance.

Each job posts one status word when it ends. STAT_HEAD and STAT_KEYS show the
oldest unread word and have no read side effect. STAT_HEAD reads 0 when the
FIFO is empty. A write of 1 to STAT_POP bit 0 removes the oldest word, and has
no effect on an empty FIFO. Posting a word sets IRQ_STATUS bit 0.

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Meaning
   * - 0
     - OK
     - the job completed
   * - 1
     - PARAM
     - invalid job fields, nothing was accessed
   * - 2
     - MEM
     - a transfer returned SLVERR or DECERR
   * - 3
     - KEYBUF
     - one tile row, or its tile table, does not fit a key-buffer half; no
       output plane was written
   * - 4
     - SPILL
     - the spill area is smaller than a long tile list needs (see the block
       specification, Long lists)
   * - 5
     - INTERNAL
     - the binner's pass-two count differed from pass one
   * - 6
     - ABORTED
     - the job was aborted while running or queued

Codes 7 to 15 are never posted.

When several errors meet in one job, the first one detected sets the code. An
ABORT changes the code only of a job that has no error yet. Output planes of a
job that did not end with OK are partly written.

Stopping a job
~~~~~~~~~~~~~~

An error or an ABORT stops the running job at a stop point. From the stop
point on, no unit makes a new memory request. Requests already queued in the
memory port still go out, and so do those that fetch, the binner's record
read-back and the sorter (reads), and the sorter and the tile writer (writes),
have offered to it. Splat fetch and the binner's writes withdraw theirs. In
and after the clock of the stop point at most 7 AR handshakes and 6 AW
handshakes of the job therefore take place. The job then waits for every beat
and response of the transfers in flight and posts its status word. Nothing is
issued for the job after the post. The stop point is:

- for ABORT, the first clock in which BVALID is high for the CMD write;
- for MEM, the fourth clock after the handshake of the failing R beat or B
  response;
- for KEYBUF, SPILL and INTERNAL, the clock in which the block detects the
  error, which is not seen at the ports.

The limits come from the memory port, whose read and write sides each hold up
to four granted requests, and from the units that may hold one offered request
each (fetch, binner and sorter for reads, sorter and tile writer for writes).
The limits hold under any latency and backpressure of the memory. The time of
these late requests has no bound in clocks, because they wait for room under
the memory port's limits of reads and writes in flight and for ARREADY and
AWREADY.

Abort
~~~~~

A write of CMD with bit 1 set aborts the running job and every job queued at
the time of the write. The running job stops as given under `Stopping a job`_
and posts ABORTED, and then each queued job posts ABORTED in queue order. A job
that has been taken from the queue but not yet started posts ABORTED without
accessing memory. A write with both bits set performs the abort and ignores the
submit bit. A submit written after the abort is queued normally and is not
cancelled. An ABORT with nothing running or queued has no effect.

Interrupt
~~~~~~~~~

``irq_o`` is high while an IRQ_STATUS bit and its IRQ_ENABLE bit are both
set. It is a level and falls when software clears the status bits or the
enables.

Memory error capture
~~~~~~~~~~~~~~~~~~~~

MEMERR_INFO, MEMERR_ADDR_LO and MEMERR_ADDR_HI capture a transfer that
returned SLVERR or DECERR while MEMERR_INFO bit 31 is clear: the client, read
or write, and the request address of the burst. Capture sets bit 31, and the
three registers then hold until software clears bit 31 by writing 1 to it.
The clear takes effect at once, also in the middle of a job, so the next
failed transfer of the same job, or of any later job, is captured. A failed
transfer whose R or B handshake comes in or after the clock of the clearing
write's last AW or W handshake is captured, and one up to two clocks earlier
may be. When a read beat and a write response fail in the same clock, the
write is captured. The status word of a job is not changed by the capture
registers.

Performance counters
~~~~~~~~~~~~~~~~~~~~

The counters are 32 bits and wrap. They clear at each job start, count while
the job runs and hold their values from the status post until the next job
starts. A job that ends with an error or ABORTED counts up to its status post,
including the clocks in which it drains its transfers. A job that posts PARAM,
or ABORTED before it started, never starts, so it leaves the counters with the
values of the last job that ran.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x040
     - CYCLES
     - clocks from job start to the status post
   * - 0x044
     - PASS1_CYCLES
     - clocks of pass one
   * - 0x048
     - PROJECTED
     - Gaussian-views leaving projection, culled or not
   * - 0x04C
     - CULLED
     - culled Gaussian-views
   * - 0x050
     - NONFINITE
     - records with a non-finite used field
   * - 0x054
     - KEYS
     - keys emitted by the binner
   * - 0x058
     - BANDS
     - bands
   * - 0x05C
     - WORK_CYCLES
     - clocks in which the blend array's current tile had splats left to take
   * - 0x060
     - ACCEPT_CYCLES
     - clocks in which the blend array took a new splat
   * - 0x064
     - PAIRS
     - splat-tile pairs evaluated
   * - 0x068
     - TERMINATED
     - tiles that terminated early
   * - 0x06C
     - GATHER_READS
     - 32-byte record reads by splat fetch
   * - 0x070
     - TILES
     - tiles finished by the tile writer, also when no plane is enabled

Only PROJECTED, CULLED, NONFINITE and TILES have values that a model of the
specification predicts exactly, and only for a job that ends with OK. KEYS is
at least the number of keys of the exact coverage, because coverage is
conservative. The others measure the implementation.

STAT_KEYS is the KEYS count of its job at the status post, and equals the
KEYS counter read between the post and the next job start. For a job that ends with an error or
ABORTED it counts the keys emitted before the job stopped, which for INTERNAL
are the keys of pass two up to the stop, not the count of pass one. A job that
never started has STAT_KEYS 0.

PAIRS also counts splats that the blend array evaluates after a tile has
terminated. The termination pulse comes 47 clocks after the array's controller
takes the terminating splat: 23 clocks of setup, 5 clocks of distribution (the
broadcast copy, the row products, two row rebase registers and the row's input
register), the lane's input register and 16 lane stages to the lane's done
flag, the row's done register and the controller's termination register. The
controller takes each splat from a register stage at the array's port, at
least one clock after the splat's handshake there. Rows sample their flags at
the last phase of a slot, so with 128 and 64 lanes the pulse comes 48 and 50
clocks after the slot. A terminated tile therefore evaluates at most 1 +
floor(46 x Lanes/256) splats after the splat at which its last pixel
terminated (47 with 256 lanes, 24 with 128 and 12 with 64), and drops the rest
of its list without
evaluating it. These splats leave the output unchanged.

Memory formats
--------------

Byte order is little-endian everywhere. The Gaussian record, the 2D splat
record, the key and the key buffer are given in :doc:`spec`.

.. list-table::
   :header-rows: 1

   * - Object
     - Address
     - Size
   * - Gaussian record g
     - SCENE_BASE + 128g
     - 128 bytes
   * - 2D record of Gaussian g, view v
     - REC2D_BASE(v) + 32g
     - 32 bytes
   * - key-buffer half h
     - KEYBUF_BASE + h x KEYBUF_SIZE/2
     - KEYBUF_SIZE/2 bytes
   * - pixel (x, y) of a plane of view v
     - BASE(v) + y x STRIDE(v) + x x bytes per pixel
     - see below

.. list-table::
   :header-rows: 1

   * - Plane
     - Bytes per pixel
     - Contents
   * - color, RGBA8
     - 4
     - R, G, B, A bytes in that order
   * - color, FP16
     - 8
     - R, G, B, A binary16
   * - expected depth
     - 4
     - binary32
   * - transmittance
     - 4
     - binary32

Only pixels inside the viewport are written. Other bytes of a plane, including
the padding at the end of each row, are left untouched. The block writes each
tile row of a plane as one burst with byte strobes for the pixels outside the
viewport.

The 2D record arrays, the key buffer and the spill area are scratch that the
block writes and reads during a job. Software must not access them while the
job runs, and their contents after the job are not specified.

Where requests meet
-------------------

- Jobs never overlap, and a job starts after every write of the previous one
  has its response.
- Within a job every pixel of an enabled plane is written exactly once. The
  order of the tile writes is free.
- Two views, or two planes, that overlap in memory give undefined output.
- A plane that overlaps the scene records, a record array, the key buffer or
  the spill area gives undefined output.
- A register read against a write, an event against a clear of the same
  status bit, SUBMIT together with ABORT, and a failed transfer against a
  clear of MEMERR_INFO are covered under `Access rules`_, `Abort`_ and
  `Memory error capture`_.
