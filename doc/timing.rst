Timing
======

We synthesize the block and each of its units at the slow corner of ASAP7 and
time them against the 2,080 ps clock of ``syn/dgs_top.sdc``. The RAM wrappers
build every array of more than 4,096 bits from the platform's RAM macros and
keep smaller ones in flops. The whole block is built with its lanes as cells
of a timing model, which is written from the netlist of the lane's own run, so
the paths across the lane boundary are timed with the block. Most figures
below are estimates before layout. Sign-off belongs to layout, which takes the same constraints
(``make pnr-<run>`` for one run).

Flow
----

Every run is a make target of ``syn/syn.mk``. The synthesis commands and the
tool that runs them are in ``tools/`` (``tools/synth.mk`` and
``tools/synth.tcl``).

- ``make synth-<run>`` collects the sources of the unit's folders (with the
  package, the common wrappers and the operators), synthesizes the top module
  of the run and then times the netlist at both corners (``make sta-<run>``).
- ``make synth`` times the whole default build at 256 lanes. It
  synthesizes the lane (``synth-raster_lane``), writes its timing model
  (``synth-raster_lane_model``), synthesizes the block around 256 cells of
  that model (``synth-top_shell``) and prints the worst setup slack of the
  two runs, then the timing of the registered unit ports and of the lane
  boundary (see "Whole block").
- Results go to ``build/syn/<run>/``: the netlist, the synthesis log, the
  result summary, path reports, cell usage and the timing reports of both
  corners.

Registers keep the polarity of the RTL, so that the netlists can be proved
against it. The runs use up to ``SYN_THREADS`` threads (4 by default). On
the shared machine the runs of the whole block were made with
``SYN_THREADS=3``.

Corners and libraries
---------------------

.. list-table::
   :header-rows: 1

   * - Corner
     - Libraries (ASAP7 7.5-track RVT, NLDM)
     - Use
   * - Slow (SS, 0.63 V, 100 C)
     - AO, INVBUF, OA, SEQ and SIMPLE, ``*_RVT_SS_*``
     - synthesis and setup
   * - Fast (FF, 0.77 V, 25 C)
     - AO, INVBUF, OA, SEQ and SIMPLE, ``*_RVT_FF_*``
     - hold
   * - One corner
     - RAM macros, ``fakeregfile_*`` and ``fakeram7_*`` of ``SYN_MACROS``
     - both

The platform's barred cells are barred in synthesis too (``*x1p*``, ``*xp*``,
``SDF*``, ``ICG*``). The technology and cell LEFs are read so that wire loads
follow the process.

Constraints
-----------

``syn/dgs_top.sdc`` holds one clock (``clk`` on ``clk_i``) of 2,080 ps with
50 ps of uncertainty for setup and 20 ps for hold. Every data port has a
maximum delay of 600 ps and a minimum delay of 50 ps. Inputs are driven by
``BUFx2`` and outputs carry 2 fF. The reset input goes to the asynchronous
pins of the reset synchronizer and is cut from timing.

Unit runs use the same file. Where the block connects a unit port straight
to a register of the neighbouring unit, the port takes a maximum delay of
250 ps in place of 600 ps. For an input this covers the clock-to-output time
of the source register and the buffer tree that carries it across the block,
and for an output the same tree and the setup time of the capture register.
A load enable of that register still counts as straight, but any other gate
between the port and the register does not. The SDC states the rule once and
lists the ports below, each checked against the RTL of the unit on the other
side. The minimum delay stays at 50 ps on every port.

.. list-table::
   :header-rows: 1

   * - Port
     - Unit run
     - Register in the block
   * - ``job_i``
     - every unit
     - ``job_q`` of the control unit's sequencer
   * - ``rd_weight_i``, ``wr_weight_i``
     - memory port
     - weight registers of the control unit
   * - ``rd_req_valid_i``, ``rd_req_i`` (clients 0 and 2 only)
     - memory port
     - ``req_valid_q`` and ``req_q`` of fetch and the sorter
   * - ``mem_err_client_o``, ``mem_err_write_o``, ``mem_err_addr_o``
     - memory port
     - error capture registers of the control unit (captured under an enable)
   * - ``rd_beat_o``, data bits of client 0 only
     - memory port
     - beat registers ``beat0_q`` and ``raw_q`` of fetch (captured under an enable)
   * - ``term_seq_i``
     - splat fetch, sorter
     - ``cur_tile_q`` of the blend array's control
   * - ``perf_gather_o``
     - splat fetch
     - event register of the performance counters

All other ports of these two units keep the 600 ps budget, because logic lies
between them and the register on the other side, or because we did not
trace them to one. These are the write requests and beats of every client
(the binner selects among three sources, and the tile writer gates its
request with the flush), the read requests of the binner and splat fetch, the
read beats of the binner (into a RAM), the sorter and splat fetch (through
selects), every ready and response port, ``idle_o``,
``mem_err_o``, ``job_start_i`` and ``job_flush_i`` (a decode of the
sequencer state), and the key, splat and ``term_valid_i`` ports of splat
fetch. The AXI ports of the memory port are pins of the block and keep the
budget too. The netlist timing of ``synth-top_shell`` times the paths behind
the registered ports inside the block, and "Registered unit ports" below gives
what it showed. Unit rows measured before the rule are marked (port) where
they start at ``job_i``.

In the block the register on the far side of a port sits behind the same
clock tree as the unit's own registers, while the port delays count from
the ideal clock edge. Once the tree is built, an output therefore loses the
tree's latency and an input gains it, and hold repair pads every input path
by about that latency. A layout run can instead count its port delays from
the clock pin of one of its own registers, the first by name
(``-reference_pin``, set by ``PNR_IO_TREE_<run>`` in ``syn/config.mk``).
Before the tree, clocks are ideal and the delays are as above, and after it
each port sees the tree's latency at that pin, at each corner. The
assumption is that the far register's clock arrives with the same latency,
within the uncertainty. ``pnr-binner``, ``pnr-sorter1024`` and
``pnr-raster64`` set it, and synthesis and netlist timing never do. The
layout runs that set it took the rule from a second copy of the port delays
in the SDC. It now sets each delay once with the reference as an option.
Both forms, read by the router on the lane's layout and written out again,
gave the same constraints with the rule and without it, and ``make
synth-ctrl`` gave the same netlist figures and log.

The RAM macros are timed by their own Liberty files, which give 218 ps from
the clock to the read data, and 50 ps of setup and of hold on every input.
The files hold one corner, so the same figures serve both corners. Runs made
before the wrappers held macros took the wrappers as black boxes, with
outputs valid at 40% of the period (832 ps) and inputs needed by 60%
(1,248 ps). The unit tables below say which runs those are.

Setup slack is the synthesis estimate of the layout, with wires, clock tree
and port buffers. Under a clock that it meets, synthesis trades spare time for
area, so most runs land within a few tens of picoseconds of zero. That does
not mean the logic is deep. The netlist itself is not used for setup, because
its reset net and other wide nets are not buffered until layout (in
``synth-top_shell`` the reset net alone takes 5.5 ns). Hold is timed on the
netlist with ideal clocks and no wires, and recovery and removal are left to
layout.

Hold uncertainty was 50 ps at first, as for setup. Every register that keeps
its value through an enable then failed hold at the fast corner by about
20 ps. Layout of the merger ended 1 ps short of hold, and with a repair
margin of 20 ps it reached the limit of 9,391 hold buffers and ended 16 ps
short. With 20 ps of uncertainty the same layout closed hold with 5,780
buffers, and the hold figures below are all positive.

Results
-------

Area is in square micrometres. In runs with macros it holds the macros, and
in runs with black boxes it leaves them out. Negative setup slack is a
failure. Paths from ports are marked (port).

The unit tables were measured with the RAM wrappers as black boxes, before
the wrappers held macros, except where a row says otherwise. With macros, the
memory port (``make synth-mem_port``) has 56,106 cells, 13,498 registers and
49 macros, an area of 21,477 (13,484 of it in macros), and meets the
estimate with 64 ps to spare.

For most passing runs synthesis also guesses, without loads, how much a build
for speed would leave: 500 to 1,100 ps for the operators, 481 ps for the lane
(256 lanes), 749 ps for the setup stage, 468 ps for the merge node, 481 ps
for the merger, 551 ps for the cover block, 648 ps for fetch and 702 ps for
the control unit. It gives no such figure for the memory port, the sorter,
splat fetch, SH and the lane of the 64-lane build, which sit closer to the
clock.

.. list-table:: Operators
   :header-rows: 1

   * - Make target
     - Module
     - Cells
     - Registers
     - Area
     - Setup slack (ps)
     - Hold slack (ps)
     - Critical path
   * - ``synth-fp32_add``
     - ``dgs_fp32_add``
     - 1,087
     - 71
     - 125
     - +14
     - +12.7
     - stage 1, both operands aligned before the exponent compare picks one
       (the previous form, rerun: 1,106 cells, +1)
   * - ``synth-fp32_mul``
     - ``dgs_fp32_mul``
     - 1,537
     - 118
     - 209
     - +4
     - +13
     - ``b_i`` (port) to ``part_lo_q``, 24x12 partial product of stage 1
   * - ``synth-fp32_madd``
     - ``dgs_fp32_madd``
     - 2,683
     - 253
     - 351
     - +16
     - +8
     - ``b_i`` (port) to ``u_mul.part_lo_q``, as in the multiplier
   * - ``synth-fp32_cmp``
     - ``dgs_fp32_cmp``
     - 229
     - 0
     - 22
     - +17
     - +97
     - ``b_i`` (port) to ``lt_o`` (port), combinational compare
   * - ``synth-fp32_rcp``
     - ``dgs_fp32_rcp``
     - 2,694
     - 252
     - 364
     - +2
     - +8
     - ``seed_q3`` to ``recip_q``, 18x21 multiply and 35-bit subtract of the
       Newton step
   * - ``synth-fp32_rsqrt``
     - ``dgs_fp32_rsqrt``
     - 3,845
     - 244
     - 514
     - +18
     - +8
     - ``u_core.seed_q3`` to ``u_core.rsqrt_q``, Newton step
   * - ``synth-fp32_sqrt``
     - ``dgs_fp32_sqrt``
     - 5,218
     - 366
     - 723
     - +7
     - +8
     - ``a_i`` (port) to ``u_core.seed_q1``, seed table read and first product
   * - ``synth-fp16_to_fp32``
     - ``dgs_fp16_to_fp32``
     - 94
     - 0
     - 9
     - +199
     - +92
     - ``h_i`` (port) to ``f_o`` (port)
   * - ``synth-fp32_to_fp16``
     - ``dgs_fp32_to_fp16``
     - 94
     - 16
     - 11
     - +628
     - +31
     - ``f_i`` (port) to ``h_q``
   * - ``synth-fp32_to_fix``
     - ``dgs_fp32_to_fix``
     - 448
     - 32
     - 52
     - +24
     - +70
     - ``f_i`` (port) to ``fix_q``, shift by the exponent
   * - ``synth-fix_to_fp32``
     - ``dgs_fix_to_fp32``
     - 425
     - 31
     - 47
     - +7
     - +48
     - ``fix_i`` (port) to ``f_q``, negate, leading-zero count, shift and round
       in one stage

