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
     - 8-entry job queue in RAM with a loaded head entry, ABORT cancel count,
       9-entry status FIFO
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
GAUSS_COUNT in full 32 bits, because ``job_t`` keeps only 20 of them. The
DILATION check compares bits 30:0 with 0x3A80_0000 as an integer, which
orders positive binary32 values, and refuses a set sign bit and an all-ones
exponent, so zero, negative values, subnormals, infinity and NaN all fail. An
AXI4-Lite write takes three clocks at least, so the result always covers the
last staging write before a submit. An assertion checks that spacing. The
outcome is the same as checking at job start, because a queue entry never
changes.

Job queue
---------

A queue entry is the 2,680-bit ``job_t`` plus the check result. It is moved
in three beats of 894 bits, so the queue RAM is a ``dgs_ram_1r1w`` of
32 x 894 bits (four words per entry, three used) in 20 register files. Read
and written in one clock, the same 8 entries took 59.

- A submit writes beat 0, which holds the check result, in the clock the CMD
  write takes effect, and beats 1 and 2 in the next two clocks. The staging
  registers can't change in those clocks, because the register port takes
  three clocks per write. Assertions check that they hold still and that no
  submit meets a write in progress.
- The oldest entry is kept whole in a head register. The queue loads it from
  the RAM in three reads, starting in the pop clock of the entry before, or
  as soon as the RAM holds an entry while the head is empty. A submit to an
  empty queue goes straight into the head register in the clock of the
  submit.
- The sequencer sees the queue count only while the head is loaded. The
  entry comes from the head register one clock after the pop, as before, and
  ``job_o`` is loaded from the head register while the sequencer is idle.
- The beat number is two bits wide, and it is 3 only while no beat is
  written. The write data select reads beat 2 for it, which is the three-way
  mux that the beats need anyway, so the select is never x. An assertion
  checks that every write is of beats 0 to 2.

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
     - loads ``job_o`` from a head entry that passed the checks, pops the head
       when the queue is not empty and every unit is idle
     - at the pop
   * - Load
     - takes the check result and cancel flag of the popped entry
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
three clocks later. After a PARAM or cancelled entry the next entry is popped
four clocks after the pop of that entry rather than three, because its head
load takes the extra clock.

Every unit takes the job fields it uses into a register at its port, so it
sees ``job_o`` one clock late. The sequencer therefore loads ``job_o`` in
every Idle clock in which the head holds an entry that passed the checks,
the pop clock included, and the units hold the new job from the start pulse
on. ``job_o`` then holds still from the clock before the start pulse until
the sequencer is idle again, and assertions check this in the clock of the
pulse and during Run and Flush. A cancelled entry can be loaded as well,
which does no harm because no unit runs while the sequencer is idle. The
start timing seen by software is unchanged.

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
Its 4-bit pointers wrap after entry 8, which an assertion checks. The seven
pointer values past it read entry 8, so the read mux is no larger than for 9
entries and its output is never x.
STAT_HEAD and STAT_KEYS read 0 when the FIFO is empty. STAT_KEYS of a started
job is the KEYS count up to the post, and 0 for a PARAM or cancelled job.
``irq_o`` is high while an IRQ_STATUS bit and its IRQ_ENABLE bit are both
set, and is taken from flops.

Memory error capture
--------------------

The unit expects ``mem_err_i`` high for one clock for every failed transfer,
that is every read beat and every write response with SLVERR or DECERR, with
``mem_err_client_i``, ``mem_err_write_i`` and ``mem_err_addr_i`` describing
that transfer in the same clock. The memory port presents a failed read beat
one clock later than a failed write response of the same clock at the ports,
so of those two the write comes first. A read and a write that reach the
port's report in the same clock, which means that the read beat was
handshaken one clock earlier, give one pulse for the read. The sequencer takes
the same input as the MEM error of the running job.

MEMERR_INFO bit 31 and the three capture registers follow these rules:

- A failure is captured when bit 31 is clear, or when a write of 1 to bit 31
  takes effect in the same clock. Bit 31 is then set, so a failure in the
  clock of the clear wins over the clear.
- The clear takes effect in the clock of the write, also in the middle of a
  job, and the next failure of the same job or of a later job is captured.
- While bit 31 is set and not being cleared, the registers hold.
- Failures are taken only in Run and Flush, like the sequencer's error
  inputs. No transfer can fail outside those states, because the units start
  no transfer before the start pulse and the post waits for the memory port
  to be idle.

