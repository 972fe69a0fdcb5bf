Timing
======

We synthesize the block and each of its units at the slow corner of ASAP7 and
time them against the 2,080 ps clock of ``syn/dgs_top.sdc``. The RAM wrappers
build every array of more than 4,096 bits from the platform's RAM macros and
keep smaller ones in flops. The default build is timed as the block around a
timing model of the lane row, written from the row's own netlist, so the
paths across the row boundary are timed with the block. Synthesis figures are
estimates before layout. Sign-off belongs to layout, which takes the same
constraints.

Flow
----

Every run is a make target of ``syn/syn.mk`` and ``syn/pnr.mk``. The tool
commands are in ``tools/``.

- ``make synth-<run>`` synthesizes the top module of the run from the unit's
  folders, the package, the common wrappers and the operators, and times the
  netlist at both corners (``make sta-<run>``). ``SYN_STA=0`` leaves the
  netlist timing out.
- ``make synth`` times the default build at 256 lanes. It synthesizes the
  lane row (``synth-raster_row``), writes its timing model
  (``synth-raster_row_model``), synthesizes the array shell
  (``synth-raster_shell``) and the block around 16 cells of that model
  (``synth-top_shell``), and prints the worst setup slack of the block and
  the row and the block's RAM macro count. It fails last where the timer's
  fan-out report of the array shell lists a net over its limit (see "Array
  fan-out") or is missing, a check that ``make synth-fanout-check`` runs
  alone on the last shell run.
- ``make pnr-<run>`` synthesizes the run, lays out its netlist as
  synthesized under the stock OpenROAD flow for ASAP7 through routing and
  the final report at both corners, and proves the routed netlist equal to
  the RTL (``make eq-<run>``), with the RAM macros compared at their pins.
- ``make pnr`` runs every run of ``PNR_RUNS``, ``PNR_JOBS`` at a time (3 by
  default) and longest first, goes on past a run that fails, and ends with
  ``syn/pnr_report.py`` over all of them. The array waits for its row, and
  the array and projection wait for the binner, whose memory peak is the
  largest. The report
  fails a run on a missing report or line, a line that it cannot parse,
  negative slack, an unrouted net, a DRC violation or anything but a proof.
- Results go to ``build/syn/<run>/`` and ``build/pnr/<run>/``.

Registers keep the polarity of the RTL, so that the netlists can be proved
against it. The runs use ``SYN_THREADS`` threads (4 by default) and the
layout runs ``PNR_THREADS`` (3 by default).

Corners and libraries
---------------------

.. csv-table::
   :header: "Corner", "Libraries (ASAP7 7.5-track RVT, NLDM)", "Use"
   :widths: 30, 50, 20

   "Slow (SS, 0.63 V, 100 C), WC in layout", "AO, INVBUF, OA, SEQ and SIMPLE, ``*_RVT_SS_*``", synthesis and setup
   "Fast (FF, 0.77 V, 25 C), BC in layout", "AO, INVBUF, OA, SEQ and SIMPLE, ``*_RVT_FF_*``", hold
   One corner, "RAM macros, ``fakeregfile_*`` and ``fakeram7_*`` of ``SYN_MACROS``", both

The platform's barred cells are barred in synthesis too (``*x1p*``, ``*xp*``,
``SDF*``, ``ICG*``). The RAM macros' Liberty files give 218 ps from the clock
to the read data and 50 ps of setup and of hold on every input, at one corner
that serves both.

Constraints
-----------

``syn/dgs_top.sdc`` holds one clock (``clk`` on ``clk_i``) of 2,080 ps with
50 ps of uncertainty for setup and 20 ps for hold. Every data port has a
maximum delay of 600 ps and a minimum delay of 50 ps. Inputs are driven by
``BUFx2`` and outputs carry 2 fF. Hold uncertainty is 20 ps, not 50 ps,
because with 50 ps every register that keeps its value through an enable
failed hold at the fast corner by about 20 ps.

In the block the reset input goes only to the asynchronous pins of the reset
synchronizer, so it is cut from timing. In a unit run ``rst_ni`` stands for
the synchronizer's output register, which drives the asynchronous reset pin
of every control register of the unit. Layout runs (``UNIT_RESET_TIMED`` in
``syn/config.mk``) therefore time it as a registered input, with a maximum
delay of 250 ps, a minimum delay of 50 ps and a ``BUFx2`` driver, and check
recovery and removal at every asynchronously reset register at both corners.
The lane row takes 1,040 ps in place of 250 ps, so that the array's reset
tree keeps half the period to reach the row's pin. The row's timing model
carries the row's recovery and removal as setup and hold at that pin, so the
array run times the whole path to the registers inside the rows. Synthesis
and netlist timing keep the reset cut, because its net gets a buffer tree
only in layout. Before that tree exists, the floorplan's repair sees the
recovery paths far late (by 9,581 ps in the control unit) and cannot mend
them. In the control unit's run, turning the timer's recovery and removal
checks off for that step changed neither the repair's report nor the layout.

Unit runs use the same file. A unit port that the block connects straight
to a register of the neighbouring unit (a load enable still counts as
straight) takes a maximum delay of 250 ps in place of 600 ps, for the
clock-to-output time of that register and the buffer tree across the block.

.. csv-table::
   :header: "Port", "Unit run", "Register in the block"
   :widths: 30, 25, 45

   ``job_i``, every unit that reads the job, ``job_q`` of the control unit's sequencer
   ``job_flush_i``, every unit that takes the flush, ``flush_q`` of the control unit's sequencer
   ``job_o``, control unit, the job registers at the ports of the units (captured with no logic)
   "``rd_weight_i``, ``wr_weight_i``", memory port, weight registers of the control unit
   "``rd_req_valid_i``, ``rd_req_i`` (clients 0 and 2 only)", memory port, ``req_valid_q`` and ``req_q`` of fetch and the sorter
   "``mem_err_client_o``, ``mem_err_write_o``, ``mem_err_addr_o``", memory port, error capture registers of the control unit (captured under an enable)
   "``rd_beat_o``, data bits of client 0 only", memory port, beat registers ``beat0_q`` and ``raw_q`` of fetch (captured under an enable)
   ``term_seq_i``, "splat fetch, sorter", ``cur_tile_q`` of the blend array's control
   ``perf_gather_o``, splat fetch, event register of the performance counters

Every other port keeps 600 ps, because logic lies between it and the register
on the other side or because we did not trace it to one.