.. list-table:: Blend array
   :header-rows: 1

   * - Make target
     - Module
     - Cells
     - Registers
     - Area
     - Setup slack (ps)
     - Hold slack (ps)
     - Critical path
   * - ``synth-raster_lane``
     - ``dgs_raster_lane``, 256 lanes
     - 22,198
     - 2,308
     - 2,961
     - +44
     - +8
     - ``color_i`` (port) to ``g_contrib[3].u_contrib.part_lo_q``, colour
       multiply stage 1
   * - ``synth-raster_lane64``
     - ``dgs_raster_lane``, 64 lanes
     - 28,375
     - 3,727
     - 3,910
     - +38
     - +8
     - ``ctl_i`` (port) to ``u_pair.part_hi_q``, group select of the previous
       factor into the pair multiply
   * - ``synth-raster_setup``
     - ``dgs_raster_setup``
     - 33,677
     - 6,062
     - 4,645
     - +54
     - +8
     - ``u_d_p1`` delay line to ``u_p1w.part_hi_q``, multiplier stage 1
   * - ``synth-raster_shell``
     - ``dgs_raster``, 256 lanes as black boxes
     - 134,971
     - 18,210
     - 28,224
     - +29
     - -22
     - ``u_setup.u_p1w`` to ``u_setup.u_c01h``, binary32 adder, in the layout
       estimate. The netlist before repair misses by 190 ps from the pivot's
       fan-out into the rebase products, and hold is not repaired.
   * - ``synth-raster64_shell``
     - ``dgs_raster``, 64 lanes as black boxes
     - 649,641
     - 171,691
     - 95,382
     - +27
     - +8
     - ``u_setup.u_d_w_gw`` delay line to ``u_setup.u_gw.part_hi_q``,
       multiplier stage 1

The lane recurrences were timed in ``synth-raster_lane`` from the output
register of each operator back to its own first stage, with ideal clocks
(``build/syn/raster_lane/loops.txt``). The transmittance loop (the multiply
``u_trans`` with its forwarding mux) has 510 ps of slack and the colour sums
(the adders ``u_acc`` with their forwarding mux) have 517 ps. Neither loop is
critical.

.. list-table:: Other units
   :header-rows: 1

   * - Make target
     - Module
     - Cells
     - Registers
     - Area
     - Setup slack (ps)
     - Hold slack (ps)
     - Critical path
   * - ``synth-sorter_node``
     - ``dgs_sorter_merge_node``
     - 709
     - 132
     - 91
     - +29
     - +21
     - ``b_key_i`` (port) to ``b_pop_o`` (port), key compare
   * - ``synth-sorter_merger``
     - ``dgs_sorter_merger``
     - 41,996
     - 10,665
     - 6,054
     - +30
     - +12
     - ``read_leaf_q`` to ``g_leaf[14].u_words.count_q``, leaf word counts
   * - ``synth-sorter``
     - ``dgs_sorter``
     - n/a
     - n/a
     - n/a
     - +59
     - -17.6
     - RAMs as macros; netlist setup -1,691 on the prefetch ring's read
       address, an unbuffered net to 32 macro pins
   * - ``synth-mem_port``
     - ``dgs_mem_port``
     - 40,655
     - 10,312
     - 5,891
     - +8
     - +12
     - ``rd_req_i`` (port) to ``rd_req_ready_o`` (port), arbiter grant
   * - ``synth-fetch``
     - ``dgs_fetch``
     - 26,043
     - 6,059
     - 3,540
     - +1
     - +14
     - ``mem_rd_req_ready_i`` (port) to ``req_addr_q``
   * - ``synth-project``
     - ``dgs_project``
     - 315,200
     - 40,985
     - 44,370
     - +16
     - -19.5
     - ``u_meta_out`` delay line to ``u_view.g_jw_row[0].g_jw_col[1].u_cross_term``,
       multiplier stage 1; RAM as macros, netlist setup +148, hold fails at
       the output buffer's macro pins (before the adder and wrapper changes,
       rerun: +3, setup +67, hold -22)
   * - ``synth-sh``
     - ``dgs_sh``
     - 202,350
     - 20,504
     - 26,652
     - +56
     - +2
     - ``g_basis.u_coef_ram`` (black box) to ``u_mul.part_lo_q`` of a product
   * - ``synth-binner_cover``
     - ``dgs_binner_cover``
     - 190,145
     - 46,653
     - 30,390
     - +39
     - +8
     - ``g_lane[0].u_row.c12_q`` to ``g_lane[3].u_row.s_r_part_q``
   * - ``synth-binner``
     - ``dgs_binner``
     - 659,302
     - 149,758
     - 188,015
     - +14
     - -21
     - ``u_cover.g_lane[3].u_row.side_inner_r_q`` to
       ``u_cover.g_lane[3].u_row.xa_r_q``, a 36-bit add of a row lane; RAMs as
       341 macros, netlist setup +76
   * - ``synth-splat_lookup``
     - ``dgs_splat_lookup``
     - 1,453
     - 0
     - 168
     - -26
     - +92
     - ``issued_i`` (port) to ``tags_next_o`` (port), alone it is under two
       port budgets
   * - ``synth-splat_fetch``
     - ``dgs_splat_fetch``
     - 59,043
     - 10,221
     - 45,003
     - +5
     - -5.7
     - RAMs as macros, eight ways, 512-entry regions; meets a 1,980 ps clock
       with 33 ps to spare; hold on the queue pointer to the queue RAM address
   * - ``synth-tile_writer``
     - ``dgs_tile_writer``
     - 372,415
     - 67,330
     - 53,160
     - -85
     - -20.7
     - background copy into a colour multiplier's stage 1; RAM as macros,
       netlist setup +112, hold fails at the beat buffer's macro pins (before
       the adder, wrapper and transmittance changes, rerun: -67, setup +77,
       hold -9.1)
   * - ``synth-ctrl``
     - ``dgs_ctrl``
     - 42,141
     - n/a
     - 7,839
     - n/a
     - -7.2
     - queue in three beats over 20 macros; netlist setup +391

.. list-table:: Whole block
   :header-rows: 1

   * - Make target
     - Module
     - Cells
     - Registers
     - Area
     - Setup slack (ps)
     - Hold slack (ps)
     - Critical path
   * - ``synth-top_shell``
     - ``dgs_top``, default build, 256 lanes as cells of the lane model,
       823 macros
     - 2,230,218 and 256 lane cells
     - 439,301 outside the lanes
     - 508,955 outside the lanes
     - +5
     - -21.9
     - ``u_project.u_cov.g_n_row[1].g_n_col[0].u_sum.y_q`` to
       ``u_project.u_cov.g_minor[1].u_neg.part_lo_q[35]``, multiplier
       stage 1
   * - ``synth-raster_lane``
     - ``dgs_raster_lane``, 256 lanes
     - 26,305
     - 2,860
     - 3,541
     - +7
     - +8.2
     - (lane alone)

Whole block
-----------

The default build does not fit the machine as one flat run. Its 256 lanes
hold 256 x 26,305 cells, so the block comes to about 8.9 million cells, and
``synth-top_shell`` alone takes up to 7.6 GB for 2.2 million. We synthesize one lane
(``synth-raster_lane``) and write a timing model from its netlist
(``synth-raster_lane_model``), one Liberty cell for each corner with the
lane's port arcs, setup and hold checks and pin loads. The block run
(``synth-top_shell``) reads the slow model with the cell libraries, so the
cell takes the place of the lane's text in all 256 places, and its netlist
timing reads both. Every path of the block, those across the lane boundary
included, is thus timed in one run, and only the paths inside a lane are left
to the lane run.

The model is written from the lane netlist with ideal clocks and no wires, as
the netlist timing of every run. It ignores the ``Lanes`` parameter, so it
serves the default build of 256 lanes only, and the gate-level build keeps
its black-box lanes. Inputs that the block ties to constants (``col_i``,
``row_i`` and some bits of ``ctl_i``) are free in the lane run, so the model
times the paths behind them as if they switched.

.. list-table:: Default build at 256 lanes, RTL commit c4e12a8
   :header-rows: 1

   * - Figure
     - Value
     - Make target
   * - Worst setup slack, estimate of layout
     - +5 ps (block with lane models +5, lane alone +7)
     - ``synth-top_shell``, ``synth-raster_lane`` (``make synth`` prints the
       lesser)
   * - Total negative setup slack, estimate of layout
     - 0 ps, no path fails
     - ``synth-top_shell``, ``synth-raster_lane``
   * - Cell area, macros included
     - 1,415,508 um2 (the block 508,955 and 256 x 3,541)
     - ``synth-top_shell``
   * - Area of macros
     - 188,828 um2
     - ``synth-top_shell``
   * - Registers
     - 1,171,461 (the block 439,301 and 256 x 2,860)
     - ``synth-top_shell``, ``synth-raster_lane``
   * - Macros
     - 823 (507 ``fakeregfile_128x64``, 13 ``fakeregfile_64x64``, 295
       ``fakeregfile_32x46``, 8 ``fakeram7_256x256``)
     - ``synth-top_shell``
   * - Worst hold slack on the netlist, fast corner, ideal clocks
     - -21.9 ps (block), +8.2 ps (lane)
     - ``synth-top_shell``, ``synth-raster_lane``

The figures come from the targets that ``make synth`` runs, each run on its
own on 3 threads (``SYN_THREADS=3``), and from its last step, which we ran
on their results. The lane's sources have not changed since RTL commit
630184f, where its run and model were made. ``synth-top_shell`` took 797 s
of synthesis (1,094 s of CPU) and 883 s with its netlist timing, with a peak
of 9.0 GB. A first run on RTL commit 630184f took 2,183 s of synthesis, while
the machine carried a load of 20 to 60 and was at times out of memory, and
gave +4 ps. The lane took 18 s and its model about 3 minutes. The estimate
gives the four latest paths of each kind only, so the total negative slack
above is what the estimate reports as failing (none), not a sum over all
endpoints. The latest paths of the block run inside the projection unit and
the tile writer, so no path across a unit or lane boundary is among them.

Netlist timing misses setup by 65,787 ps. One inverter drives the shift
input of all 256 lanes, so its slew reaches tens of nanoseconds and the
setup tables of the lane model are read far outside their range. The netlist
holds no buffer trees, which layout builds, so this figure is no measure of
the design. The synthesis report of slacks before repair, with ideal clocks
and wires by fan-out alone, gives -1,983 ps worst, at the forward registers
of SH's coefficient RAM.

.. list-table:: Paths at the lane boundary, netlist timing
   :header-rows: 1

   * - Paths
     - Worst slack (ps)
     - Net at the lane pin
   * - Into a lane, setup, slow corner
     - -65,787
     - fan-out 256, the shared shift input
   * - Out of a lane, setup, slow corner
     - +135.3
     - fan-out 1, a colour sum into an output join adder
       (``u_raster.u_out.g_col[1].g_ch[3].u_join``)
   * - Into a lane, hold, fast corner
     - +28.2
     - fan-out 1
   * - Out of a lane, hold, fast corner
     - +23.6
     - fan-out 1, ``trans_bank_o``

The paths out of the lanes drive few loads, so their netlist figures stand
for the design, and they meet. The paths into the lanes are broadcast, and
only the estimate, which builds their trees, times them. Its figure holds
them, and they are not among its latest paths.

Hold fails on the netlist by up to 21.9 ps, with -248,022 ps in all, where a
register drives a data, address or enable pin of a macro with no logic
between. The macros ask 50 ps of hold, and the netlist is timed with ideal
clocks and no wires. Layout must repair these with hold buffers, which has
not been run on the whole block.

The first run of the block around black-box lanes, with 840 macros,
missed the estimate by 17 ps: from the job register ``u_ctrl.u_seq.job_q``
into the first stage of an adder of SH (``u_sh.g_channel[1]...u_add.sign_q``,
-17 and -16 ps), and from a lane's colour sum into the output join adders of
the array (``u_raster.u_out.g_col[9].g_ch[2].u_join.sign_q``, -5 and -4 ps).
Both ended at the sign of ``dgs_fp32_add``, which waited for the zero test of
the whole sum. The adder now takes an exact zero from the operands (equal
magnitudes of opposite sign, or two zeros), and the second run met.

The write channel of the memory port, which missed by 64 ps in the last run
with black-box RAMs, passed with 212 ps in that second run
(``u_mem_port.u_wr.u_w_fifo.rd_ptr_q`` to ``m_axi_wlast_o``).

