Control unit
============

``dgs_ctrl`` owns the register port, the staging registers, the job queue, the
sequencing of jobs through the units, the status FIFO, the interrupt, the
memory error capture and the performance counters. Register behaviour as
software sees it is in :doc:`../interface`. This note covers how the unit
implements it.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``dgs_ctrl_axil``
     - AXI4-Lite channels, one write and one read at a time
   * - ``dgs_ctrl_regs``
     - decode, staging registers, W1C bits, interrupt, MEMERR capture,
       weights, packing of the staged ``job_t``
   * - ``dgs_ctrl_check``
     - parameter checks of the staged job, two register stages
   * - ``dgs_ctrl_queue``
     - 8-entry job queue in RAM, ABORT cancel count, 9-entry status FIFO
   * - ``dgs_ctrl_seq``
     - job sequencer and the running job's ``job_o``
   * - ``dgs_ctrl_perf``
     - the 13 performance counters

Register port
-------------

AW and W are captured in their own registers, in either order or together.
The write takes effect in the clock after both are held, and B is valid one
clock later. AR is captured the same way, the register is read in the next
clock and R is valid one clock after that. AWREADY and WREADY stay low while
a write or its response is pending, and ARREADY while a read or its response
is pending. A read and a write accepted in the same clock are performed in the
same clock, and the read mux sees the register values from before the write.
All readies are held low in reset and for one clock after it. With the
two-flop reset synchronizer of the top level that keeps them low until at
least two clocks after the external reset is released.

Every read-write register stores all 32 bits and reads back what was written,
including bits that no field uses. Decode is on address bits 11:2 only.
Write-one-to-clear bits and command bits act only where their byte strobe is
set. An event that sets an IRQ_STATUS or ERR_STICKY bit in the same clock as
a clearing write wins over the write.

Staging and checks
------------------

The staging registers (40 job words and 2 x 27 view words) are flops, and
``dgs_ctrl_regs`` packs them into a ``job_t`` continuously. ``dgs_ctrl_check``
evaluates the PARAM rules on that packed job in two register stages, and the
result is written into the queue entry beside the job. The checks read
GAUSS_COUNT in full 32 bits, because ``job_t`` keeps only 20 of them. An
AXI4-Lite write takes three clocks at least, so the result always covers the
last staging write before a submit. An assertion checks that spacing. The
outcome is the same as checking at job start, because a queue entry never
changes.

Job queue
---------

A queue entry is the 2,680-bit ``job_t`` plus the check result, so the
8-entry queue is a ``dgs_ram_1r1w`` of 8 x 2,681 bits rather than flops. A
submit writes the packed staging registers at the write pointer in the clock
the CMD write takes effect. The sequencer reads the head, and ``job_o`` is
loaded from the RAM output before the start pulse.

The submit is accepted while queued jobs + running job + unread status words
< 9 and the queue is not full. Every job is counted exactly once in that sum
in every clock, because a pop moves it from queued to running and a post from
running to unread at one clock edge. The queue-full term matters only if the
units report busy while no job runs. A refused submit sets ERR_STICKY bit 0
and IRQ_STATUS bit 1.

ABORT sets a cancel count to the number of entries queued at the time of the
write (minus one if the sequencer pops the head in that clock, since that job
is aborted as the running one). Each pop while the count is not zero marks the
entry cancelled and decrements the count. Entries submitted after the abort
are behind the cancelled ones and run normally.

Sequencing
----------

.. list-table::
   :header-rows: 1

   * - State
     - Action
     - Leaves when
   * - Idle
     - pops the head when the queue is not empty and every unit is idle
     - at the pop
   * - Load
     - takes the entry from the RAM, loads ``job_o`` for a valid entry
     - next clock
   * - Decide
     - posts ABORTED for a cancelled entry or an abort since the pop, PARAM
       for a failed check, else pulses ``job_start_o``
     - next clock
   * - Run
     - waits for ``job_done_i`` with all units idle and posts OK, or moves to
       Flush on an error or ABORT
     - at the post or on an error
   * - Flush
     - raises ``job_flush_o`` and waits until all units are idle, then posts
       the code
     - at the post

``job_start_o`` comes three clocks after the CMD write takes effect when the
queue was empty and the units idle. The status word is posted in the clock in
which ``job_done_i`` and all ``unit_idle_i`` are seen, and the next job starts
three clocks later. ``job_o`` does not change from the start pulse until the
next entry is loaded, which an assertion checks during Run and Flush.

In Run the first error sets the code. Errors arriving in one clock are ranked
MEM, KEYBUF, SPILL, INTERNAL, because a memory error can cause the
others. An error in the same clock as ``job_done_i`` wins over completion. In
Flush the code no longer changes, so ABORT overrides only a job without an
error and a later error does not replace the first. Error inputs outside Run
are ignored. STATE bit 0 is high from the pop until the post, which includes
the two clocks in which a PARAM or cancelled entry is handled.