In the block the far register sits behind the same clock tree as the unit's
own registers, so every layout run counts its port delays from the clock pin
of one of its own registers once the tree is built (``-reference_pin``, set
by ``PNR_IO_TREE`` in ``syn/config.mk``, which ``PNR_IO_TREE_<run>`` can turn
off for one run). This assumes equal clock latency within the uncertainty.
Synthesis and netlist timing count from the ideal edge.

Setup slack in synthesis is the estimate of the layout, with wires, clock
tree and port buffers, and most runs land within a few tens of picoseconds of
zero because synthesis trades spare time for area. Netlist setup is not used,
because wide nets are not buffered until layout. Hold is timed on the netlist
with ideal clocks and no wires. Recovery and removal are timed in layout only
(see above).

Synthesis results
-----------------

Area is in square micrometres, with the macros in runs that have them.
Negative setup slack is a failure. Paths from ports are marked (port). Rows
without a commit were measured on RTL older than commit 743eefe and have not
been run again since. Most of them took the RAM wrappers as black boxes, and
their notes name the runs with macros.

.. csv-table:: Operators
   :header: "Make target", "Cells", "Registers", "Area", "Setup (ps)", "Hold (ps)", "Critical path"
   :widths: 14, 7, 7, 6, 6, 6, 54

   ``synth-fp32_add``, "1,087", 71, 125, +14, +12.7, "stage 1, both operands aligned before the exponent compare picks one (also on commit 5104f37)"
   ``synth-fp32_add_align``, "1,114", 139, 139, +6, +8.2, "``sum_q`` to ``y_q``, normalize and round; the align stage has +23 ps from the ports (commit c73a64f)"
   ``synth-fp32_mul``, "1,537", 118, 209, +4, +13, "``b_i`` (port) to ``part_lo_q``, 24x12 partial product of stage 1 (also on commit b4af768)"
   ``synth-fp32_mul_split``, "1,701", 204, 239, +19, n/a, "``b_i`` (port) to ``g_split.slice_q``, a 24x8 product of stage 1 (commit 9147cbb)"
   ``synth-fp32_madd``, "2,683", 253, 351, +16, +8, "``b_i`` (port) to ``u_mul.part_lo_q``"
   ``synth-fp32_cmp``, 229, 0, 22, +17, +97, "``b_i`` (port) to ``lt_o`` (port), combinational compare"
   ``synth-fp32_rcp``, "2,694", 252, 364, +2, +8, "``seed_q3`` to ``recip_q``, multiply and subtract of the Newton step"
   ``synth-fp32_rsqrt``, "3,845", 244, 514, +18, +8, "``u_core.seed_q3`` to ``u_core.rsqrt_q``, Newton step"
   ``synth-fp32_sqrt``, "5,218", 366, 723, +7, +8, "``a_i`` (port) to ``u_core.seed_q1``, seed table read and first product"
   ``synth-fp16_to_fp32``, 94, 0, 9, +199, +92, "``h_i`` (port) to ``f_o`` (port)"
   ``synth-fp32_to_fp16``, 94, 16, 11, +628, +31, "``f_i`` (port) to ``h_q``"
   ``synth-fp32_to_fix``, 448, 32, 52, +24, +70, "``f_i`` (port) to ``fix_q``, shift by the exponent"
   ``synth-fix_to_fp32``, 425, 31, 47, +7, +48, "``fix_i`` (port) to ``f_q``, negate, leading-zero count, shift and round"

Blend array
~~~~~~~~~~~

.. csv-table:: Blend array
   :header: "Make target", "RTL commit", "Cells", "Registers", "Area", "Setup (ps)", "Hold (ps)", "Notes"
   :widths: 16, 8, 8, 8, 7, 6, 6, 41

   ``synth-raster_row``, c6d59d1, "382,769", "52,055", "53,165", +44, +8.2, "row of 16 lanes of the 256-lane build, at an aim of 99%; the colour sums' forward select by the timing of the whole"
   ``synth-raster_row64``, c6d59d1, "502,425", "84,233", "70,691", +25, n/a, "row of the 64-lane build, in ``make synth-top_gl``, at an aim of 99%; netlist not timed"
   ``synth-raster_lane``, 9d8bf10, "22,783", "3,057", "3,185", +31, +8.2, "lane of the 256-lane build; a forward select copy into an accumulator"
   ``synth-raster_lane64``, 9d8bf10, "30,078", "5,068", "4,222", +13, +8.2, "lane of the 64-lane build; ``alpha_term_q`` into the weight multiplier"
   ``synth-raster_setup``, 078c3aa, "42,310", "9,570", "6,189", +53, n/a, "``rebase1_q`` to ``rebase2_q``, a 44-bit subtract of three operands; netlist not timed"
   ``synth-raster_shell``, 1133734, "225,332", "58,528", "43,284", +75, -22.2, "16 rows as black boxes, in ``make synth`` and ``make pnr``; the block run holds the same shell; a feed's ``coef_b_q`` into its row products ``prod_q``"
   ``synth-raster64_shell``, d7e96e9, "168,348", "27,931", "33,310", -29, -20.8, "4 rows as black boxes; ``u_setup.ctl_q`` through the pixel-group select to a feed's ``coef_b_q``"

The row runs, both shells and the block runs keep registers that equal
others (``SYN_KEEP_REGISTERS``). The feeds' copies and the job registers at
the unit ports are equal on purpose, and synthesis would otherwise join each
set into one register with all of their loads.

A slot that does not blend clears the sign and exponent of both operands of
its colour products, so each sum adder takes the product register directly
and adds +0 for that slot. The lane recurrences are timed in
``synth-raster_row`` from the output register of each operator back to its
own first stage (``build/syn/raster_row/loops.txt``), on the netlist before
its wide nets are buffered. On commit 9d8bf10 the transmittance loop has
180 ps of slack at 256 lanes and 146 ps at 64. The colour sums give -272 ps
at 256 lanes (-297 ps on commit 520d556, with the same logic in the loop),
which is the unbuffered forward select and no measure of the layout, and at
64 lanes the sum passes through ``acc_read_q``, so that loop has no
combinational path.

Other units
~~~~~~~~~~~

Where a layout run synthesized a unit again and gave only some figures, the
note gives them with their commit.