Clearing bit 31 leaves the client, write flag and address readable. The
status word depends only on the sequencer, never on the capture registers.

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
(about 3,900 cycles). Simple unit models go busy on ``job_start_o``, report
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
     - 32 invalid jobs each post PARAM without a start, 11 of them for
       DILATION (0x3A7F_FFFF, +0, -0, a subnormal, -2^-10, -0.3, both
       infinities and three NaNs), a one-view job with a bad view 1, an FP16
       job with wide strides and jobs with DILATION 0x3A80_0000 and
       0x7F7F_FFFF run
   * - queue full
     - one running and eight queued, the ninth submit refused with
       ERR_STICKY and IRQ_STATUS bit 1
   * - ABORT
     - ABORT with SUBMIT set posts nine ABORTED words in order, a submit with
       nine unread words is refused, ABORT with nothing to abort does
       nothing, an ABORT in the clock the head is popped, a submit after
       ABORT runs
   * - queued jobs
     - four jobs queued behind a held one start with their own tag,
       DILATION, view 0 color stride and view 1 color base, one field in each
       beat of the entry
   * - errors
     - SPILL before KEYBUF gives SPILL with flush raised and dropped, SPILL
       kept over a later ABORT, MEM with the capture registers
   * - memory-error capture
     - no capture while bit 31 is set in a later job, which still posts MEM;
       in one job held in Flush: a capture, a clear, a second capture, no
       capture while set, then two clears each in the clock of a failure,
       both captured (the testbench checks that the write took effect in
       that clock)
   * - reset
     - readies and flush low in reset, a read presented in the first clock
       after reset completes, registers back at reset values

Results: ``make test-ctrl`` passes with seed 1, and with seeds 2 to 6 run
by hand. The make target starts the unit from a random register state before
reset. The testbench also builds and passes in Verilator 5 with ``--binary
--assert --timing``, its lint warnings switched off. Deliberate
test bugs applied to copies of the RTL (capacity rule off by one, no SLVERR
on read-only writes, wrong cancel count when ABORT meets a pop, errors
ignored in Run, STAT_KEYS not zeroed when empty, refused submit not flagged,
readies high in reset, a clear winning over a post, a counter fed from the
wrong event, counting outside the job) each failed the test. So did these,
run with seed 1:

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Caught by
   * - no capture in the clock of a clear
     - MEMERR_INFO read after the clear
   * - capture while bit 31 is set
     - ``memerr_held`` assertion
   * - the clear of bit 31 ignored
     - ``memerr_cleared`` assertion
   * - DILATION check left out of the result
     - ``dilation_checked`` assertion
   * - DILATION bound compared with ``>``
     - status of the job at 0x3A80_0000
   * - sign bit of DILATION not checked
     - status of the job at -0
   * - all-ones exponent of DILATION not checked
     - status of the job at +infinity
   * - beat 1 of the head never loaded from the RAM
     - fields of the queued jobs
   * - every beat written with the data of beat 0
     - fields of the queued jobs

Timing
------

``synth-ctrl`` of ``syn/syn.mk`` synthesizes the unit at the slow corner
against ``syn/dgs_top.sdc``. In the last run the RAM wrapper mapped the queue
to 20 register-file macros (``fakeregfile_32x46``).

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells, registers
     - 42,141, of which 9,578 registers
   * - area
     - 7,839 um^2, of which 1,648 in the macros
   * - setup slack, synthesis estimate
     - +245 ps
   * - setup slack, netlist at the slow corner
     - +391 ps, ``unit_idle_i`` (port) through the pop to
       ``u_queue.capture_beat_q``
   * - hold slack, netlist at the fast corner
     - -7.2 ps, -641 ps in total

The head register adds about 2,700 registers. With the queue in 59 macros the
same run gave 32,694 cells, 9,506 um^2 (4,862 in the macros) and -583 ps of
setup slack on the netlist, from the read pointer through one unbuffered
inverter to the address pins of every macro. The worst hold paths now run
from ``u_queue.wr_ptr_q`` to itself and from ``u_check.valid_o`` and the
staging registers to the write-data pins of the macros, which have 50 ps of
hold time. Layout buffers such nets.

Known weaknesses
----------------

- The unit test drives the units with simple models, so the protocol with
  the real units is covered only at the top level.
- Failures presented outside Run and Flush are not captured. The unit test
  does not drive such failures.
- Netlist timing of ``synth-ctrl`` misses hold by 7.2 ps (641 ps in total)
  at the queue and its macros, as described under Timing. The unit has not
  been laid out, so it is not shown that buffering closes it.
- The head register holds a second copy of the job beside ``job_o`` in the
  sequencer. Loading the beats straight into the job register would save
  about 2,700 registers but needs the sequencer to wait for the load.
- A refill reads each beat exactly one clock after its write when a submit
  comes one clock before the pop of the head. The ``read_before_write``
  assertion guards that case, but no test case aims at it.

Review findings
---------------

- R8 (status words lost on ABORT of a full queue): the ABORT case of
  ``make test-ctrl`` fills the queue behind a running job, checks the refused
  submit, aborts and reads nine ABORTED words in order.