Registered unit ports
~~~~~~~~~~~~~~~~~~~~~

The netlist timing of the block also times the paths behind the ports that
take 250 ps in the unit runs (``build/syn/top_shell/borders.txt``). In the
flat netlist only registers and macros keep the names of their units, so the
port is placed by the cells. On an input it is the first pin after the
source register and the buffers and inverters that follow it, and the figure
is the arrival there, clock-to-output included. On an output it is the last
pin before the buffers, the inverters and one enable cell in front of the
capture register, and the figure is the delay from there to the register with
its setup time. The worst of 200 paths is taken for each port and unit. The
netlist has no wires and no buffer trees, so the figures leave out the tree
across the block that the 250 ps is meant to cover.

.. list-table:: Registered unit ports in the block, netlist timing (``make synth-top_shell``)
   :header-rows: 1

   * - Port
     - Unit
     - Figure (ps)
     - Fan-out of the net
     - Worst path slack (ps)
   * - ``job_i``
     - memory port, sorter, splat fetch
     - 121.9
     - 6
     - +378.9 or more
   * - ``job_i``
     - binner
     - 133.3
     - 1
     - +463.5
   * - ``job_i``
     - fetch
     - 342.7
     - 219
     - +459.2
   * - ``job_i``
     - projection
     - 2,361.9
     - 259
     - -1,043.2
   * - ``job_i``
     - SH
     - 230.3
     - 9
     - +287.6
   * - ``job_i``
     - blend array
     - 2,239.9
     - 257 (``alpha_cap_i`` of every lane)
     - -2,225.4
   * - ``job_i``
     - tile writer
     - 111.3
     - 4
     - +1,869.8
   * - ``rd_weight_i``, ``wr_weight_i``
     - memory port
     - 101.5, 97.2
     - 4, 5
     - +897.2, +907.6
   * - ``rd_req_valid_i``, ``rd_req_i`` (clients 0 and 2)
     - memory port
     - 133.5, 125.9
     - 9, 9
     - +651.4, +684.8
   * - ``term_seq_i``
     - splat fetch, sorter
     - 160.1
     - 16
     - -476.1, +734.7
   * - ``mem_err_client_o``, ``mem_err_write_o``, ``mem_err_addr_o``
     - memory port
     - 319.8
     - 46
     - +1,448.6
   * - ``rd_beat_o`` (client 0)
     - memory port
     - 336.6
     - 6
     - +1,358.8
   * - ``perf_gather_o``
     - splat fetch
     - 105.9
     - 36
     - +1,144.7

The check showed this:

- Where the source register drives up to 16 loads, the register and its
  inverter take 97 to 230 ps, so 250 ps leaves 20 to 153 ps for the tree
  across the block. For the memory port, the binner, the sorter, splat
  fetch, SH and the tile writer the budget holds in the netlist.
- Three fields of ``job_q`` drive one net each to far more loads: 219 in
  fetch, 259 in the projection unit and 257 in the blend array, where every
  lane reads ``alpha_cap_i``. Unbuffered, they arrive at 343, 2,362 and
  2,240 ps. The 250 ps is not confirmed for these ports. A tree over the
  whole array has to reach all 256 lanes in 250 ps, and no layout has timed
  it. The estimate builds such trees and meets the clock, so its end-to-end
  figure is the one that holds until layout.
- The output figures take the worst path to the capture registers. Those
  of ``mem_err_*`` (319.8 ps) and ``rd_beat_o`` (336.6 ps) run through the
  capture enable, which comes from the valid ports (``mem_err_o`` and the
  beat valid) that keep the 600 ps budget, so they are not figures of the
  data bits. We did not separate the data bits, because their pins have no
  names in the flat netlist. ``perf_gather_o`` takes 105.9 ps.
- The negative slacks of the projection and the blend array follow from
  the unbuffered job field itself. That of splat fetch (-476.1 ps) lies
  beyond the port, whose figure is 160.1 ps, and we did not trace it further.
  The estimate meets the clock on all of these paths.

Failing paths
-------------

These are to be fixed in the RTL. The clock stays at 2,080 ps.

.. list-table::
   :header-rows: 1

   * - Make target
     - Path
     - Diagnosis
   * - ``synth-binner``
     - counter RAM reads into RAM writes in the coverage row lanes, and the
       scatter's burst arbiter to ``mem_wr_req_o``
     - The estimate misses by 57 ps, and timing of the netlist passes with
       +122 ps. Paths at the black-box RAMs must be timed again with the
       macros' own models.
   * - ``synth-tile_writer``
     - a background copy, the row register or a reciprocal output into the
       first stage of a multiplier
     - The job fields are now registered, with one kept copy of the
       background per four pixels. The estimate misses by 39 ps and netlist
       timing passes with +110 ps. The multiplier alone has 4 ps to spare, so
       little more can come off in the writer.
   * - ``synth-project``
     - a multiplier's output register into the first stage of an adder
       (``u_world`` rotation sums)
     - The job fields are registered in the unit at the start pulse, and the
       floor of the eigenvalue discriminant has a clock of its own, so none
       of the 50 worst ends is reached from a port. The estimate misses by
       20 ps and netlist timing passes with +165 ps. No logic of the unit
       stands in front of the failing adder stage.
   * - ``synth-top_shell``
     - none fails. The latest path, with 4.8 ps to spare, runs inside the
       projection unit (a sum of ``u_project.u_cov`` into a multiplier's
       stage 1).
     - In the earlier run with black-box lanes the latest path, with 0.4 ps
       to spare, ran from ``u_binner.half_base`` to the write data of the
       macro in ``u_mem_port.u_wr.u_addr_ram``, formed in the binner and
       written in the same clock. It is no longer among the four latest.
       The sign paths of the first run are fixed (see "Whole block").
   * - ``synth-splat_lookup``
     - ``issued_i`` to ``tags_next_o``
     - Combinational module run alone. Inside ``synth-splat_fetch`` it meets
       timing.

Paths from ``job_i`` fail only under the port budget of a unit run. In the
whole block they start at the job register of the control unit, and none of
them fails in the estimate of ``synth-top_shell``.

Macros
------

Arrays of more than 4,096 bits are built from the platform's macros inside
the wrappers (``dgs_ram_macro_1r1w`` and ``dgs_ram_macro_1rw`` in
``rtl/common``). Smaller arrays stay in flops. The one-read one-write wrapper
takes register files, which have a read and a write port and a bit mask. The
single-port wrapper takes the single-port RAMs, which have no mask.

.. list-table::
   :header-rows: 1

   * - Macro
     - Words x bits
     - Outline (um)
     - Used by
   * - ``fakeregfile_128x64``
     - 128 x 64
     - 8.36 x 33.6
     - ``dgs_ram_1r1w``
   * - ``fakeregfile_64x64``
     - 64 x 64
     - 8.36 x 28.0
     - ``dgs_ram_1r1w``
   * - ``fakeregfile_32x46``
     - 32 x 46
     - 6.08 x 16.8
     - ``dgs_ram_1r1w``
   * - ``fakeram7_256x256``
     - 256 x 256
     - 33.25 x 84.0
     - ``dgs_ram_1rw``
   * - ``fakeram7_64x256``
     - 64 x 256
     - 33.25 x 46.8
     - ``dgs_ram_1rw``
   * - ``fakeram7_128x64``
     - 128 x 64
     - 16.72 x 21.6
     - ``dgs_ram_1rw``
   * - ``fakeram7_2048x39``
     - 2,048 x 39
     - 20.33 x 166.6
     - ``dgs_ram_1rw``

For each shape the wrapper takes the macro with the smallest total
footprint, counted as the outline with the 2 um placement halo on every side
(``dgs_ram_pkg``). Macros are placed side by side for width and in banks for
depth. The depth is rounded up to whole banks, and the bank and word of a
read are registered to select the read data. Where a word is at most half
the width of a register file, two or more words share a macro row. The low
address bits then pick the word, and the write mask writes that word alone.
Read latency and read-during-write behaviour are those of the flop arrays:
read data comes one clock after the read and holds until the next read, and
a read of the address being written returns the old word.

The platform's files state neither what a register file returns on a read
of the row being written, nor what a single-port RAM's read data does during
a write. The wrappers therefore give these results themselves, whatever the
macros do:

- ``dgs_ram_macro_1r1w`` registers the write (enable, address and data) and
  writes the macros one clock later. A read in that clock of the word held in
  the write register takes the word from there (a second register holds it
  until the next read), and the macros' own read data of that row is not
  used. A read of the word being written at the wrapper's port reaches the
  macros a clock before the write, so it returns the old word. The write
  inputs of every register file macro thus come straight from registers.
- ``dgs_ram_macro_1rw`` takes the read word in the clock after its read and
  keeps it until the next read, so a write does not change ``rdata_o``.

Both cost flops: a write register and a forward register of the word width
for each two-port wrapper with macros, and a hold register of the word width
for each single-port one. Over the instances of the table below that comes to
about 35,000 flops (17,331 bits of write data, as many of forward data and
512 of read data) in the default build. The flop arrays need neither. A
register output now drives every write pin of the register files, so
netlist hold with ideal clocks fails at those pins by about 20 ps until
layout inserts hold buffers. Of the runs with macros only ``synth-project``,
``synth-tile_writer`` and ``synth-fp32_add`` were repeated with these
registers. The other rows with macros (memory port, sorter, binner, splat
fetch, control unit and ``synth-top_shell``) were measured before them.

We wrote the macros' simulation models in ``rtl/macros`` from the pin names
of their LEF and Liberty files. By default a register file returns the old
word on a read of the row being written and a single-port RAM holds its read
data through a write. The define ``DGS_MACRO_NEW_DATA`` makes them return the
new word instead, and ``DGS_MACRO_X_DATA`` unknown bits. A register file with
a write mask is taken to return the stored value in bits outside the mask.
Synthesis reads the platform's Liberty files instead of the models.
``make test-ram`` runs every wrapper shape of the six builds against a plain
array under random traffic, with shapes that reach the other macros and word
packing, once with each of the three model behaviours. One address in eight
repeats the last write, so that reads from the write register occur.
Wrappers that leave both cases to the macros, as ours did at first, fail the
runs with new and with unknown read data (17,764 errors in 132,336 reads
each).

The table lists the wrapper instances of the default build with their
macros. Wasted bits are those of the macros that hold no data, per instance.