.. csv-table:: Other units
   :header: "Make target", "RTL commit", "Cells", "Registers", "Area", "Setup (ps)", "Hold (ps)", "Notes"
   :widths: 16, 8, 8, 8, 7, 6, 6, 41

   ``synth-sorter_node``, , 709, 132, 91, +29, +21, "``b_key_i`` (port) to ``b_pop_o`` (port), key compare"
   ``synth-sorter_merger``, , "41,996", "10,665", "6,054", +30, +12, "``read_leaf_q`` to ``g_leaf[14].u_words.count_q``"
   ``synth-sorter``, c6d59d1, "238,930", "61,676", "69,603", +107, -21.5, "72 macros; ``cur_q`` to ``finish_memory_o`` (port)"
   ``synth-sorter1024``, c6d59d1, "239,122", "61,611", "53,082", +93, -21.5, "66 macros; ``cur_q`` to ``finish_memory_o`` (port)"
   ``synth-mem_port``, c6d59d1, "66,014", "16,474", "22,990", +100, -21.5, "49 macros; ``rd_req_i`` (port) to ``rd_req_ready_o`` (port)"
   ``synth-fetch``, c6d59d1, "26,229", "6,124", "3,570", +100, +13.8, "``job_start_i`` (port) to ``req_addr_q``"
   ``synth-project``, c6d59d1, "310,729", "41,825", "44,061", +83, -21.5, "4 macros; ``u_world`` position register ``world_pos_q`` into a plane multiplier's stage 1"
   ``synth-sh``, c6d59d1, "214,075", "33,205", "33,297", +86, -21.5, "36 macros; a basis delay line into stage 1 of ``u_basis13``"
   ``synth-binner_cover``, c6d59d1, "229,495", "53,664", "37,428", +85, -22.2, "20 macros; ``c2_q`` of a row into ``m0_part_q``"
   ``synth-binner``, c6d59d1, "728,729", "172,112", "199,486", +67, -22.2, "341 macros; ``u_cover`` row ``side_inner_l_q`` to ``xa_l_q``"
   ``synth-splat_lookup``, , "1,453", 0, 168, -26, +92, "``issued_i`` (port) to ``tags_next_o`` (port), combinational, run alone under two port budgets"
   ``synth-splat_fetch``, c6d59d1, "102,684", "24,153", "51,644", +63, -44.8, "268 macros; ``read_fresh_q`` to ``slot_state_q``"
   ``synth-tile_writer``, c6d59d1, "388,595", "83,164", "57,284", +63, -21.5, "13 macros; ``seed_q3`` to ``recip_q``, the reciprocal's Newton step"
   ``synth-ctrl``, c6d59d1, "47,613", "11,374", "8,663", +202, -21.5, "20 macros; ``unit_idle_i`` (port) to the queue RAM's forward register"

The rows of commit c6d59d1 are the synthesis runs of the one ``make pnr``
call on that commit, with 3 threads, at the aim of 97% (see "Whole block").
Every estimate there meets the clock. Netlist hold fails by about 22 ps at
RAM macro pins that a register drives straight, which layout repairs, and in
splat fetch by 44.8 ps before repair. ``synth-splat_lookup`` is a
combinational module run alone, and inside ``synth-splat_fetch`` it meets
timing. The clock stays at 2,080 ps, and failing paths are to be fixed in the
RTL.

Whole block
-----------

The default build does not fit the machine as one flat run: its 16 rows
alone hold 16 x 380,864 cells. We synthesize one lane row
(``synth-raster_row``) and write a timing model from its netlist
(``synth-raster_row_model``), one Liberty cell per corner with the row's
port arcs, setup and hold checks and pin loads. The block run
(``synth-top_shell``) places that cell in all 16 places, so every path of
the block, those across the row boundary included, is timed in one run. The
model ignores the ``Lanes`` parameter, so it serves the 256-lane build only.

.. csv-table:: Default build at 256 lanes, ``make synth`` on commit 1133734
   :header: "Figure", "Value", "Make target"
   :widths: 30, 40, 30

   "Worst setup slack, estimate of layout at 2,080 ps", "+44 ps (block with row models +74, row alone +44)", "``synth-top_shell``, ``synth-raster_row`` (``make synth`` prints the lesser)"
   Cells, "2,566,094 with 16 row cells, and 16 x 382,769 in the rows", "``synth-top_shell``, ``synth-raster_row``"
   "Cell area, macros and rows included", "1,418,733 um2 (16 x 53,165 in the rows)", ``synth-top_shell``
   Registers, "1,407,122 (the block 574,242 and 16 x 52,055)", "``synth-top_shell``, ``synth-raster_row``"
   "RAM macros", 843, "``synth-top_shell`` (``make synth`` prints it)"
   "Worst hold slack on the netlist, fast corner, ideal clocks", "-22.2 ps (block), +8.2 ps (row)", "``synth-top_shell``, ``synth-raster_row``"
   "Register nets of the array shell over 16 loads", "none, and 121 multiplier operand nets of 17 to 24 loads against their limit of 32 (2,052 gate nets, not held to a limit)", "``synth-raster_shell``, see Array fan-out"

Synthesis trades all spare time for area, so that its estimate lands within
a few tens of picoseconds of whatever it aims at, on either side. We let it
aim at 97% of the period (``SYN_AIM`` in ``syn/syn.mk``, 2,018 ps) and the
lane rows at 99% (2,059 ps), because at 97% the row's estimate missed by 31
ps on the colour sums' forward select. The aim is a means only. Every
estimate, the pass or fail of ``make synth`` and every figure here are taken
at the 2,080 ps of ``syn/dgs_top.sdc``, which layout signs off against. The
late derate of 3% that earlier runs used moved no estimate: ``make
synth-binner_cover`` gave +29 ps without it and +16 ps under a derate of
10%, and a run of ``synth-fp32_mul`` timed again with the derate removed gave
the same path times.

``make synth`` fails when the block or the row misses the clock by its
estimate, after it has printed the figures and run the fan-out check. On
commit 1133734 it passes in 465 s, beside single top-level tests. The ten
latest paths of the block's estimate are
listed below, at the full period. Synthesis builds modules that repeat
(operators, FIFOs) apart from the block, and times their paths from ports
with its own estimate of the ports' arrival. The row's latest paths, in its
operators, are +18.1 to +40.6 ps. The block's summary gives +74 ps while
its latest listed path, in the sorter's merger built apart, has +58.1 ps.

