Memory port
===========

``dgs_mem_port`` is the single AXI4 512-bit manager of the block. It serves
five clients (fetch 0, binner 1, sorter 2, splat fetch 3, tile writer 4)
through the client port described in :doc:`../interface`, with separate read
and write sides that share nothing but the error capture and the idle flag.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``dgs_mem_port``
     - AXI attributes, failed-transfer report, idle
   * - ``dgs_mem_rd``
     - read arbitration, ID pool and ID table, AR queue, R pipeline
   * - ``dgs_mem_rob``
     - one client's share of the read reorder buffer, drained in request
       order
   * - ``dgs_mem_wr``
     - write arbitration, AW queue, W order, response routing, outstanding
       counts
   * - ``dgs_mem_arb``
     - weighted round robin, one instance for reads and one for writes

Read side
---------

A read request is accepted in the cycle it is granted. A client is eligible
when its request is valid, its share has room for all beats of the request,
an ID is free and the four-entry AR queue has room, counting a request in the
issue stage. In the grant clock the port takes the lowest free ID (a tree
search of the 128-bit free vector) and reserves len+1 beats at the allocation
pointer of the client's share. One clock later the issue stage:

- writes the client, the first reserved slot and the length into the ID
  table (flops, 128 entries);
- writes the request address into a 128 x 40-bit RAM, read back only for
  error capture;
- pushes the AR into the queue that drives the AR channel.

The issue stage keeps the fanout of the table writes off the path from the
client's request through the arbiter. Every client's request and allocation
slot are registered in each clock, and the issue stage selects the granted
client's pair behind those registers, so that the grant reaches only a
one-hot register in its clock and not the request data.

RREADY is high outside reset, because every beat that can arrive already has
a slot. An R beat is registered, then the ID table gives the client and the slot of
that ID's next beat, and the beat is written into the client's share one clock
later. The ID table keeps a beat count per ID, so read data may interleave
across IDs beat by beat. The last beat of a request frees its ID. ``last`` sent
to the client comes from the stored length, and an assertion checks it against
RLAST.

Each share is a ring with a filled bit per slot. The 512 data bits of a beat
are kept in one ``dgs_ram_1r1w`` and its ``last`` and ``err`` bits in a
second one of 2 bits, which stays in flops, so that the data RAM fills whole
register files. The drain pointer reads its slot as soon as the slot is filled and the two-entry
output FIFO has room counting the beat in the RAM read, which gives one beat
per clock to a client that keeps its ready high. A share frees a slot when the
beat leaves the RAM, so free space never depends on another client.

Shares
~~~~~~

A reservation is held from the grant until its last beat leaves the RAM, that
is about 150 cycles of memory latency, 8 cycles of the port's own pipeline
and, for a burst, its own length. A client that wants B beats per clock needs
a share of about B x (158 + burst length) beats.

.. list-table::
   :header-rows: 1

   * - Client
     - Beats
     - Reason
   * - fetch
     - 256
     - one beat per clock in pass one with 16-beat bursts, 158 + 16 = 174,
       rounded up to whole register files
   * - binner
     - 256
     - pass-two read-back, up to one beat per clock, shares the bus with the
       back end, 174 rounded up to whole register files
   * - sorter
     - 128
     - list reads (K/8 beats per band) one tile ahead, and 16 runs x 4 beats
       of prefetch during an external merge
   * - splat fetch
     - 128
     - single narrow reads, up to one per clock, held about 158 cycles each
       but never more than the 128 IDs in flight
   * - tile writer
     - 0
     - no reads
   * - total
     - 768
     -

Every depth is a whole number of 128-word register files, so the data RAMs
take 16, 16, 8 and 8 macros. A depth between two of those steps costs the
macros of the larger one, so fetch and binner take 256 beats rather than 192
and 160. Splat fetch holds one beat per ID, and the ID pool caps it at 128
reads in flight whatever its share, so its share is 128 beats. Note that the
sorter's share and the ID pool are unchanged, so no client can hold more IDs
than before.