.. list-table::
   :header-rows: 1

   * - File
     - Instance
     - Bits x words
     - Macros per instance
     - Wasted bits per instance
   * - ``rtl/ctrl/dgs_ctrl_queue.sv``
     - ``u_ctrl.u_queue.u_ram``
     - 894 x 32
     - 20 of ``fakeregfile_32x46``
     - 7,992
   * - ``rtl/mem/dgs_mem_rd.sv``
     - ``u_mem_port.u_rd.u_addr_ram``
     - 40 x 128
     - 1 of ``fakeregfile_128x64``
     - 3,072
   * - ``rtl/mem/dgs_mem_rob.sv``
     - ``u_mem_port.u_rd.g_share[*].g_rob.u_rob.u_ram``, 2 of them
     - 512 x 256
     - 16 of ``fakeregfile_128x64``
     - 0
   * - ``rtl/mem/dgs_mem_rob.sv``
     - ``u_mem_port.u_rd.g_share[*].g_rob.u_rob.u_ram``, 2 of them
     - 512 x 128
     - 8 of ``fakeregfile_128x64``
     - 0
   * - ``rtl/front/dgs_front_outbuf.sv``
     - ``u_project.u_outbuf.u_ram``
     - 256 x 128
     - 4 of ``fakeregfile_128x64``
     - 0
   * - ``rtl/front/dgs_sh.sv``
     - ``u_sh.g_basis.u_coef_ram``
     - 1,536 x 32
     - 34 of ``fakeregfile_32x46``
     - 896
   * - ``rtl/front/dgs_front_outbuf.sv``
     - ``u_sh.u_outbuf.u_ram``
     - 117 x 64
     - 2 of ``fakeregfile_64x64``
     - 704
   * - ``rtl/binner/dgs_binner_recwr.sv``
     - ``u_binner.u_recwr.u_even``
     - 256 x 64
     - 4 of ``fakeregfile_64x64``
     - 0
   * - ``rtl/binner/dgs_binner_recwr.sv``
     - ``u_binner.u_recwr.u_odd``
     - 256 x 64
     - 4 of ``fakeregfile_64x64``
     - 0
   * - ``rtl/binner/dgs_binner_delay.sv``
     - ``u_binner.u_cover.g_setup[*].u_recip_delay.g_ram.u_line``, 2 of them
     - 226 x 32
     - 5 of ``fakeregfile_32x46``
     - 128
   * - ``rtl/binner/dgs_binner_delay.sv``
     - ``u_binner.u_cover.g_setup[*].u_sqrt_delay.g_ram.u_line``, 2 of them
     - 298 x 32
     - 7 of ``fakeregfile_32x46``
     - 768
   * - ``rtl/binner/dgs_binner_delay.sv``
     - ``u_binner.u_cover.u_group_delay.g_ram.u_line``
     - 161 x 64
     - 3 of ``fakeregfile_64x64``
     - 1,984
   * - ``rtl/binner/dgs_binner_count.sv``
     - ``u_binner.u_count.g_bank[*].u_start``, 8 of them
     - 60 x 720
     - 6 of ``fakeregfile_128x64``
     - 5,952
   * - ``rtl/binner/dgs_binner_count.sv``
     - ``u_binner.u_count.g_bank[*].u_end``, 8 of them
     - 60 x 720
     - 6 of ``fakeregfile_128x64``
     - 5,952
   * - ``rtl/binner/dgs_binner_readback.sv``
     - ``u_binner.u_readback.u_buf``
     - 531 x 256
     - 18 of ``fakeregfile_128x64``
     - 11,520
   * - ``rtl/binner/dgs_binner_wcb.sv``
     - ``u_binner.u_scatter.g_bank[*].u_wcb.u_state``, 16 of them
     - 49 x 510
     - 4 of ``fakeregfile_128x64``
     - 7,778
   * - ``rtl/binner/dgs_binner_wcb.sv``
     - ``u_binner.u_scatter.g_bank[*].u_wcb.g_keys[*].u_keys``, 32 of them
     - 64 x 512
     - 4 of ``fakeregfile_128x64``
     - 0
   * - ``rtl/sorter/dgs_sorter_spill.sv``
     - ``u_sorter.u_spill.g_ring[*].u_ram``, 2 of them
     - 256 x 512
     - 16 of ``fakeregfile_128x64``
     - 0
   * - ``rtl/sorter/dgs_sorter_run_writer.sv``
     - ``u_sorter.u_spill.u_writer.u_ring``
     - 513 x 32
     - 12 of ``fakeregfile_32x46``
     - 1,248
   * - ``rtl/sorter/dgs_sorter.sv``
     - ``u_sorter.g_bank[*].u_ram``, 2 of them
     - 256 x 1,024
     - 4 of ``fakeram7_256x256``
     - 0
   * - ``rtl/splat/dgs_splat_fetch.sv``
     - ``u_splat_fetch.g_tags[*].g_copy[*].u_tags``, 16 of them
     - 528 x 32
     - 12 of ``fakeregfile_32x46``
     - 768
   * - ``rtl/splat/dgs_splat_fetch.sv``
     - ``u_splat_fetch.g_data[*].u_data``, 2 of them
     - 256 x 1,024
     - 32 of ``fakeregfile_128x64``
     - 0
   * - ``rtl/splat/dgs_splat_queue.sv``
     - ``u_splat_fetch.g_region[*].u_queue.u_ram``, 3 of them
     - 62 x 512
     - 4 of ``fakeregfile_128x64``
     - 1,024
   * - ``rtl/raster/dgs_raster_drain.sv``
     - ``u_raster.u_out.u_trans.u_ram``
     - 512 x 128
     - 8 of ``fakeregfile_128x64``
     - 0
   * - ``rtl/raster/dgs_raster_drain.sv``
     - ``u_raster.u_out.u_sum.u_ram``
     - 2,048 x 128
     - 32 of ``fakeregfile_128x64``
     - 0
   * - ``rtl/writer/dgs_tile_writer.sv``
     - ``u_tile_writer.u_beats``
     - 577 x 32
     - 13 of ``fakeregfile_32x46``
     - 672

The default build took 801 macros (645 of ``fakeregfile_128x64``, 45 of
``fakeregfile_64x64``, 103 of ``fakeregfile_32x46`` and 8 of
``fakeram7_256x256``), which wasted 1,329,632 bits in all before the last two
restructurings. The job queue, the read buffer shares, the write addresses of
the memory port and the projection output buffer were restructured in their
units, which took the count down from 858 (see their unit notes). The blend
array's output RAMs then went from 96 to 128 words, eight tile places, in the
same 40 macros. The binner now keeps three counts in each counter word and a
fill state of 49 bits in 510 words, which takes it from 485 to 341 macros and
from 1,218,304 to 234,976 unused bits (``make synth-binner``), so the default
build should come to 657 macros. The whole block has not been synthesized
again since. We propose the following change for the shape left, which is
not made yet.

- ``dgs_binner_readback`` (531 x 256): 19 bits past 512 take a ninth
  column of two macros.

No wrapper takes a partial write. The binner's counters write whole words,
because every update and conversion has read its word two clocks before.

Layout
------

Layout takes one unit at a time. The default block is far past the size that
the stock flow lays out on one shared machine (the block with black-box lanes
alone is about 2 million cells), so ``make pnr`` lays out the units below,
each as its own synthesis run, from ``syn/config.mk`` and
``syn/dgs_top.sdc``. ``make synth`` still synthesizes and times the whole
default build as before.

``PNR_RUNS`` holds the fetch unit, the control unit, the memory port, splat
fetch, SH, the projection, the tile writer, the binner and the sorter at
their default sizes, one blend lane (``raster_lane``), the sorter at a
reduced size of 1,024 entries (``sorter1024``), the smallest build that the
tests run, and the binner's coverage block (``binner_cover``). The lane of
the 64-lane build and the array around hardened lanes are described under
"Layout results".

- ``make pnr-<run>`` synthesizes the run (``synth-<run>``), hands its
  netlist and constraints to the stock OpenROAD flow for ASAP7 and runs it
  through routing and the final report, at both corners. The flow is kept
  from synthesizing again, so the netlist is laid out as synthesized. The
  routed netlist is then proved equal to the RTL by the equivalence tool,
  with the RAM macros compared at their pins.
- ``make pnr`` runs every run of ``PNR_RUNS`` in ``syn/pnr.mk``, goes on past
  a run that fails, and ends with ``syn/pnr_report.py`` over all of them.
- ``syn/pnr_report.py`` prints, for each run, the cells, area and macros,
  the worst setup slack, total negative slack and worst hold slack at WC and
  BC, the unrouted nets, the router's DRC count, the equivalence result and
  the run times. It fails a run on a missing report or line, a line that it
  cannot parse, negative slack, an unrouted net, a DRC violation or anything
  but a proof.
- The work folders are ``build/pnr/<run>/``, with the flow's ``logs/``,
  ``reports/`` and ``results/``, and ``eq/`` for the equivalence check.

The settings that differ between runs (core utilization, placement density
and the macro halo, left and right apart from above and below) are one line
per run in ``syn/config.mk``, where a run can also set a hold repair margin
(10 ps in splat fetch, 0 elsewhere). The platform's ``fakeram7_*`` and
``fakeregfile_*`` LEF and Liberty files are read where the platform keeps
them. The macro files have one corner, so the same macro timing serves WC and
BC. The flow places the macros with a halo of 2 um, widened to 5 um on the
left and right in the memory port and splat fetch (see below), and repairs
hold at both corners after clock tree synthesis and again after global
routing, which is where the hold misses at macro inputs driven straight from
registers are fixed.

Four steps are added to the stock flow.

- ``syn/macro_snap.tcl`` runs after macro placement
  (``POST_MACRO_PLACE_TCL``) and shifts each macro by less than one track
  pitch, so that its M4 pins lie on M4 tracks and halfway between two M5
  tracks. It also blocks V4 over a 48 nm strip just inside each pin edge.
  The reason is given under "Macro pin access".
- Pins may take every routing track of their layers
  (``PLACE_PINS_ARGS``), because the 512-bit beats of a unit need more pin
  slots than the perimeter of a 40% die has at every second track.
- ``syn/sta.tcl`` runs after the final report (``POST_FINAL_REPORT_TCL``)
  and writes ``signoff.txt`` with the slacks of each corner, the cells, area
  and macros, and the signal nets that have no wire, and the five worst paths
  of each kind per corner.
- Runs that set a route hold margin in ``syn/config.mk`` repair hold once
  more after detailed routing (``POST_DETAIL_ROUTE_TCL``), on parasitics
  extracted from the routes, and route the changed nets again. The router's
  command for this is in ``tools/``. It mends the few picoseconds that
  detailed routing takes back at RAM macro write data pins, which a margin on
  the earlier repairs could not be sized for.

Macro pin access
~~~~~~~~~~~~~~~~

Each register-file macro has its signal pins on M4, as 24 nm squares along
one vertical edge. M1 to M3 are blocked over the whole macro and M4 from
100 nm inside the edge. The macro's own VDD and VSS straps cross it on M4.
In ``fakeregfile_128x64`` they begin 48 nm from the edge, which leaves 24 nm
between the inner end of each pin and a strap. In ``fakeregfile_64x64`` and
``fakeregfile_32x46`` they begin 96 nm from the edge.

The router reaches such a pin either with an M4 wire from outside the macro
or with an M5-M4 via. The M4 pad of that via is 46 nm long, so a via placed
on the pin (with the patch that the router adds for the M4 minimum area)
reaches into the 24 nm gap. It then breaks the M4 spacing, end-of-line and
keep-out rules against the strap, or shorts to it. The macro placer sets the
x position of a macro freely, and the router puts the via on the pin where
an M5 track passes over it. In the first run of ``make pnr-mem_port``, 21 of
the 49 macros had an M5 track within 11 nm of their pin column, and they
carried 4,494 of the 4,989 violations. The 28 others carried 444.

``syn/macro_snap.tcl`` therefore moves every macro so that its pin column
lies halfway between two M5 tracks (and its pins on M4 tracks, where the
placer already puts them). The router then finds no via on a pin and reaches
the pins with M4 wires or with vias just outside the macro edge. With this
step alone, the memory port was left with 399 violations, 388 of them at one
macro whose pins faced a pinless macro edge 3.3 um away, in a channel that
the die's edge closes at one end.
The halo of 5 um on the left and right of the macros in the memory port and
splat fetch keeps every pin edge at least 5 um from the next macro. The
placer still puts macros back to back on their pinless edges. With the snap
and the wider halo, 12 violations were left at four macros, where the router
had placed a via on the first M5 track inside the pin edge, whose M4 pad
reaches the strap. The V4 blockage over that track removed them, and
``make pnr-mem_port`` then routed with no violation.

Layout results
~~~~~~~~~~~~~~

Slacks are in picoseconds and area in square micrometres, with the macros
included and fill, tap and end cells left out. Setup is given as worst
slack and total negative slack, hold as worst slack. Time is the wall time
of layout and of the equivalence check. The rows come from these runs:

- fetch: RTL commit 1256976, 3 threads, at a machine load of 40 to 70;
- splat fetch: RTL commit f3eda4e with the registered-port rule of
  "Constraints", 3 threads, at a load of 8 to 20;