.. csv-table:: Latest paths of ``synth-top_shell`` on commit 1133734
   :header: "Slack (ps)", "Module", "From", "To"
   :widths: 10, 20, 35, 35

   +58.1, sorter merger, ``cur_q``, ``finish_memory_o`` (port)
   +62.4, split multiplier, ``g_split.slice_q``, ``g_split.top_q``
   +62.8, adder, ``sum_q``, ``y_q``
   +62.9, reciprocal square root, ``seed_q2``, ``error_q``
   +63.1, adder, ``sum_q``, ``y_q``
   +63.1, adder, ``sum_q``, ``y_q``
   +63.2, adder, ``sum_q``, ``y_q``
   +63.2, reciprocal square root, ``seed_q1``, ``root_q``
   +63.8, binner square root, ``en_i`` (port), ``rem_q``
   +64.0, binner square root, ``en_i`` (port), ``rem_q``

On the way to commit c6d59d1 the kinds of path that sat at the clock were
taken out of the RTL, each with the run that named it:

- Binary32 multipliers whose first stage takes a register behind a select,
  a delay line shared with other loads or another multiplier's result now
  have the split first stage: the 48 SH colour products, the SH camera
  multiply-add, the 15 basis multipliers that take the direction, the
  projection's ``J x W`` terms and the setup's ``u_p1``, ``u_p1r``, ``u_hy``
  and ``u_gw``. The split multiplier registers its normalize select in three
  copies, because in the array shell the single product bit drove 23 to 29
  loads.
- Operand copies where one register fed several partial products: the
  coverage row's edge value (square and ``r`` product), extent, ``e`` and
  ``1/a``, the SH degree mask per channel and half word, and the setup's ``r``
  delay line, which now takes the side copy of its operand register.
- The SH adder trees align in a stage of their own at their first level, the
  tile writer adds each plane's base and row offset in two clocks, and the
  sorter's run buffers in RAM register a group before its write, because
  the merge core's output network into the next stage's write register came
  within 12 ps of the clock.

The estimate of a path near its aim still moves by some tens of picoseconds
with changes elsewhere in the block. Runs of the same RTL with the row at
97% and at 99% gave the block +71 ps and -12 ps, the second on the sorter
path that the run buffer register then removed.

Netlist timing of the block misses setup on unbuffered nets, which the
netlist leaves to layout, so that figure is no measure of the design. Hold
fails on the netlist by up to 22.2 ps where a register drives a macro pin
with no logic between, which layout repairs with hold buffers. The tile
writer's adders have an align stage and its multipliers a split stage (see
"Operators"). Alone, ``make synth-tile_writer`` misses by 49 ps (commit
7e83740), from the depth-sum delay line into the first stage of the depth
multiplier, so that run is listed in the known issues.

Array fan-out
~~~~~~~~~~~~~

The limit of 16 loads holds for the broadcast from the shell to the rows,
for the shell's control registers and for every other register net of the
shell, with one exception. A register whose net reaches only the first stage
of one binary32 multiplier is an operand register and is held to 32 loads,
because inside the partial products each operand bit spreads across the other
operand's width by construction. Splitting such a net further buys nothing
that layout has shown: the array met setup and hold at both corners on commit
9e35925 with these nets at 17 to 24 loads.

``make synth`` checks every net of the blend array's shell that a register
drives, with the timer's own check. Nets of the shell's ports, RAM macros and
rows count as register nets too, because a register drives each of them.
Gate nets are left to the buffering and repair of layout, and their count is
given for information only.

The netlist of ``synth-raster_shell`` (the default array with its 16 rows as
black boxes) is timed with the row's timing models and a LEF abstract of the
row in place of the boxes, so that row pins count as loads and row outputs as
drivers. Both come from ``synth-raster_row_model``. The abstract is taken from
an unplaced floorplan of the row netlist and serves only to link the shell
with LEF views. Synthesis leaves buffers on some wide nets, which would hide
the loads behind them, so the run removes them first (``remove_buffers``). It
then sets ``set_max_fanout 16`` on the design and writes the timer's
``report_check_types -max_fanout -violators`` to ``fanout.txt`` in the run's
folder. ``syn/sta.tcl`` sorts every violator of that report by its driver
cell, with the timer's own queries. A sequential cell makes it a register
net, and so does an inverter or buffer whose input net a sequential cell
drives, so that loads behind one inverter count for the register.

A register net is an operand net when every register that its gates reach
is a first-stage register of one multiplier instance (``exp_q``,
``sign_q``, ``zero_q``, ``inf_q``, ``nan_q``, ``g_halves.part_hi_q``,
``g_halves.part_lo_q`` or ``g_split.slice_q`` under one instance path). The
gate cells of the netlist carry no instance path, so the script walks the
gates forward from the net and reads the names of the registers that they
reach. A port, a macro or a cell without a library cell on the way, a
register of another name or instance, or more than 20,000 cells make it an
ordinary register net. The names are those of ``dgs_fp32_mul``, so a
register of another module that bears them under one instance path would
pass the test as well. A register net from which no register is reached
stops the script.

The script appends both lists with their loads and one count line per
class, with the largest fan-out of each. It stops if a line of the report
does not parse or if the number of lines differs from the timer's count of
violations. ``make synth`` fails when the report or a count line is missing
or unparsed, when a register, port, macro or row net is over 16 loads, or
when an operand net is over 32. Clock nets are left out by the timer. The
reset input is held inactive with ``set_case_analysis``, which makes its net
a constant, and the timer leaves constant nets out as well.

.. csv-table:: Nets of the array shell over 16 loads (``make synth``, commit 5ed0d76)
   :header: "Class", "Nets", "Largest fan-out", "Limit"
   :widths: 40, 15, 15, 15

   "Operand nets of one multiplier (``u_g``, ``u_gw``, ``u_h``, ``u_hy``, ``u_k_sq``, ``u_p1``, ``u_p1r``, ``u_p1w``, ``u_ry``)", 129, 26, 32
   "Other register nets", 0, , 16
   "Ports, RAM macros and rows", 0, , 16
   "Gate nets, for information", "2,007", 110, none

The delay lines of the setup that feed a second line give that line a copy of
their own, so that no copy of a multiplier operand has a load outside its
multiplier. The check counts one net at a time and follows one inverter or
buffer, so the loads of a register that are split between its own output and
an inverter are not summed. The ports of the rows and units are held by the
port budgets of the layout runs (``syn/dgs_top.sdc``, ``syn/config.mk``).

Macros
------

Arrays of more than 4,096 bits are built from the platform's macros inside
the wrappers ``dgs_ram_macro_1r1w`` (register files, with a bit mask) and
``dgs_ram_macro_1rw`` (single-port RAMs, no mask) in ``rtl/common``. For each
shape the wrapper takes the macro with the smallest footprint, counted with
the 2 um placement halo (``dgs_ram_pkg``). Macros are placed side by side for
width and in banks for depth, and words of at most half a register file's
width share a macro row under the write mask. No wrapper takes a partial
write.