Status FIFO and interrupt
-------------------------

The status FIFO is a ``dgs_fifo`` of 9 x 52 bits (tag, code, keys). The
capacity rule guarantees room for every post, and an assertion checks it.
STAT_HEAD and STAT_KEYS read 0 when the FIFO is empty. STAT_KEYS of a started
job is the KEYS count up to the post, and 0 for a PARAM or cancelled job.
``irq_o`` is the OR of IRQ_STATUS and IRQ_ENABLE bits 1:0, taken from flops.

Memory error capture
--------------------

``mem_err_i`` is the port's first error of the current job and stays high
until the next job start. The registers capture client, write flag and
address on its rising edge when MEMERR_INFO bit 31 is clear. A second error
in the same job is invisible at the port, so clearing bit 31 within a job
re-arms the capture only for the next job.

Performance counters
--------------------

The 13 counters clear on ``job_start_o``. CYCLES counts every clock from the
clock after the start pulse to the post clock, both included. The event inputs
are registered once to keep the 32-bit increments off the unit outputs, so
the event counters take events over the same window, one clock later. The
keys in the status word add the registered keys of the clock before the post.
They equal the KEYS register after the post, because no unit emits keys while
all units are idle.

Testbench
---------

``make test-ctrl`` runs ``dv/unit/ctrl/tb_ctrl.sv`` against the unit alone
(about 2,800 cycles). Simple unit models go busy on ``job_start_o``, report
``job_done_i`` after a set number of clocks (or never while held), and go idle
a few clocks after ``job_flush_o``. Expected values are typed in from the
register header and the register rules.

.. list-table::
   :header-rows: 1

   * - Case
     - Checked
   * - reset values
     - ID, BUILD, the non-zero staging reset values, weights and their
       outputs
   * - access rules
     - SLVERR and zero data on unmapped offsets (gaps in the view blocks,
       0x03C, 0x074, 0x1A0, 0x300 and up), SLVERR on writes to read-only
       registers with the value kept, write-only registers read as 0, address
       bits 1:0 ignored, AW before W, W before AW and both together
   * - WSTRB
     - partial writes of a staging register and a weight register, W1C with
       no strobe
   * - same-clock write and read
     - read returns the old value, then the new one
   * - a valid job
     - ``job_o`` fields against the written registers, STAT_KEYS and every
       counter but CYCLES against the pulses driven, CYCLES within four clocks
       of the busy time, job-done interrupt, enable and W1C
   * - set over clear
     - a status post in the clock of an IRQ_STATUS clear leaves bit 0 set
   * - PARAM
     - 21 invalid jobs each post PARAM without a start, a one-view job with
       a bad view 1 and an FP16 job with wide strides run
   * - queue full
     - one running and eight queued, the ninth submit refused with
       ERR_STICKY and IRQ_STATUS bit 1
   * - ABORT
     - ABORT with SUBMIT set posts nine ABORTED words in order, a submit with
       nine unread words is refused, ABORT with nothing to abort does
       nothing, an ABORT in the clock the head is popped, a submit after
       ABORT runs
   * - errors
     - SPILL before KEYBUF gives SPILL with flush raised and dropped, MEM with
       the capture registers, no capture while valid is set, W1C of valid,
       SPILL kept over a later ABORT
   * - reset
     - readies and flush low in reset, a read presented in the first clock
       after reset completes, registers back at reset values

Results: ``make test-ctrl`` passes with seed 1, and with seeds 2 to 10. The
make target starts the unit from a random register state before reset. The
testbench also builds and passes in Verilator 5. Deliberate test bugs applied
to copies of the RTL (capacity rule off by one, no SLVERR on read-only
writes, wrong cancel count when ABORT meets a pop, errors ignored in Run,
STAT_KEYS not zeroed when empty, refused submit not flagged, readies high in
reset, a clear winning over a post, a counter fed from the wrong event,
counting outside the job) each failed the test.

Timing
------

``synth-ctrl`` of ``syn/syn.mk`` synthesizes the unit with the queue RAM as a
black box at the slow corner against ``syn/dgs_top.sdc``. Its estimate meets
the 2,080 ps clock with 80 ps to spare. The target's own timing step failed
because the timer refused the netlist, which keeps the black box's
parameters, so there is no timer figure yet.

Known weaknesses
----------------

- The unit test drives the units with simple models, so the protocol with
  the real units is covered only at the top level.
- MEMERR capture follows the port's first error per job, see above.

Review findings
---------------

- R8 (status words lost on ABORT of a full queue): the ABORT case of
  ``make test-ctrl`` fills the queue behind a running job, checks the refused
  submit, aborts and reads nine ABORTED words in order.