With 16-beat bursts ``make test-mem`` measured 0.92 beats per clock for fetch
alone with 160 beats, 0.981 with 192 and 0.975 with 256.

Because each client reserves before it issues, a client that stops taking
data fills only its own share and then is no longer eligible. The other
clients keep their shares, IDs free up as beats land, and the arbiter skips
the blocked client.

Write side
----------

A client raises a write request only with its whole burst buffered, and the
grant is its ready. A grant needs fewer than 32 writes outstanding and room in
the AW queue (4 entries), counting a grant in the issue stage. The grant is
registered in that stage, so that a client's valid passes only the arbiter in
its clock. In the next clock the issue stage pushes the AW with AWID equal to
the client number and pushes {client, len} into the W order FIFO (32
entries), which the limit of 32 writes keeps from filling. The head
of that FIFO selects which client's W beats are forwarded, so W beats leave in
AW order at up to one per clock through a two-entry W FIFO. WLAST comes from
the port's beat count, and an assertion checks the client's ``last`` against
it. The W beats of a burst can reach the bus before its AW, which AXI4
allows.

AWID equal to the client keeps each client's responses in order, so BREADY is
high outside reset and a response is routed by BID alone. The request address
is used only for error capture. It is kept in a 32 x 40-bit array, one slot
per write in flight. The issue stage takes the lowest free slot and appends it
to the client's chain of slots in issue order (a head, a tail and a next index
per slot). BID selects the head of its client's chain, which is read and then
freed in the response clock. ``wr_outstanding_o`` counts a client's
accepted requests without a response. It rises in the clock after the grant
and falls in the clock after the response pulse.

Arbitration
-----------

Both arbiters are weighted round robin over eligible requests. The current
client keeps the grant while it is eligible and has had fewer grants than its
weight in this turn. Otherwise the next eligible client after it, in rotating
order, gets the grant and starts a turn of its own. A weight of 0 acts as 1.
A client that stays eligible therefore sees at most the sum of the other
clients' weights in grants before its own (60 with all weights 15). The
weights count requests, not beats, so a client with long bursts gets more
bandwidth than its weight alone suggests.

Errors and idle
---------------

A beat with RRESP SLVERR or DECERR is stored with ``err`` set and reaches its
client in order like any other beat. A write response with BRESP SLVERR or
DECERR pulses ``wr_resp_err_o`` with the response. Every failed beat or
response also pulses ``mem_err_o`` one clock later, with the client, the
write flag and the request address of the failing burst. That is the third
clock after the R handshake and the second after the B handshake, so of a
read beat and a write response that fail at one edge the write is reported
first. A read error and a write error that reach the report in the same clock
give one pulse, for the read. The control unit decides which of the pulses it
captures. The port keeps serving every request, so a flushed job drains
normally.

RREADY, BREADY and the client request readies are low in reset and in the
first clock after it, so nothing is accepted while the port is in reset.

``idle_o`` is high when every ID is free, every share is empty, the AR, AW, W
and W order queues are empty, no write is outstanding and the R and B pipeline
stages are empty.

Assertions
----------

The RTL checks, on every clock with reset released:

- every client request, client W beat and client read beat holds its payload
  until ready, except that splat fetch's read request and the binner's write
  request may be withdrawn in a clock of the job flush (``job_flush_i``, taken
  for these checks only);
- AR, AW and W hold valid and payload until ready;
- no AR or AW burst crosses 4 KB, and every address is aligned to its burst's
  size;
- client request lengths are 1, 2, 4, 8 or 16 beats, narrow reads are single
  32-byte aligned transfers, and the writer issues no read;
- an R beat belongs to an ID in flight, and RLAST matches the stored length;
- BID names a client with a write outstanding, and never more than 32 writes
  are outstanding;
- a reservation fits its share and no slot is filled twice;
- ``mem_err_o`` follows every failed transfer by one clock, for the read
  when a read and a write reach it together, and no job starts while the port
  is busy.

Testbench
---------