Read latency and read-during-write behaviour are those of the flop arrays,
because the platform's files do not state what a macro returns in these
cases. ``dgs_ram_macro_1r1w`` registers the write and writes the macros one
clock later, forwards the word held in the write register, and returns the
old word on a read of the word being written. Its write pins are therefore
driven straight from registers, and netlist hold fails there by about 20 ps
until layout inserts hold buffers. ``dgs_ram_macro_1rw`` keeps the read word
until the next read. This costs about 35,000 flops in the default build
(17,331 bits of write data, as many of forward data and 512 of read data).
``make test-ram`` runs every wrapper shape of the six builds against a plain
array with the macro models returning the old word, the new word
(``DGS_MACRO_NEW_DATA``) or unknown bits (``DGS_MACRO_X_DATA``).

The default build holds 823 macros (``make synth-top_shell``). Wasted bits
are those of a macro that hold no data, per instance.

.. csv-table::
   :header: "File", "Instance", "Bits x words", "Macros per instance", "Wasted bits"
   :widths: 26, 34, 10, 20, 10

   ``rtl/ctrl/dgs_ctrl_queue.sv``, ``u_ctrl.u_queue.u_ram``, 894 x 32, 20 of ``fakeregfile_32x46``, "7,992"
   ``rtl/mem/dgs_mem_rd.sv``, ``u_mem_port.u_rd.u_addr_ram``, 40 x 128, 1 of ``fakeregfile_128x64``, "3,072"
   ``rtl/mem/dgs_mem_rob.sv``, "``u_mem_port.u_rd.g_share[*].g_rob.u_rob.u_ram``, 2 of them", 512 x 256, 16 of ``fakeregfile_128x64``, 0
   ``rtl/mem/dgs_mem_rob.sv``, "``u_mem_port.u_rd.g_share[*].g_rob.u_rob.u_ram``, 2 of them", 512 x 128, 8 of ``fakeregfile_128x64``, 0
   ``rtl/front/dgs_front_outbuf.sv``, ``u_project.u_outbuf.u_ram``, 256 x 128, 4 of ``fakeregfile_128x64``, 0
   ``rtl/front/dgs_sh.sv``, ``u_sh.g_basis.u_coef_ram``, "1,536 x 32", 34 of ``fakeregfile_32x46``, 896
   ``rtl/front/dgs_front_outbuf.sv``, ``u_sh.u_outbuf.u_ram``, 117 x 64, 2 of ``fakeregfile_64x64``, 704
   ``rtl/binner/dgs_binner_recwr.sv``, ``u_binner.u_recwr.u_even``, 256 x 64, 4 of ``fakeregfile_64x64``, 0
   ``rtl/binner/dgs_binner_recwr.sv``, ``u_binner.u_recwr.u_odd``, 256 x 64, 4 of ``fakeregfile_64x64``, 0
   ``rtl/binner/dgs_binner_delay.sv``, "``u_binner.u_cover.g_setup[*].u_recip_delay.g_ram.u_line``, 2 of them", 226 x 32, 5 of ``fakeregfile_32x46``, 128
   ``rtl/binner/dgs_binner_delay.sv``, "``u_binner.u_cover.g_setup[*].u_sqrt_delay.g_ram.u_line``, 2 of them", 298 x 32, 7 of ``fakeregfile_32x46``, 768
   ``rtl/binner/dgs_binner_delay.sv``, ``u_binner.u_cover.u_group_delay.g_ram.u_line``, 161 x 64, 3 of ``fakeregfile_64x64``, "1,984"
   ``rtl/binner/dgs_binner_count.sv``, "``u_binner.u_count.g_bank[*].u_start``, 8 of them", 60 x 720, 6 of ``fakeregfile_128x64``, "5,952"
   ``rtl/binner/dgs_binner_count.sv``, "``u_binner.u_count.g_bank[*].u_end``, 8 of them", 60 x 720, 6 of ``fakeregfile_128x64``, "5,952"
   ``rtl/binner/dgs_binner_readback.sv``, ``u_binner.u_readback.u_buf``, 531 x 256, 18 of ``fakeregfile_128x64``, "11,520"
   ``rtl/binner/dgs_binner_wcb.sv``, "``u_binner.u_scatter.g_bank[*].u_wcb.u_state``, 16 of them", 49 x 510, 4 of ``fakeregfile_128x64``, "7,778"
   ``rtl/binner/dgs_binner_wcb.sv``, "``u_binner.u_scatter.g_bank[*].u_wcb.g_keys[*].u_keys``, 32 of them", 64 x 512, 4 of ``fakeregfile_128x64``, 0
   ``rtl/sorter/dgs_sorter_spill.sv``, "``u_sorter.u_spill.g_ring[*].u_ram``, 2 of them", 256 x 512, 16 of ``fakeregfile_128x64``, 0
   ``rtl/sorter/dgs_sorter_run_writer.sv``, ``u_sorter.u_spill.u_writer.u_ring``, 513 x 32, 12 of ``fakeregfile_32x46``, "1,248"
   ``rtl/sorter/dgs_sorter.sv``, "``u_sorter.g_bank[*].u_ram``, 2 of them", "256 x 1,024", 4 of ``fakeram7_256x256``, 0
   ``rtl/splat/dgs_splat_fetch.sv``, "``u_splat_fetch.g_tags[*].g_copy[*].u_tags``, 16 of them", 528 x 32, 12 of ``fakeregfile_32x46``, 768
   ``rtl/splat/dgs_splat_fetch.sv``, "``u_splat_fetch.g_data[*].u_data``, 2 of them", "256 x 1,024", 32 of ``fakeregfile_128x64``, 0
   ``rtl/splat/dgs_splat_queue.sv``, "``u_splat_fetch.g_region[*].u_queue.u_ram``, 3 of them", 62 x 512, 4 of ``fakeregfile_128x64``, "1,024"
   ``rtl/raster/dgs_raster_drain.sv``, ``u_raster.u_out.u_trans.g_slice[0].u_ram``, 512 x 128, 8 of ``fakeregfile_128x64``, 0
   ``rtl/raster/dgs_raster_drain.sv``, "``u_raster.u_out.u_sum.g_slice[*].u_ram``, 4 of them", 512 x 128, 8 of ``fakeregfile_128x64``, 0
   ``rtl/writer/dgs_tile_writer.sv``, ``u_tile_writer.u_beats``, 577 x 32, 13 of ``fakeregfile_32x46``, 672