- SH and the projection: RTL commit 7829d32, 2 threads;
- the binner's coverage block: RTL commit e8a677f, 3 threads;
- the tile writer: RTL commit 630184f, 3 threads, with the repair after
  routing (see "Runs from RTL commit 630184f"), in place of its row of
  e8a677f (-2.3 ps of hold at BC);
- the 64-lane build's lane: commit 865efe3 (RTL of 630184f), 6 threads;
- the binner: its second run, commit 114ce44, 5 threads (see "Second
  binner run"), in place of its first (-497.1 ps of setup at WC);
- the control unit, the memory port, the sorter at both sizes and the lane
  of the 256-lane build: the final RTL, 2 to 6 threads (see "Runs on the
  final RTL"), in place of earlier rows that that section gives.

The RTL of every unit in these rows is that of the final RTL (commit
743eefe), apart from comments.

.. list-table::
   :header-rows: 1

   * - Make target
     - Cells
     - Area
     - Macros
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Unrouted nets, DRC
     - Equivalence
     - Time (s)
   * - ``pnr-fetch``
     - 32,647
     - 4,086
     - 0
     - +23.4, 0
     - +50.8
     - +664.4, 0
     - +12.0
     - 0, 0
     - proved
     - 1,348 + 83
   * - ``pnr-raster_lane``
     - 31,780
     - 3,983.2
     - 0
     - +67.8, 0
     - +39.5
     - +764.9, 0
     - +6.9
     - 0, 0
     - proved
     - 98 + 17
   * - ``pnr-ctrl``
     - 58,730
     - 10,015.4
     - 20
     - +672.9, 0
     - +47.4
     - +1,058.0, 0
     - +8.1
     - 0, 0
     - proved, x as any value
     - 247 + 115
   * - ``pnr-mem_port``
     - 119,759
     - 28,255.2
     - 49
     - +74.6, 0
     - +66.8
     - +469.3, 0
     - +12.1
     - 0, 0
     - proved
     - 504 + 48
   * - ``pnr-splat_fetch``
     - 176,725
     - 62,239.1
     - 268
     - +70.5, 0
     - +19.2
     - +466.2, 0
     - +11.5
     - 0, 0
     - proved, x as any value
     - 3,548 + 279
   * - ``pnr-sh``
     - 255,869
     - 36,158
     - 36
     - +52.5, 0
     - +38.0
     - +533.0, 0
     - +5.0
     - 0, 0
     - proved, x as any value
     - 2,289 + 387
   * - ``pnr-project``
     - 356,036
     - 48,139
     - 4
     - +77.8, 0
     - +19.6
     - +514.2, 0
     - +1.4
     - 0, 0
     - proved
     - 2,332 + 716
   * - ``pnr-sorter1024``
     - 234,502
     - 48,622.9
     - 46
     - +187.8, 0
     - +25.0
     - +555.4, 0
     - +6.1
     - 0, 0
     - proved, x as any value
     - 492 + 104
   * - ``pnr-tile_writer``
     - 479,910
     - 62,840.1
     - 13
     - +59.0, 0
     - +15.7
     - +539.9, 0
     - +6.0
     - 0, 0
     - proved, x as any value
     - 1,372 + 238
   * - ``pnr-binner_cover``
     - 257,464
     - 40,363.1
     - 20
     - +154.6, 0
     - +21.3
     - +529.1, 0
     - +4.3
     - 0, 0
     - proved
     - 1,375 + 405
   * - ``pnr-raster_lane64``
     - 47,908
     - 5,816.4
     - 0
     - +26.5, 0
     - +37.1
     - +740.5, 0
     - +0.4
     - 0, 0
     - proved
     - 142 + 22
   * - ``pnr-sorter``
     - 251,232
     - 66,929.9
     - 52
     - +9.6, 0
     - +33.5
     - +487.5, 0
     - +2.4
     - 0, 0
     - proved, x as any value
     - 1,035 + 157
   * - ``pnr-binner``
     - 851,849
     - 212,760.2
     - 341
     - +96.8, 0
     - +25.6
     - +545.7, 0
     - +6.6
     - 0, 0
     - proved, x as any value
     - 2,197 + 555

``pnr-fetch``, ``pnr-raster_lane`` and ``pnr-ctrl`` route with no DRC
violation and meet setup and hold at both corners. Hold is closed with hold
buffers (3,619 in ``pnr-fetch``, 2,843 in ``pnr-raster_lane`` and 2,960 in
``pnr-ctrl``). Input ports need many of them, because their minimum delay is
counted from the ideal clock edge while the capture registers sit behind the
clock tree (see the known issues). The hold miss of the control unit's
netlist (-7.2 ps with ideal clocks, ``make sta-ctrl``) is repaired there.

``pnr-mem_port`` and ``pnr-splat_fetch`` first failed in the router, which
stopped with 4,989 and 8,067 violations because the count no longer fell
(metal spacing, end-of-line rules and 771 and 1,406 shorts). Of these, 4,938
and 8,028 lay over a macro or within 1 um of one, nearly all on M4 at the
pins of ``fakeregfile_128x64`` (49 in the memory port, and 70 with 40 of
``fakeregfile_64x64`` in splat fetch). The control unit, whose 20 macros are
``fakeregfile_32x46``, routes clean. "Macro pin access" gives the cause and
the two changes made for it. The rows of both runs in the table above are
those of the latest runs, described at the end of this section.

The memory port was laid out again from RTL commit 001255f, where synthesis
gives 70,170 cells and 49 macros. The router ended with 399 violations after
the macro snap alone (732 s of layout on 3 threads), 12 with the 5 um halo
added (1,254 s on 2 threads) and none with the V4 blockage as well (659 s on
2 threads).
That last run has 106,447 cells, an area of 27,150.9 and 49 macros, no
unrouted net and no DRC violation. It misses setup at WC by 27.9 ps (TNS
-317.8 ps) on paths from ``wr_req_valid_i`` (port) into the order FIFO of
the write path (``u_wr.u_order_fifo``). BC setup has 456.3 ps to spare, and
hold has 3.9 ps at WC and 3.1 ps at BC. Hold repair added 19,873 buffers
after clock tree synthesis and 1,728 after global routing. The equivalence
tool proved the routed netlist equal to the RTL in 79 s, with no x rule.
Splat fetch was laid out again from the same commit with the macro snap and
the 5 um halo but without the V4 blockage, on 2 threads. Synthesis now gives
it 268 macros (76 ``fakeregfile_128x64`` and 192 ``fakeregfile_32x46``).
The layout has 188,761 cells, an area of 63,308.4, no unrouted net and no
DRC violation. It misses setup at WC by 37.2 ps (TNS -456.3 ps) on paths
from ``term_seq_i`` (port) to ``read_fwd_data_q``, and hold at BC by 5.3 ps
(TNS -44.5 ps) at a RAM macro's write data input. Its equivalence check had
not ended when these notes were written.

Both runs also need far more hold buffers than the others. In the memory
port the repair after clock tree synthesis stopped at its limit of 16,105
buffers with hold still missed by up to 295 ps at the AXI read inputs, and
the repair after global routing added 10,824 more and closed setup (+1.2 ps)
and hold (+0.01 ps) on global-route estimates. Splat fetch took 15,052.
Global routing began 43,838 and 102,247 tracks over capacity.

Both runs were laid out once more with the registered-port rule of
"Constraints". This gives ``term_seq_i`` of splat fetch, which comes straight
from the blend array's tile register, 250 ps in place of 600 ps, and its RTL
is unchanged. ``wr_req_valid_i`` of the memory port comes from logic in
every client that writes (the binner's source select, the count compare of
the sorter's request FIFO and the tile writer's flush gate), so the rule
does not cover it and the RTL was changed instead. The write grant is now registered in an issue
stage before it reaches the AW queue, the W order FIFO, the address RAM and
the slot chains, as on the read side. A client's request ready is still the
grant, and its outstanding count still rises in the clock after it. The AW
queue has 4 entries in place of 2, so that one write per clock still issues
with the stage counted (RTL commit 86b7843).

The memory port laid out from that commit routed with no DRC violation and
was proved equal to its RTL (996 s of layout, 96 s of proof), but missed
setup at WC by 32.5 ps (TNS -253.8 ps). Hold had 14.4 ps at WC and 5.6 ps at
BC, and BC setup 446.2 ps. All 25 failing endpoints were data registers of
the read issue stage (``u_rd.issue_req_q``), reached from the length of
splat fetch's read request (``rd_req_i[148]``, port) through the share
check, the arbiter and the grant's select of the request data. That bit is a
constant in the block, but the binner's length (``rd_req_i[50]``), which is
not, missed by 24.8 ps on the same routed netlist in a diagnostic timer run
with the splat fetch bits cut from timing. The read side therefore now registers every client's
request and allocation slot in each clock and selects the granted pair behind
those registers, so that the grant reaches only a one-hot register in its
clock (RTL commit eb05554). Read latency and rates are unchanged.

``make test-mem``, ``make test-top-smoke``, ``make test-top-mem-error`` and
``make lint`` (all six builds) pass on RTL commit eb05554, and ``make
test-splat`` passes on the unchanged splat fetch. The smoke scene takes
5,857 clocks against 6,046 before both changes.

The hold miss of splat fetch at BC was repaired in layout, not in the RTL.
The run repairs hold to a margin of 10 ps in place of 0 (``syn/config.mk``),
which covers what the router took back after the repair on global-route
estimates. The repair after clock tree synthesis inserted 34,640 hold
buffers and stopped with hold missed by up to 455.7 ps, from
``mem_rd_beat_i`` (port) through the lane select to the write data register
of a record RAM wrapper (``g_data[0].u_data``), whose clock arrives about
670 ps after the clock edge at WC. The repair after global routing added
7,013 buffers and met the margin. Global routing began 133,564 tracks over
capacity. The routed layout meets setup and hold at both corners, and its
worst setup path (+70.5 ps) runs inside the unit, from the fill queue's read
pointer to ``beat_rec_q``. The equivalence tool proved it equal to the RTL
in 279 s, with an x of the RTL taken as any value, because the reference
holds x where the reads of ``ended_q`` and ``used`` can pass the end of their
three entries.

The memory port laid out from RTL commit eb05554 meets setup and hold at
both corners, with no unrouted net and no DRC violation, and the equivalence
tool proved it equal to the RTL in 61 s with no x rule. Its WC setup margin
is small (+1.8 ps). The worst path runs from the length of splat fetch's
read request (``rd_req_i[149]``, port), a constant in the block, to the
allocation pointer of that client's share (``u_rd.g_share[3].g_rob``). Hold
repair inserted 20,282 buffers after clock tree synthesis and 8,950 after
global routing, which began 27,563 tracks over capacity.

SH, the projection, the 1,024-entry sorter and the tile writer were laid
out later, from RTL commit 7829d32, with
``syn/dgs_top.sdc`` as of commit 7e7cdde and ``syn/macro_snap.tcl`` as of
commit 66af2a7, on 2 threads. The machine was shared with other synthesis and
layout runs, at a load of 15 to 25, and its memory was at times fully used.

- ``pnr-sh`` lays out SH at its default degree of 3. Synthesis gives 210,481
  cells and 36 macros (34 ``fakeregfile_32x46`` and 2
  ``fakeregfile_64x64``), so the halo stays at 2 um. The run routes with no
  unrouted net and no DRC violation, and meets setup and hold at both
  corners. Hold repair added 29,811 buffers after clock tree synthesis and
  2,706 after global routing. Global routing began 6,587 tracks over
  capacity and ended with 7. Detailed routing took 185 s, and the repair
  after clock tree synthesis 1,077 s, the longest step. The peak was about
  3.4 GB. The reference holds an x constant (its source in the RTL was not
  traced), so the proof takes x as any value.
- ``pnr-project`` lays out the projection, which has no size parameter.
  Synthesis gives 312,221 cells and 4 ``fakeregfile_128x64`` macros, so the
  halo is 5 um on the left and right. The run routes with no unrouted net
  and no DRC violation, and meets setup and hold at both corners, with
  1.4 ps of hold to spare at BC. Hold repair added 30,471 buffers after clock
  tree synthesis and 587 after global routing. Global routing began 1,080
  tracks over capacity and ended with 2. The first run was killed in clock
  tree synthesis when the machine ran out of memory, and the flow was
  started again from its placed design with the same settings. The layout
  time is that of floorplan and placement (935 s) and of the resumed flow
  from clock tree synthesis (1,397 s). The peak was about 4.6 GB, in
  detailed routing.
- ``pnr-sorter1024`` lays out the sorter at 1,024 entries
  (``SortEntries=1024``, the synthesis run ``synth-sorter1024``), the smallest
  build that the tests run. Synthesis gives 46 macros (32
  ``fakeregfile_128x64``, 12 ``fakeregfile_32x46`` and 2
  ``fakeram7_256x256``), so the halo is 5 um on the left and right. Its
  estimate misses the clock by 76 ps, on a path from ``job_flush_i`` to
  ``u_spill.drop_q``, but the layout meets setup at both corners. The first
  run from commit 7829d32 routed with no unrouted net and no DRC violation,
  and missed hold at BC by 1.4 ps at a write data pin (``wdata_in[26]``) of a
  ``fakeregfile_128x64`` of the spill ring (``u_spill.g_ring[1]``, bank 3,
  column 2), driven from the wrapper's write register through one inverter.
  The repair after global routing had left 1.8 ps there on its estimate. A
  second run with a hold margin of 5 ps ended 2.5 ps short at pins of the
  same macro, with 8.3 ps left on the estimate, so detailed routing took
  10.8 ps there.
- ``pnr-tile_writer`` lays out the tile writer, which has no size parameter,
  with the settings line that ``syn/config.mk`` already held for it (2 um
  halo, because its 13 macros are ``fakeregfile_32x46``). Synthesis gives
  372,415 cells, and its estimate misses the clock by 85 ps (the background
  copy into a colour multiplier's stage 1), but the layout meets setup at both
  corners. It routes with no unrouted net and no DRC violation, and misses
  hold at BC by 6.6 ps (TNS -19.6 ps). Its five worst ends are write data pins
  of one ``fakeregfile_32x46`` of the beat buffer (``u_beats``, bank 0, column
  10), each driven from the wrapper's write register through one inverter. The
  other failing ends, worth 1.0 ps of the TNS, are not in the report. The
  repair after global routing had left 0.004 ps on its estimate. Hold repair
  added 50,616 buffers after clock tree synthesis and 8,853 after global
  routing. Global routing began 2,588 tracks over capacity and ended with 20.
  The peak was about 5.6 GB, in detailed routing. The reference holds an x
  constant, so the proof takes x as any value.

The sorter and the tile writer thus both missed hold at BC by a few
picoseconds at the write data pins of a register-file macro, which ask
50 ps of hold and are driven from a register through one cell, much as
splat fetch did at a RAM macro's write data input. In both runs the repair
after global routing had closed hold on its estimate, and detailed routing
then took a few picoseconds from these short paths.

Both were laid out again from RTL commit e8a677f, with ``syn/dgs_top.sdc``
as of commit a7ea835 and ``syn/macro_snap.tcl`` as of commit 66af2a7, on
3 threads each and side by side, at a machine load of 15 to 25. The hold
repairs now work to a margin of 20 ps in the sorter and 15 ps in the tile
writer (``PNR_HOLD_MARGIN_<run>`` in ``syn/config.mk``), about twice what
the router took back. Their rows in the table above are those of these runs.

- ``pnr-sorter1024`` routes with no unrouted net and no DRC violation and
  meets setup and hold at both corners. Synthesis now gives 212,356 cells,
  against 212,129 before with no change to the sorter's RTL. The worst BC
  hold end (+13.6 ps) is a write data pin of the same macro as before
  (``wdata_q[132]`` into bank 3, column 2 of ``u_spill.g_ring[1]``), so
  detailed routing still took about 6 ps from the 20 ps or more left on the
  estimate. Hold repair added 11,527 buffers after clock tree synthesis and
  5,408 after global routing. Global routing began 49,591 tracks over
  capacity and ended with 354, which detailed routing cleared. The peak was
  about 3.9 GB, in detailed routing. The reference holds an x constant, so
  the proof takes x as any value.
- ``pnr-tile_writer`` routes with no unrouted net and no DRC violation and
  meets setup at both corners, but still misses hold at BC, now by 2.3 ps
  (TNS -2.3 ps) in place of 6.6 ps (TNS -19.6 ps). Synthesis gives 372,415
  cells as before. The one failing end is again a write data pin
  (``wdata_in[7]``) of the beat buffer's macro at bank 0, column 10, driven
  from the wrapper's write register (``wdata_q[467]``) through one inverter.
  Detailed routing thus took about 17 ps there from the 15 ps or more left
  on the estimate. The margin is kept because it lowers the miss, although the
  layout holds 30,278 more cells than the first run. Hold repair added
  78,805 buffers after clock tree synthesis and 8,775 after global routing.
  Global routing began 2,406 tracks over capacity and ended with 11. The
  peak was about 5.7 GB, in detailed routing. The proof takes an x of the
  RTL as any value, as before.

What detailed routing takes back at these write data pins varies from run to
run (3 to 17 ps so far), so a margin alone cannot be sized ahead of a run. A
hold repair on the routed design, with parasitics extracted from the routes
and followed by an incremental detailed route, would repair these pins
where they fail. The stock flow has a hook after detailed routing where this
can run, but it has not been written or run.

The binner is laid out unit by unit, and its coverage block
(``pnr-binner_cover``, the synthesis run ``synth-binner_cover``) is the first
unit. It was laid out from the same commits beside the two runs above, on
3 threads. Synthesis gives 229,765 cells and 20 ``fakeregfile_32x46``
macros, the delay lines of the reciprocal and the square root in both setup
lanes, so the halo stays at 2 um and the hold margin at 0. The run routes
with no unrouted net and no DRC violation and meets setup and hold at both
corners. The worst WC setup path runs inside a setup lane
(``g_setup[0].kie_q`` to ``g_setup[0].shear_part_q``), and the worst BC
hold end lies between two registers of a setup lane, not at a macro. Hold
repair added 12,992 buffers after clock tree synthesis and 2,209 after
global routing. Global routing began 2,910 tracks over capacity and ended
with 1. The peak was about 3.6 GB, in detailed routing. The equivalence tool
proved the routed netlist equal to the RTL with no x rule. The
binner has since been laid out whole (``pnr-binner``, below).

The reference of the control unit holds x where a read can pass the end of
an array (the status FIFO of 9 entries and the queue's submit entry), so its
proof takes such an x as any value of the netlist. A first check with x kept
free gave no answer within its budget of 1,800 s. The proofs of
``pnr-fetch`` and ``pnr-raster_lane`` need no such rule, because their
references hold no x.

Hold repair after routing
^^^^^^^^^^^^^^^^^^^^^^^^^

What detailed routing takes back at RAM macro write data pins cannot be
covered by a margin on the earlier repairs, so runs that set
``PNR_ROUTE_HOLD_MARGIN_<run>`` in ``syn/config.mk`` now repair hold once
more on the routed design. The step runs in the flow's hook after detailed
routing. It extracts parasitics from the routes, repairs hold to the margin
(2 ps), routes the changed nets again and keeps a round only if timing gets
better, for at most two rounds. The tile writer, the sorter at 4,096 entries
and the binner set the margin. The step ran on a small run
(``pnr-fp32_add``, with a margin set for that run by hand, where it found
nothing to repair) and in ``pnr-sorter`` and the first ``pnr-binner`` run below, where it took BC hold on the
routed design from +0.2 ps to +15.6 ps and from -9.3 ps to +2.6 ps. The tile writer, laid out
again with it, now meets hold at BC with +6.0 ps.

Runs from RTL commit 630184f
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The lane of the 64-lane build, the sorter at 4,096 entries and the binner as
a whole were laid out from RTL commit 630184f, with ``syn/dgs_top.sdc`` as
of commit a7ea835. The machine was shared with the simulation and synthesis runs of the rest of the
team, at a load of 25 to 65, and its memory was at times fully used. A first
synthesis of the binner was killed there when the machine ran out of memory,
and the run was started again. Peak memory is the largest figure that the
flow's steps give in their logs, which ``syn/pnr_report.py`` now prints with
the step. It does not include synthesis or the equivalence check.

- ``pnr-raster_lane64`` lays out the lane of the 64-lane build
  (``synth-raster_lane64``, 33,410 cells) with the settings of
  ``pnr-raster_lane``, but routes signals up to M6 only, so that the lane's
  abstract leaves M7 free for the array's power grid. The row above is the
  run of commit 865efe3 on 6 threads. It routes with no unrouted net and no
  DRC violation and meets setup and hold at both corners (+26.5 ps setup at
  WC, +0.4 ps hold at BC). The equivalence tool proved the routed netlist
  equal to the RTL with no x rule. The peak was 0.8 GB, in detailed
  routing. The earlier run, routed up to M7 on RTL commit 630184f, gave
  +31.3 ps setup at WC and +3.3 ps hold at BC. The netlist misses setup by
  22.9 ps from ``alpha_cap_i`` with the 600 ps port budget, which the layout
  meets.
- ``pnr-sorter`` lays out the sorter at its default 4,096 entries, on
  4 threads, with the settings of ``pnr-sorter1024`` (5 um halo, hold margin
  of 20 ps) and the route hold margin. Synthesis gives 211,013 cells (52,931
  registers) and 52 macros (8 ``fakeram7_256x256``, 32
  ``fakeregfile_128x64`` and 12 ``fakeregfile_32x46``), close to the
  1,024-entry build, because the extra entries lie in six more
  ``fakeram7_256x256``. The run routes with no unrouted net and no DRC
  violation and meets setup and hold at both corners. The worst BC hold end
  (+15.6 ps) is a write data pin of a macro of the spill ring
  (``u_spill.u_writer.u_ring``, bank 0, column 5), which had 0.2 ps on the
  routed design before the repair after routing. Hold repair added 26,858
  buffers after clock tree synthesis and 1,851 after global routing. The
  worst WC setup path starts at ``job_start_i`` (port). The peak was 4.0 GB,
  in detailed routing. The reference holds an x constant, so the proof takes
  x as any value. ``pnr-sorter1024`` is kept beside it.
- ``pnr-binner`` lays out the binner whole, on 4 threads. Synthesis gives
  735,515 cells (172,992 registers), against 659,302 in the unit notes, and
  341 macros (306 ``fakeregfile_128x64``, 11 ``fakeregfile_64x64`` and 24
  ``fakeregfile_32x46``), so the halo is 5 um on the left and right. The
  macros hold 2,587,136 bits, of which 234,976 hold no word of a wrapper,
  the figure of the binner's unit notes ("Macros"). The die is 763 um
  square. Hold repair added 154,316 buffers after clock tree synthesis and
  20,309 after global routing, and the layout holds 1,022,464 cells. Global
  routing began 394,645 tracks over capacity and ended with 1,736. Detailed
  routing stopped after four rounds with 874 violations, most of them on M2
  and M3 (371 dead ends, 199 end-of-line keep-outs, 96 end-of-line spacings
  and 67 shorts among them). The routed design then missed hold at BC by
  9.3 ps. The repair after routing undid its first round, which left 424
  violations, and kept its second, whose routing ended with none. The
  layout has no unrouted net and no DRC violation, and meets hold at both
  corners (+2.6 ps at BC, between two key registers of a write-combining
  buffer) and setup at BC (+351.6 ps). The equivalence tool proved the
  routed netlist equal to the RTL in 895 s, with an x of the RTL taken as
  any value, because the reference holds x at a memory read and a constant.
- It misses setup at WC by 497.1 ps (TNS -230,027.9 ps, 957 failing ends).
  The five worst ends are bits of ``mem_rd_req_o`` (port), reached from the
  read-back base register ``rb_base`` through the adder of the read-back
  address. The clock reaches ``rb_base`` 771 ps after the edge, while the
  port's output delay of 600 ps counts from the ideal edge, so the tree
  alone takes more than the miss. A timer run on the routed design and its
  parasitics at WC, outside the make targets, sorts the failing ends: 656
  are output ports (577 bits of ``mem_wr_beat_o``, 48 of ``mem_wr_req_o``
  and 31 of ``mem_rd_req_o``) and 301 are registers, the worst of them
  ``u_recwr.u_jobs.mem_q`` (-375.4 ps) and ``u_recwr.fill_buf_q``
  (-349.5 ps) of the record writer. The paths to these registers were not
  traced. The final report also lists 158 pins past their slew limit.
  The peak was 14.1 GB, in detailed routing and the repair after it
  (11.9 GB in detailed routing alone). The layout time runs to the end of
  the final report. The GDS merge was stopped then, to leave the machine's
  memory to the equivalence check, which took 10.3 GB, so this run has no
  GDS. Its row is replaced by the second run, below.

- ``pnr-tile_writer`` was laid out again from RTL commit 630184f (the tile
  writer's RTL and wrappers are those of commit 4eff040), on 3 threads, with
  the hold margin of 15 ps and the route hold margin of 2 ps. Synthesis gives
  372,917 cells, and its estimate misses the clock by 55 ps, but the layout
  routes with no unrouted net and no DRC violation and meets setup and hold
  at both corners (+59.0 ps setup and +15.7 ps hold at WC, +539.9 ps setup
  and +6.0 ps hold at BC). This was the third attempt at its BC hold, after
  -6.6 ps and -2.3 ps. The layout took 1,372 s with a peak of 5.5 GB, in
  routing, and the equivalence tool proved it equal to the RTL in 238 s,
  with an x of the RTL taken as any value, as before. The machine was then
  running a CI timing run on two other cores.

Second binner run
^^^^^^^^^^^^^^^^^

The binner was laid out a second time from commit 114ce44 (the binner's RTL
of commit c0d7f5d, whose idle flag waits for the key count), with its port
delays counted from its own clock tree (``PNR_IO_TREE_binner``, see
"Constraints") and otherwise the settings of the first run, on 5 threads.
The reference pin is the clock pin of ``band_cur[0]``. The machine also ran
the array's layout on 3 threads, and the gate-level synthesis and runs, at
a load of about 6 to 9.

- Synthesis gives 736,500 cells (172,989 registers) and the same 341
  macros, with +8 ps by the synthesis estimate, in 195 s. The die is 763 um
  square, as before.
- Hold repair added 1,577 buffers after clock tree synthesis and 13,866
  after global routing, against 154,316 and 20,309 in the first run, and
  the layout holds 851,849 cells against 1,022,464. The repair after clock
  tree synthesis took the worst setup from -344.9 ps to +20.2 ps, its worst
  ends being bits of ``mem_wr_beat_o`` and ``mem_wr_req_o``.
- Global routing began 263,567 tracks over capacity and ended with 2,814,
  and detailed routing ended with no violation. The repair after routing
  found no hold to repair.
- The routed layout meets setup and hold at both corners (+96.8 ps setup
  and +25.6 ps hold at WC, +545.7 ps setup and +6.6 ps hold at BC), with
  no unrouted net and no DRC violation, and no pin is past its slew limit.
  The worst WC setup path runs inside a row lane of the coverage block
  (``u_cover.g_lane[0].u_row.ed_l_q`` to ``rd_l_part_q``), and the worst BC
  hold end is a write data pin of a combining buffer's key macro
  (``u_scatter.g_bank[9].u_wcb.g_keys[1]``). The register ends of the
  record writer that failed in the first run (``u_recwr.u_jobs.mem_q``,
  ``u_recwr.fill_buf_q``) now meet. What made them fail was not traced;
  the first run's hold buffers on the paths from the ports into those
  registers are one likely cause, not checked.
- Layout took 2,197 s with a peak of 11.9 GB, in detailed routing, and the
  GDS merge finished. The equivalence tool proved the routed netlist equal
  to the RTL in 555 s, with an x of the RTL taken as any value.
- Its lines of ``syn/pnr_report.py`` are under "Runs on the final RTL".

The port budget of this run is not that of the other unit runs, whose
ports count from the ideal edge. Their rows stand as measured.

Runs on the final RTL
^^^^^^^^^^^^^^^^^^^^^

The RTL last changed in commit 743eefe. Of the units that ``make pnr``
lays out, the control unit (RAM wrappers and assertions), the memory port
(write last flag gated with write valid), the sorter (the run writer's
drop at a clear, the run length as a parameter) and the lane of the
256-lane build (the adder and the array's package) had changed since their
layout runs, so these were laid out again from the tree of commits 5e711ca
to 6903a8e, with the RTL of 743eefe, on 2 threads each and four at a time
(the 1,024-entry sorter's second run on 4 threads, the lane on 6), at a
machine load of about 8. The other units' RTL is unchanged since their
rows (fetch, splat fetch, SH, the projection, the tile writer, the binner's
coverage block and the 64-lane build's lane), apart from comments.

- ``pnr-ctrl``: 48,732 cells by synthesis, 58,730 after layout, meets setup
  and hold at both corners (+672.9 ps setup at WC, +8.1 ps hold at BC) and
  is proved equal to the RTL with an x taken as any value. Hold repair
  added 1,161 and 750 buffers. Its earlier row (RTL commit 1256976):
  52,038 cells, +449.8 ps and +13.4 ps.
- ``pnr-mem_port``: the first run from this RTL, with no hold margin, missed
  hold at BC by 11.9 ps (TNS -376.5 ps) at a write data pin of a reorder
  buffer macro (``u_rd.g_share[1]``, bank 0, column 6), driven from the
  wrapper's write register through one inverter, like the sorter and tile
  writer before it. The run now repairs hold to a margin of 20 ps and once
  more after routing (``syn/config.mk``). The second run meets setup and
  hold at both corners (+74.6 ps setup at WC, +12.1 ps hold at BC), with
  20,177 and 13,060 hold buffers, and the repair after routing found
  nothing to repair. The worst WC setup path still starts at splat
  fetch's request length (``rd_req_i[148]``), a constant in the block. Its
  earlier row (RTL commit eb05554): +1.8 ps and +3.7 ps.
- ``pnr-sorter``: 210,705 cells by synthesis (its estimate misses the clock
  by 111 ps), 251,232 after layout, meets setup and hold at both corners
  (+9.6 ps setup at WC, from ``mem_rd_beat_i`` to a table entry register,
  and +2.4 ps hold at BC at a spill ring macro's write data pin). Hold
  repair added 18,327 and 2,356 buffers. Its earlier row (RTL commit
  630184f): +40.2 ps and +15.6 ps.
- ``pnr-sorter1024``: the first run from this RTL missed setup at WC by
  21.6 ps (TNS -46.1 ps, 3 ends) from ``band_i`` (port) to
  ``u_seq.strip_end_q``, through about 900 ps of hold buffers that the
  port's minimum delay from the ideal edge had asked for (over 36,000 hold
  buffers in all). The second run counts its port delays from its own tree
  (``PNR_IO_TREE_sorter1024``) and meets setup and hold at both corners
  (+187.8 ps setup at WC, from ``job_flush_i`` to ``u_spill.drop_q``, and
  +6.1 ps hold at BC), with 3,298 and 1,664 hold buffers. Its earlier row
  (RTL commit e8a677f): +141.7 ps and +13.6 ps.
- ``pnr-raster_lane``: 26,305 cells by synthesis, 31,780 after layout,
  meets setup and hold at both corners (+67.8 ps setup at WC, +6.9 ps hold
  at BC) and is proved equal to the RTL. Hold repair added 2,585 and 277
  buffers. It took 98 s of layout and 17 s of proof on 6 threads. Its
  earlier row (RTL commit 1256976): 30,945 cells, +23.6 ps and +6.6 ps.

``syn/pnr_report.py`` printed, over the work folders that were still on the
machine (the runs above, the binner's second run and the 64-lane build's
lane; the other runs' folders had been removed), after the last of them::

    pnr-raster_lane
      cells 31780, area 3983.2 um2, macros 0
      WC: WNS 0.0 ps, TNS 0.0 ps, worst setup 67.8 ps, worst hold 39.5 ps
      BC: WNS 0.0 ps, TNS 0.0 ps, worst setup 764.9 ps, worst hold 6.9 ps
      unrouted nets 0, DRC 0, equivalence proved
      time: layout 98 s, equivalence 17 s, peak memory 0.6 GB (5_2_route)
      pass
    pnr-ctrl
      cells 58730, area 10015.4 um2, macros 20
      WC: WNS 0.0 ps, TNS 0.0 ps, worst setup 672.9 ps, worst hold 47.4 ps
      BC: WNS 0.0 ps, TNS 0.0 ps, worst setup 1058.0 ps, worst hold 8.1 ps
      unrouted nets 0, DRC 0, equivalence proved (x of the RTL taken as any value)
      time: layout 247 s, equivalence 115 s, peak memory 1.1 GB (5_2_route)
      pass
    pnr-mem_port
      cells 119759, area 28255.2 um2, macros 49
      WC: WNS 0.0 ps, TNS 0.0 ps, worst setup 74.6 ps, worst hold 66.8 ps
      BC: WNS 0.0 ps, TNS 0.0 ps, worst setup 469.3 ps, worst hold 12.1 ps
      unrouted nets 0, DRC 0, equivalence proved
      time: layout 504 s, equivalence 48 s, peak memory 1.9 GB (5_2_route)
      pass
    pnr-sorter1024
      cells 234502, area 48622.9 um2, macros 46
      WC: WNS 0.0 ps, TNS 0.0 ps, worst setup 187.8 ps, worst hold 25.0 ps
      BC: WNS 0.0 ps, TNS 0.0 ps, worst setup 555.4 ps, worst hold 6.1 ps
      unrouted nets 0, DRC 0, equivalence proved (x of the RTL taken as any value)
      time: layout 492 s, equivalence 104 s, peak memory 3.7 GB (5_2_route)
      pass
    pnr-binner
      cells 851849, area 212760.2 um2, macros 341
      WC: WNS 0.0 ps, TNS 0.0 ps, worst setup 96.8 ps, worst hold 25.6 ps
      BC: WNS 0.0 ps, TNS 0.0 ps, worst setup 545.7 ps, worst hold 6.6 ps
      unrouted nets 0, DRC 0, equivalence proved (x of the RTL taken as any value)
      time: layout 2197 s, equivalence 555 s, peak memory 11.9 GB (5_2_route)
      pass
    pnr-sorter
      cells 251232, area 66929.9 um2, macros 52
      WC: WNS 0.0 ps, TNS 0.0 ps, worst setup 9.6 ps, worst hold 33.5 ps
      BC: WNS 0.0 ps, TNS 0.0 ps, worst setup 487.5 ps, worst hold 2.4 ps
      unrouted nets 0, DRC 0, equivalence proved (x of the RTL taken as any value)
      time: layout 1035 s, equivalence 157 s, peak memory 3.6 GB (5_2_route)
      pass
    pnr-raster_lane64
      cells 47908, area 5816.4 um2, macros 0
      WC: WNS 0.0 ps, TNS 0.0 ps, worst setup 26.5 ps, worst hold 37.1 ps
      BC: WNS 0.0 ps, TNS 0.0 ps, worst setup 740.5 ps, worst hold 0.4 ps
      unrouted nets 0, DRC 0, equivalence proved
      time: layout 142 s, equivalence 22 s, peak memory 0.8 GB (5_2_route)
      pass
    pnr: all 7 runs pass

The 64-lane array around hardened lanes (``pnr-raster64``) has no finished
run.

- ``pnr-raster64`` first writes the abstract of the lane run
  (``make pnr-raster_lane64-abstract``): a LEF view, and a timing model per
  corner that the stock flow writes from the routed lane with its extracted
  parasitics. The array run then lays out ``synth-raster64_shell`` with the
  black-box lanes renamed to the abstract's macro, which the flow places
  64 times, timed at WC and BC by the lane's own models. Its equivalence
  check proves the array around black-box lanes, and ``pnr-raster_lane64``
  proves the lane. The lane macro is 109.5 um square, with 3,477 pins on M4
  and M5 and its supply on horizontal M6 straps. Synthesis gives the array
  154,279 cells (23,432 registers) around the lanes, fewer than the 650,000
  we had estimated. At the run's utilization of 55% the core is 1,452,244
  um2, about 1.2 mm on a side, and the standard cells fill 3.5% of the room
  that the macros leave. ``syn/macro_snap.tcl`` leaves the lanes where the
  placer puts them, because it is meant for the RAM macros' pin edge.
- The first run stopped in the power grid step: the lane routed up to M7,
  its abstract blocked M1 to M7, and the stock grid could not reach its M6
  supply. The lane is now routed up to M6 (``pnr-raster_lane64`` above), and
  the array run has a grid of its own (``tools/pdn_array.tcl``) with M7
  straps that drop onto the lanes' M6 straps. With it the power grid step
  passed.
- The second run stopped in timing-driven global placement. From its first
  timing round on, each round sent the overflow back up from about 0.16 to
  0.27, the worst slack of the unbuffered nets went from -2.1 ns to
  -14.4 ns, and after 800 iterations (about 55 minutes on 6 threads) the
  target of 0.1 was not reached. It was stopped.
- The third run places without timing rounds (set in ``syn/config.mk``).
  Its nine routability rounds estimated the most crowded 1% of the routing
  at 5.9, 4.8, 4.2, 3.8, 3.8, 4.0, 3.4, 3.4 and 3.4 times the capacity, and
  each sent the overflow back up from about 0.15 to between 0.21 and 0.29.
  After 70 minutes and 580 iterations the overflow was still at 0.17 to
  0.23, and the run was stopped.

The log does not say where the crowding lay, and we did not look at the
placement. We expected it at the lanes: between two lanes the 2 um halos
left a 4 um channel, M1 to M6 are blocked over every lane, and every lane
takes the same broadcast inputs. The next two runs widened the channels.

- The fourth run gives the lanes a halo of 10 um on every side (20 um
  channels) and the core 45% utilization, a die 1,334 um square, on
  3 threads. Global placement settled in 9 minutes (overflow 0.099), with
  the most crowded 1% of its routing estimate at 1.27 times the target. The
  clock tree reaches its 23,576 sinks 1,308 to 1,745 ps after the edge
  (436.8 ps of skew). With the port delays counted from the ideal edge, the
  repair after the clock tree left setup at WC at -2,807.4 ps (TNS
  -18,388,939 ps, 26,902 ends, the worst at ``pix_o``) and hold at
  -1,946.9 ps after 80,880 hold buffers, at registers of the setup stage
  that take the array's inputs. It was stopped there.
- The fifth run counts its port delays from its own tree
  (``PNR_IO_TREE_raster64``, reference pin ``coef_q[0]``), with the
  settings of the fourth, on 6 threads. Placement and the tree came out as
  before. The repair after the clock tree closed hold with 8,778 buffers
  (+6.0 ps) and left setup at WC at -2,771.5 ps (TNS -18,908,822 ps,
  31,460 ends), on estimated wires. Global routing began 10,965,246 tracks
  over capacity and was at 5,434,030 after eleven of its thirty extra
  rounds, falling by about 2% a round, when it was stopped. The binner
  began at 263,567. This run has no routed design, no final report and no
  equivalence check.

A timer run on the fifth run's design after the clock tree, outside the
make targets, sorted its 30,465 failing WC setup ends. 25,634 are lane
inputs, each fed by a net that the array broadcasts to all 64 lanes:
``coef_i`` 9,923 (worst -1,675.9 ps), ``color_i`` 6,598 (-2,492.0 ps),
``alpha_cap_i`` 1,934 (-2,578.2 ps), ``t_term_i`` 1,750, ``k2_i`` 1,703,
``ctl_i`` 1,427, ``alpha_min_i`` 1,156, ``opacity_i`` 863, ``shift_i``
168, and 110 of the bank chain and its shifts. 2,309 are write pins of
the output banks' RAM macros (``u_out.u_sum``, ``u_out.u_trans``), 1,589
are bits of ``pix_o`` and 933 are registers of the setup stage and the
output joins. The worst path runs from ``job_i`` (the alpha cap field)
through a chain of 30 buffers, 2,489 ps, to ``alpha_cap_i`` of lane 47,
whose timing model asks 1,414 ps of setup at that pin: the lane's own
paths from its inputs to its registers. The array's layout therefore fails
in two ways that the RTL decides. Every lane input is one net from one
register to every lane across the die, and the lane spends most of the
clock between its input pins and its first registers. The fix we see is
in the RTL: registers at the lane's inputs and a register per group of
lanes on each broadcast net. It adds clocks to the array's pipeline, and
so to the termination window that the interface note gives (1 + 40 x
Lanes/256 splats), which is why it was not made here. In layout, the lanes
block M1 to M6 and the power grid takes part of M7, so nearly every
signal between lanes runs in the channels. Routing on M8 and M9, which
the platform's wire models do not describe, was not tried.

Gate-level simulation
---------------------

We simulate the synthesized netlist of a reduced build of the whole block:
64 lanes, 1,024 sort entries and SH degree 3. It is the smallest build that
the tests cover and that still runs the smoke scene, which is lit at SH
degree 3 (a build without SH posts PARAM for it). The smoke scene needs
nothing more of the build: 64 x 64 pixels per view, 200 Gaussians and
lists of at most 29 keys.

The netlist is joined from two runs, because a flat run of the block would
hold about 4.4 million cells. ``make synth-top_gl`` runs the block around
black-box lanes (``synth-top_gl_shell``) and the 64-lane lane
(``synth-raster_lane64``), gives the lane module the name that synthesis gave
the black box, and renames the block to ``dgs_top_gl``. Every lane is the
same module, because its position reaches it through ports. A wrapper of
``dgs_top``'s shape (``dv/top/tb_gl_top.sv``) holds the netlist, so the
top-level testbench runs on it unchanged. The simulator takes the platform's
cell models where they lie (``verilog/stdcell`` of the ASAP7 platform, with
delays and timing checks off) and the macro models of ``rtl/macros``.

.. list-table::
   :header-rows: 1

   * - Make target
     - Cells
     - Registers
     - Area (um2)
     - Setup estimate (ps)
     - Netlist setup / hold (ps)
   * - ``synth-top_gl_shell``, 64 lanes as black boxes
     - 2,228,429
     - 439,125
     - 493,321
     - +18
     - not timed
   * - ``synth-raster_lane64``
     - 33,410
     - 4,879
     - 4,623
     - +11
     - -22.9 / +8.2 (``sta-raster_lane64``)
   * - ``synth-top_gl``, the shell and 64 lanes
     - 4,366,669
     - 751,381
     - 789,218
     -
     - not timed

The netlist was built again on commit 114ce44, whose RTL last changed in
commit 743eefe (the sorter's run length in groups as a parameter, the same
logic at its default), after the changes to the control unit, the binner
and the sorter. Both runs gave the same cells, registers and area as on RTL
commit c4e12a8. The joined row is the sum of the two runs. The setup figures
are the synthesis estimate of the layout (wires, clock tree and buffers at
the ports), whose latest paths in the shell lie inside SH, the projection
unit, the binner's cover and the tile writer.

``make synth-top_gl SYN_STA=0 SYN_THREADS=3`` took 696 s for both runs and
the join, beside the binner's layout on five threads. Earlier, on RTL
commit c4e12a8, the shell alone took 1,105 s on 3 threads (a peak of
7.1 GB) on the shared machine at a load of about 30. The netlist timing of
the shell was left out, because it took 7.6 GB in the run before, over the
memory that one run may take beside a layout run. In that run (RTL commit
e607dc4) it failed setup by 7,813 ps, from the synchronized reset, which
reaches about 12,000 loads through one inverter, and hold by 21.9 ps at the
write data registers of macros, the unbuffered fan-out and unrepaired hold
that layout deals with. The lane netlist misses setup by 22.9 ps from
``alpha_cap_i``, with the 600 ps port budget, to ``pass_q``. Netlist timing
uses ideal clocks and no wires, with setup at the slow corner and hold at
the fast one.

.. list-table::
   :header-rows: 1

   * - Make target
     - Start
     - Checks
     - Result
   * - ``test-gl-reset-x``
     - unknown values, reset held 8 clocks
     - every bit of valid, ready and last of every channel of both ports, of
       both response codes and of the interrupt, at each of the 200 clocks
       after reset; one unknown bit fails the test
     - pass, no control output unknown at the end of reset and 14 known
       for the 200 clocks after it, 51 s, 5.5 GB
   * - ``test-gl-smoke``
     - unknown values
     - ``test-top-smoke``'s scene and checks against the model
     - pass, 100% of 32,768 RGBA8 channels within 1 LSB, job of 6,254
       clocks, 6,890 clocks of memory traffic, 4 min 16 s, 6.7 GB

Both ran on the netlist of commit 114ce44 (RTL of commit 743eefe), beside
the binner's layout. The same scene on the RTL of the same build, with the
same seed and testbench (a run outside the make targets), also took 6,254
clocks for the job and 6,890 for the memory traffic, and made the same
bursts. On the netlist of RTL commit c4e12a8 the reset test had passed in
1 min 35 s with 5.1 GB, and the smoke test in 4 min 34 s with a job of 5,903
clocks, in the testbench of that time. The top-level testbench has changed
since, and what gives the difference of 351 clocks was not traced. The write
last flag is gated
with write valid in the RTL, so it leaves reset known like the other
controls. Before that change it was unknown for all 200 clocks while write
valid was low, because it came from the storage of the write-beat FIFO,
which is not reset. The test now fails on that: a copy of the RTL with the
old assignment fails it in RTL simulation at every one of the 200 clocks.
592 bits of the data outputs (read data, addresses and write data) are still
unknown after reset. The test counts them and does not fail on them, because
the ports give no meaning to them while valid is low. A start
from random two-state values, as in ``test-top-smoke``, took over 12 GB of
memory before the scene was loaded and was stopped, so both runs start from
unknown values.

Not run
-------

- ``synth-top`` and ``synth-raster64``, the flat runs of the default block
  and of the 64-lane array. A lane is now 26,305 cells, so the default build
  holds about 6.7 million cells in its lanes alone, and the 64-lane array
  about 2.5 million. Neither fits the memory of a shared machine. ``make
  synth`` times the default block with a model of the lane instead (see
  "Whole block"). The whole of ``make synth`` was not run in one call. Its
  three runs were made one by one and its last step on their results.
- The unit runs with macros, but for ``synth-mem_port``, ``synth-top_shell``
  and ``synth-raster_lane``. The other rows of the unit tables still come
  from runs with black-box RAMs.
- A finished layout of the 64-lane array around its hardened lanes
  (``pnr-raster64``). Of its five runs, the first stopped in the power grid,
  the next two in global placement, the fourth after the clock tree and the
  fifth in global routing (see "Layout results").
- Layout of the sorter at 2,048 entries. The sorter is laid out at 1,024
  and 4,096 entries (``pnr-sorter1024``, ``pnr-sorter``).