``make test-mem`` runs ``dv/unit/mem/tb_mem.sv`` (about 100,000 cycles, under
two seconds). The testbench holds an AXI memory model in SystemVerilog and
five client models with their own scoreboards. Read data and write data are
hash functions of the line address, so every beat is checked without a
memory image. Error lines come from a second hash, and the expected ``err``
flag of each beat and each response is computed from it.

The memory model gives each AR and each completed write burst its own latency,
returns read bursts in random order across IDs and interleaves their beats,
applies random ready on AR, AW and W and random gaps on R and B, returns B in
order per ID only, and checks every AR and AW for its attributes, 4 KB
crossings and alignment, each W beat for data, strobe and WLAST, and that no
read ID is reused while in flight.

.. list-table::
   :header-rows: 1

   * - Phase
     - Conditions
     - Checked
   * - latency and rate
     - fixed 150-cycle memory, no backpressure
     - first-beat latency, fetch rate alone, rate of all clients
   * - random
     - three rounds, latency 100-200 and 10-600, ready 30-100%, client
       ready 20-100%, interleaving up to 50%, random weights, writes from all
       five clients
     - order, data, ``last``, write data and strobes, responses,
       ``wr_outstanding_o`` every clock, idle never high with a transfer
       outstanding
   * - errors
     - three rounds, about one line in 23 fails with SLVERR or DECERR
     - ``err`` per beat and per response, ``mem_err_o`` names a failing
       request of that client and direction, cleared by job start
   * - stall
     - each read client in turn stops taking data
     - the others finish 200 reads and 50 writes each, the stalled share
       fills, the stalled client then drains
   * - weights
     - six weight sets (all 0, 15 for one client, random), full load
     - no eligible client is passed over more often than the other clients'
       weights allow
   * - reset
     - reset after 3,000 cycles of traffic, then a read and a write in the
       first clock after reset
     - no valid and no ready during reset, idle after it, both requests
       accepted within two clocks and completed

Results of ``make test-mem`` (seed 1), also passed with seeds 2 to 12:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - request accepted to first beat taken, 150-cycle memory
     - 158 cycles
   * - fetch alone, 16-beat bursts, 150-cycle memory
     - 0.975 beats per clock
   * - four read clients and three writers, random lengths
     - 0.936 read beats per clock
   * - read beats checked, marked err
     - 76,065, 327
   * - write bursts checked, with error response
     - 5,396, 213

The make target starts the port from a random register state before reset.
The testbench also builds and passes in Verilator 5 (``--binary --assert
--timing``). We applied deliberate test bugs to copies of the RTL (off-by-one
slot wrap, arbiter ignoring its weight, RRESP bit 0 taken as the error, write
error flag dropped, ID freed on every beat, WLAST on the first beat, free
count off by one, narrow reads issued as full beats), and each one failed the
test. Two more on the write address chain (the head read without the
response of the same clock, a new slot linked behind a chain that empties in
that clock) failed it as well.

Timing
------

``synth-mem_port`` of ``syn/syn.mk`` synthesizes the port with the RAM
wrappers as black boxes at the slow corner against ``syn/dgs_top.sdc``. Its
estimate meets the 2,080 ps clock with 8 ps to spare, and its path report
puts the worst path from a client request through the arbiter to
``rd_req_ready_o``. The target's own timing step failed because the timer
refused the netlist, which keeps the black boxes' parameters, so there is no
timer figure yet.

Known weaknesses
----------------

- Arbitration weighs requests, not beats.
- Fetch alone reaches 0.975 beats per clock with its 256-beat share against
  0.981 with 192 beats. The cause of the small loss has not been found.
- The figures under Timing come from the run with black boxes, before the
  512-bit share RAMs and the 32-slot write address array. The run with
  macros after that change is in the timing note.

Review findings
---------------

- R9 (error data reaching clients), port side: the error phases of
  ``make test-mem`` check the ``err`` flag of every beat and response and
  the report of every failed transfer.
- R6 (state leaking into the next job), port side: the port keeps no job
  state, and ``make test-mem`` checks that no error is reported after a job
  start and that the port is idle between phases.
- R10 (4 KB crossings): assertions in the port and checks in the memory model
  of ``make test-mem`` on every AR and AW.