The worst shape left is the binner's read-back buffer (531 x 256). We propose
to give its 19 words past 512 a ninth column of two macros, which is not made
yet.

Layout
------

The default block is far past the 40,000 cells above which the requirements
let a block be laid out unit by unit (the block around its black-box rows
alone is about 2.6 million cells), so ``make pnr`` lays out the units below,
each as a run of its own from ``syn/config.mk`` and ``syn/dgs_top.sdc``,
three at a time (``PNR_JOBS``). The binner starts first, and the runs of over
3.7 GB (the projection, the lane row, the array, the tile writer and the
1,024-entry sorter) wait for it, so that its peak of about 12 GB meets at most
7.1 GB of other runs. ``PNR_RUNS`` holds
fetch, the control unit, the memory port, splat fetch, SH, the projection,
the tile writer, the binner and the sorter at their default sizes, the lane
row of the 256-lane build (``raster_row``), the sorter at 1,024 entries
(``sorter1024``, the smallest build that the tests run), the binner's
coverage block (``binner_cover``) and the default array around 16 hardened
rows (``raster``, after the row, whose abstract it takes). The sorter is
laid out at its largest and smallest tested sizes, not at 2,048 entries.

Each run's settings are one line in ``syn/config.mk``: core utilization,
placement density and the macro halo (left and right, and above and below).
The flow repairs hold at both corners after clock tree synthesis and again
after global routing. These settings differ from the stock flow:

- The macro halo is 5 um on the left and right in the memory port, splat
  fetch, the projection, the sorter at both sizes and the binner, because the
  register files' pins lie along a side edge (see "Macro pin access").
- Splat fetch, the memory port, the sorter at both sizes and the tile writer
  repair hold to a margin (10, 20, 20, 20 and 15 ps,
  ``PNR_HOLD_MARGIN_<run>``), because detailed routing takes back a few
  picoseconds at RAM macro write data pins that the wrappers drive from a
  register through one cell.
- The tile writer, the 4,096-entry sorter, the binner and the memory port
  repair hold once more on the routed design (``PNR_ROUTE_HOLD_MARGIN_<run>``,
  2 ps, in the hook after detailed routing). It extracts parasitics from the
  routes, routes the changed nets again and keeps a round only if timing gets
  better, for at most two rounds. What detailed routing took back at those
  pins varied from 3 to 17 ps, so a margin alone cannot be sized ahead of a
  run.
- Pins may take every routing track of their layers (``PLACE_PINS_ARGS``),
  because the 512-bit beats of a unit need more pin slots than the perimeter
  of a die at 40% utilization has at every second track.
- ``syn/sta.tcl`` runs after the final report and writes ``signoff.txt`` with
  the slacks of each corner, the cells, area and macros, the signal nets that
  have no wire and the five worst paths of each kind per corner.
- ``syn/pnr_report.py`` prints each run's hold buffers, as inserted by the
  hold repair after the clock tree, after global routing and in all (the
  repair after detailed routing included). The log lines that it reads are
  named in ``tools/``, and a run whose logs lack them fails the report.

Macro pin access
~~~~~~~~~~~~~~~~

Each register-file macro has its signal pins on M4, as 24 nm squares along
one vertical edge, and its own supply straps cross it on M4. In
``fakeregfile_128x64`` the straps begin 48 nm from the edge, 24 nm from the
inner end of each pin. An M5-M4 via on a pin has a 46 nm M4 pad, which then
breaks the spacing, end-of-line and keep-out rules against the strap or
shorts to it. ``syn/macro_snap.tcl`` therefore runs after macro placement
(``POST_MACRO_PLACE_TCL``). It shifts each macro by less than one track pitch,
so that its pins lie on M4 tracks and halfway between two M5 tracks, and it
blocks V4 over a 48 nm strip inside each pin edge. The strip begins one cut
spacing (34 nm) inside the cut of the via on the first M5 track outside the
edge, whose pad overlaps the pin, so that via stays legal and no via lands
on the pin or on the first track inside. Without the snap and the blockage
the router left violations at these pins in every run, and with the strip
begun at the pin's inner end, 24 nm from that via, the binner kept 15.

Layout results
~~~~~~~~~~~~~~

Slacks are in picoseconds and area in square micrometres, with the macros
included and fill, tap and end cells left out. Setup is given as worst slack
and total negative slack, hold as worst slack, and recovery and removal as
the worst slack of each at the asynchronous reset pins. Time is the wall
time of layout and of the equivalence check. "x as any value" means that
the reference holds x (a read past the end of an array or a constant) and
the proof takes it as any value of the netlist.

.. csv-table::
   :header: "Make target", "Commit", "Cells", "Area", "Macros", "Setup WC", "Hold WC", "Recovery / removal WC", "Setup BC", "Hold BC", "Recovery / removal BC", "Unrouted nets, DRC", "Equivalence", "Time (s)", "Peak (GB)"
   :widths: 10, 6, 6, 7, 4, 8, 5, 9, 7, 5, 9, 6, 9, 7, 4

   ``pnr-fetch``, 1133734, "29,261", "3,824.3", 0, "+210.9, 0.0", +19.4, "+1,557.1 / +62.8", "+844.7, 0.0", +14.9, "+1,673.1 / +41.9", "0, 0", "proved", "76 + 8", 0.6
   ``pnr-ctrl``, 1133734, "55,182", "9,688.7", 20, "+593.8, 0.0", +30.0, "+1,118.9 / +146.6", "+1,005.0, 0.0", +12.6, "+1,461.4 / +82.2", "0, 0", "proved, x as any value", "129 + 67", 1.1
   ``pnr-mem_port``, 1133734, "82,780", "24,531.8", 49, "+252.7, 0.0", +25.1, "+1,029.2 / +90.3", "+547.2, 0.0", +11.4, "+1,419.4 / +55.0", "0, 0", "proved", "202 + 22", 1.8
   ``pnr-splat_fetch``, 1133734, "138,719", "58,756.5", 268, "+200.9, 0.0", +26.1, "+950.8 / +264.2", "+783.0, 0.0", +9.3, "+1,381.6 / +134.1", "0, 0", "proved, x as any value", "464 + 81", 3.4
   ``pnr-sh``, 1133734, "228,550", "35,260.5", 36, "+224.8, 0.0", +8.8, "+1,483.4 / +55.7", "+1,009.8, 0.0", +3.6, "+1,632.7 / +38.5", "0, 0", "proved, x as any value", "403 + 127", 3.2
   ``pnr-project``, 1133734, "342,773", "46,796.6", 4, "+141.7, 0.0", +21.4, "+1,374.2 / +39.7", "+713.9, 0.0", +6.5, "+1,581.4 / +27.6", "0, 0", "proved", "535 + 189", 4.3
   ``pnr-sorter1024``, 1133734, "262,894", "56,038.8", 66, "+231.1, 0.0", +23.5, "+627.5 / +257.5", "+581.2, 0.0", +11.4, "+1,225.5 / +138.8", "0, 0", "proved, x as any value", "415 + 90", 4.1
   ``pnr-tile_writer``, 1133734, "445,999", "62,354.5", 13, "+141.9, 0.0", +20.6, "+1,236.5 / +45.1", "+703.2, 0.0", +11.1, "+1,511.6 / +38.7", "0, 0", "proved, x as any value", "665 + 177", 5.5
   ``pnr-binner_cover``, 1133734, "244,763", "39,186.2", 20, "+162.1, 0.0", +14.8, "+1,186.4 / +34.0", "+594.5, 0.0", +6.7, "+1,484.8 / +32.8", "0, 0", "proved", "406 + 127", 3.4
   ``pnr-sorter``, 1133734, "264,301", "72,967.7", 72, "+200.7, 0.0", +19.9, "+791.3 / +361.6", "+631.3, 0.0", +13.5, "+1,292.8 / +187.4", "0, 0", "proved, x as any value", "550 + 106", 3.7
   ``pnr-raster_row``, 1133734, "412,119", "55,927.7", 0, "+34.1, 0.0", +10.2, "+162.6 / +124.2", "+108.8, 0.0", +6.3, "+498.2 / +76.3", "0, 0", "proved", "797 + 185", 5.3
   ``pnr-raster``, 1133734, "531,475", "2,008,407.3", 56, "-109.5, -9,794.6", +23.4, "-94.9 / +354.8", "+466.3, 0.0", +6.8, "+793.0 / +205.6", "0, 0", "proved, x as any value", "1,225 + 108", 8.6
   ``pnr-binner``, 1133734, "849,196", "212,153.7", 341, "+141.7, 0.0", +19.1, "+264.7 / +171.3", "+524.0, 0.0", +7.6, "+1,001.6 / +100.4", "0, 0", "proved, x as any value", "2,057 + 434", 11.4

The rows come from one plain ``make pnr`` call on commit 1133734, after
``make synth`` on the same commit, three runs at a time on 8 cores with 3
threads each, beside single top-level tests at first. It took 5,217 s, and 12
of the 13 runs pass. Later commits change comments, a mutant row,
documents, a lint waiver and the release register's simulation model, which
synthesis leaves out (``make synth-raster_shell`` gives the same netlist
byte for byte), and no layout was run after them. The 64-lane array (``pnr-raster64``) and the lanes
alone (``pnr-raster_lane``, ``pnr-raster_lane64``) were not laid out.

The array (``pnr-raster``) misses setup at WC by 109.5 ps (TNS -9,794.6 ps)
and recovery at WC by 94.9 ps. The setup misses run inside the feeds, from
the broadcast copy ``coef_b_q`` into the constant row products ``prod_q``
(-109.5 to -83.8 ps), and inside the setup, from ``rebase1_q`` into
``inner01_q`` (-83.1 ps). The recovery misses run from ``rst_ni`` to the
flag registers of the feed of row 8, in the middle of the stack (-94.9 ps),
through a chain of about 55 buffers. Hold, removal and every check at BC
are met, and the run is proved equal to its RTL. Four layouts of the array
on the way to this commit, each with one part of its changes, missed by
different paths each time, by 36.8 to 882.5 ps, so its margins are smaller
than the spread between layouts; the known issues list the miss.

The table gives the hold buffers that the hold repairs inserted, after the
clock tree, after global routing and in all (the repair after detailed
routing included). Buffers that a later repair removed are not subtracted.

.. csv-table:: Hold buffers of ``make pnr`` on commit 1133734
   :header: "Make target", "After the clock tree", "After global routing", "In all"
   :widths: 25, 25, 25, 25

   ``pnr-fetch``, "0", "78", "78"
   ``pnr-ctrl``, "26", "595", "621"
   ``pnr-mem_port``, "1,951", "371", "2,476"
   ``pnr-splat_fetch``, "308", "726", "1,034"
   ``pnr-sh``, "231", "2,622", "2,855"
   ``pnr-project``, "16,871", "3,812", "20,683"
   ``pnr-sorter1024``, "3,886", "755", "4,641"
   ``pnr-tile_writer``, "35,980", "4,828", "40,808"
   ``pnr-binner_cover``, "1,693", "2,054", "3,747"
   ``pnr-sorter``, "3,895", "641", "4,536"
   ``pnr-raster_row``, "169", "2,726", "2,895"
   ``pnr-raster``, "65,169", "43,786", "109,437"
   ``pnr-binner``, "1,468", "8,646", "11,752"

The tile writer and the projection take 40,808 and 20,683, most of them
after the clock tree, where they repair hold to a margin of 15 and 10 ps
(``PNR_HOLD_MARGIN_<run>``). Where these buffers sit was not traced.

Lane row and array of rows
~~~~~~~~~~~~~~~~~~~~~~~~~~

The blend array is laid out around hardened lane rows. ``pnr-raster_row``
lays out the row of the default build (``synth-raster_row``) as a strip of
16 lanes side by side, one lane high, at 45% utilization (1,340.3 by
85.6 um), routed up to M6. ``syn/row_pins.tcl`` puts the drain chain's
inputs on the bottom edge and each chain output straight above the input of
the same index on the top edge, so that in the stack it meets the row above.
The row's other ports (coefficients, fields, slot control, shifts, flush,
done flag and tag, clock and reset) sit on the left edge. Each lane's chain
pins take a stretch of the edge of their own (``PNR_ROW_LANES=16``), and the
shell and done ports are held within 250 ps of their pins
(``ROW_PORTS_NEAR``). The row's port delays count from its own clock tree,
which reaches its registers 755 to 771 ps after the edge. ``make
pnr-raster_row-abstract`` writes the LEF view and the timing model per
corner that the array run takes (120 s on 3 threads in ``make pnr``).

``pnr-raster`` lays out ``synth-raster_shell`` around 16 copies of that
abstract, through the stock flow's macro mechanism, and its equivalence
check proves the array around black-box rows. ``syn/array_stack.tcl`` stacks
the rows in pixel-row order on the right of the core, row 0 at the top, each
10 um above the next. The output buffer and its RAM macros take a band above
row 0, one line per RAM spread over the rows' width. ``syn/array_die.tcl``
sizes the die and gives the setup (``u_setup``) a square region of its own at
the left edge of the core, level with the middle of the stack. Synthesis
keeps the hierarchy only in register names, so the script takes the setup's
registers by name and adds the logic in front of them that reaches no other
register, macro or output port and that no input port drives. The region is sized for these cells at the
run's 40% utilization, and the placer keeps them inside it and every other
cell out of it. The feeds, the controller and the rest of the shell take a
strip between the region and the rows' input edge, and the room above and
below the region. The grid of ``tools/pdn_array.tcl`` drops M7 straps onto
the rows' M6 straps. ``syn/array_pins.tcl`` puts the pixel port on the top
edge above the band, its ready, valid, tile and row pins in the middle of
it; the splat ports on the left edge just above the setup's region, since
the buffers of a port net beside the region may not stand in it; and the
reset port on the left edge at 0.82 of the core's height
(``PNR_RESET_PIN_HEIGHT``), between the far end of the band and the bottom
rows. Every register of the shell and the output buffer takes its reset
from the port, and each row from a release register beside its pin. The
array places by timing, unlike the 64-lane array (``GPL_TIMING_DRIVEN``),
and the port delays count from the clock tree. Hold
is repaired to a margin of 15 ps before routing and of 5 ps on the routed
design (``PNR_HOLD_MARGIN_raster``, ``PNR_ROUTE_HOLD_MARGIN_raster``),
because at BC the rows' clock pins and their hold times at the row inputs ask
for more than the feeds' last registers give.

``make synth-raster_shell`` in ``make synth`` on commit 1133734, with the
row model of ``synth-raster_row`` on the same commit:

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - cells (registers), area
     - 225,332 (58,528), 43,284.0 um2
   * - setup, layout estimate
     - +75 ps, latest path from a feed's ``coef_b_q`` into its row products
   * - netlist setup at WC, hold at BC before repair
     - +217.6 ps, -22.2 ps
   * - register nets over 16 loads
     - none
   * - operand nets over 16 loads
     - 121, largest 24, none over 32
   * - gate nets over 16 loads, for information
     - 2,052, largest 305

The rows' inputs take most of the array's hold buffers. Clock tree synthesis
in the router balances the shell's tree against the rows' own insertion
delay by default, and the row's timing models carry that delay as clock tree
path times on ``clk_i`` (664 to 795 ps at WC, 404 to 500 ps at BC), which the
abstract step writes with propagated clocks. So the flow needed no change
for it, and the array of commit bef9bf9 was already built that way. In a
layout of that RTL (same settings) the tree brought each row's clock pin 595
to 620 ps ahead of the feed register that drives it at WC and 323 to 333 ps
ahead at BC, while the row asks 688 ps (WC) and 429 ps (BC) of hold at that
input. The tree gives the rows about 85% of their own latency, and the hold
repair fills the remaining 60 to 100 ps of each input bit with buffers. No
other clock tree setting was tried. On today's RTL the array takes about
101,500 hold buffers against about 73,000 on commit bef9bf9, more of them
after global routing, for a reason not traced.

``pnr-raster64`` lays out the 64-lane array (``synth-raster64_shell``)
around 4 rows of the 64-lane build (``pnr-raster_row64``) with the same
scripts, and has not been run. Its row in the table is that of an earlier
array around 64 lane macros, which did not route. Most of its failing ends
were lane inputs that one net drove to all 64 lanes, which every lane now
takes through a register of its own.

Gate-level simulation
---------------------

We simulate the synthesized netlist of the 64-lane, 1,024-entry build with
SH degree 3, the smallest build that the tests cover and that still runs the
smoke scene. ``make synth-top_gl`` joins the block around black-box rows
(``synth-top_gl_shell``) and the row of the 64-lane build
(``synth-raster_row64``), and a wrapper of ``dgs_top``'s shape
(``dv/top/tb_gl_top.sv``) holds the netlist, so the top-level testbench runs
on it unchanged. The simulator takes the platform's cell models with delays
and timing checks off and the macro models of ``rtl/macros``.

.. csv-table:: ``make synth-top_gl SYN_THREADS=4`` on commit 1133734
   :header: "Make target", "Cells", "Registers", "Area (um2)", "Setup estimate (ps)"
   :widths: 34, 16, 16, 16, 18

   "``synth-top_gl_shell``, 4 rows as black boxes", "2,540,290", "549,207", "544,982", +70
   ``synth-raster_row64``, "502,425", "84,233", "70,691", +25

``make synth-top_gl`` took 349 s in all (238 s to synthesize the shell and
45 s the row), after ``make synth`` and ``make pnr`` on the same commit. The netlist timing of both
ran, and, as for every run, its setup figure is not used because wide nets
are not buffered before layout. The joined netlist was not timed.

.. csv-table:: Gate-level tests on the netlist of commit 1133734
   :header: "Make target", "Start", "Checks", "Result"
   :widths: 18, 18, 40, 24

   ``test-gl-reset-x``, "unknown values, reset held 8 clocks", "every bit of valid, ready and last of every channel of both ports, of both response codes and of the interrupt, at each of the 200 clocks after reset; one unknown bit fails the test", "pass, no control output unknown at the end of reset and 14 known for the 200 clocks after it"
   ``test-gl-smoke``, unknown values, ``test-top-smoke``'s scene and checks against the model, "pass, 100% of 32,768 RGBA8 channels within 1 LSB, a job of 5,926 clocks"

The gate-level build leaves the blend array's port unwatched
(``DGS_GATE_LEVEL`` in ``dv/top/tb_gl.f``), because the flat netlist has no
``u_raster`` for the testbench's hierarchical reads. After reset 592 bits
of the data outputs (read data, addresses and write data) are still unknown.
The reset test counts them and does not fail on them, because the ports give
them no meaning while valid is low. A start from random two-state values
took over 12 GB of memory before the scene was loaded and was stopped, so
both runs start from unknown values.

Not run
-------

- ``synth-top`` and ``synth-raster64``, the flat runs of the default block
  and of the 64-lane array, which do not fit the memory of a shared machine.
  ``make synth`` times the default block with the row model instead.
- The unit synthesis runs with macros, but for those with a commit in the
  tables above.
- The 64-lane array around its rows (``pnr-raster64``), and the lanes alone
  (``pnr-raster_lane``, ``pnr-raster_lane64``) on today's RTL.
- Layout of the sorter at 2,048 entries.
