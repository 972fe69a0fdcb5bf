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
  fan-out report of the array shell lists a net (see "Array fan-out") or is
  missing.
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
``BUFx2`` and outputs carry 2 fF. The reset input goes to the asynchronous
pins of the reset synchronizer and is cut from timing. Hold uncertainty is
20 ps, not 50 ps, because with 50 ps every register that keeps its value
through an enable failed hold at the fast corner by about 20 ps.

Unit runs use the same file. A unit port that the block connects straight
to a register of the neighbouring unit (a load enable still counts as
straight) takes a maximum delay of 250 ps in place of 600 ps, for the
clock-to-output time of that register and the buffer tree across the block.

.. csv-table::
   :header: "Port", "Unit run", "Register in the block"
   :widths: 30, 25, 45

   ``job_i``, every unit that reads the job, ``job_q`` of the control unit's sequencer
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
own registers, so a layout run can count its port delays from the clock pin
of one of its own registers once the tree is built (``-reference_pin``, set
by ``PNR_IO_TREE_<run>`` in ``syn/config.mk``). This assumes equal clock
latency within the uncertainty. ``pnr-binner``, ``pnr-sorter1024``, ``pnr-raster_row``,
``pnr-raster_row64``, ``pnr-raster`` and ``pnr-raster64`` set it, and the
other layout runs and all synthesis and netlist timing count from the ideal
edge.

Setup slack in synthesis is the estimate of the layout, with wires, clock
tree and port buffers, and most runs land within a few tens of picoseconds of
zero because synthesis trades spare time for area. Netlist setup is not used,
because wide nets are not buffered until layout. Hold is timed on the netlist
with ideal clocks and no wires, and recovery and removal are left to layout.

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

   ``synth-fp32_add``, "1,087", 71, 125, +14, +12.7, "stage 1, both operands aligned before the exponent compare picks one"
   ``synth-fp32_mul``, "1,537", 118, 209, +4, +13, "``b_i`` (port) to ``part_lo_q``, 24x12 partial product of stage 1"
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

   ``synth-raster_row``, 253be0f, "380,864", "52,007", "53,138", +2, +8.2, "row of 16 lanes of the 256-lane build; ``coef_q`` to ``base_q``, the column term"
   ``synth-raster_row64``, 253be0f, "505,105", "84,249", "70,553", -5, n/a, "row of the 64-lane build; a lane's colour product through the blend gate into an accumulator's first stage"
   ``synth-raster_lane``, 630184f, "26,305", "2,860", "3,541", +7, +8.2, "lane of the 256-lane build, before the row"
   ``synth-raster_lane64``, 114ce44, "33,410", "4,879", "4,623", +11, +8.2, "lane of the 64-lane build, before the row"
   ``synth-raster_setup``, 078c3aa, "42,310", "9,570", "6,189", +53, n/a, "``rebase1_q`` to ``rebase2_q``, a 44-bit subtract of three operands; netlist not timed"
   ``synth-raster_shell``, 253be0f, "196,662", "45,969", "38,708", -161, -22.2, "16 rows as black boxes; ``u_setup.u_y0`` to ``u_setup.u_ry``, multiplier stage 1"
   ``synth-raster64_shell``, d7e96e9, "168,348", "27,931", "33,310", -29, -20.8, "4 rows as black boxes; ``u_setup.ctl_q`` through the pixel-group select to a feed's ``coef_b_q``"

The row runs, both shells and the block runs keep registers that equal
others (``SYN_KEEP_REGISTERS``). The feeds' copies and the job registers at
the unit ports are equal on purpose, and synthesis would otherwise join each
set into one register with all of their loads.

The lane recurrences were timed in ``synth-raster_row`` from the output
register of each operator back to its own first stage, with ideal clocks
(``build/syn/raster_row/loops.txt``). The transmittance loop has 243 ps of
slack and the colour sums 80 ps, and 320 ps and 70 ps in
``synth-raster_row64``.

Other units
~~~~~~~~~~~

Where a layout run synthesized a unit again and gave only some figures, the
note gives them with their commit.

.. csv-table:: Other units
   :header: "Make target", "RTL commit", "Cells", "Registers", "Area", "Setup (ps)", "Hold (ps)", "Notes"
   :widths: 16, 8, 8, 8, 7, 6, 6, 41

   ``synth-sorter_node``, , 709, 132, 91, +29, +21, "``b_key_i`` (port) to ``b_pop_o`` (port), key compare"
   ``synth-sorter_merger``, , "41,996", "10,665", "6,054", +30, +12, "``read_leaf_q`` to ``g_leaf[14].u_words.count_q``"
   ``synth-sorter``, 743eefe, "210,705", n/a, n/a, -111, n/a, "52 macros; the layout meets setup"
   ``synth-sorter1024``, 7829d32, "212,129", n/a, n/a, -76, n/a, "46 macros; ``job_flush_i`` (port) to ``u_spill.drop_q``, and the layout meets setup; 212,356 cells on RTL e8a677f"
   ``synth-mem_port``, , "56,106", "13,498", "21,477", +64, n/a, "49 macros, measured before the wrappers' write registers; 70,170 cells on RTL 001255f"
   ``synth-fetch``, , "26,043", "6,059", "3,540", +1, +14, "``mem_rd_req_ready_i`` (port) to ``req_addr_q``"
   ``synth-project``, , "315,200", "40,985", "44,370", +16, -19.5, "RAM as macros; ``u_meta_out`` delay line to a multiplier's stage 1; hold fails at the output buffer's macro pins; 312,221 cells and 4 macros on RTL 7829d32"
   ``synth-sh``, , "202,350", "20,504", "26,652", +56, +2, "coefficient RAM as a black box; 210,481 cells and 36 macros on RTL 7829d32"
   ``synth-binner_cover``, , "190,145", "46,653", "30,390", +39, +8, "``g_lane[0].u_row.c12_q`` to ``g_lane[3].u_row.s_r_part_q``; 229,765 cells on RTL e8a677f"
   ``synth-binner``, 114ce44, "736,500", "172,989", n/a, +8, n/a, "341 macros, the binner's RTL of commit c0d7f5d"
   ``synth-splat_lookup``, , "1,453", 0, 168, -26, +92, "``issued_i`` (port) to ``tags_next_o`` (port), combinational, run alone under two port budgets"
   ``synth-splat_fetch``, , "59,043", "10,221", "45,003", +5, -5.7, "RAMs as macros; meets a 1,980 ps clock with 33 ps; hold on the queue pointer to the queue RAM address; 268 macros on RTL 001255f"
   ``synth-tile_writer``, 630184f, "372,917", n/a, n/a, -55, n/a, "the writer's RTL of commit 4eff040; background copy into a colour multiplier's stage 1; the layout meets setup"
   ``synth-ctrl``, 743eefe, "48,732", n/a, n/a, n/a, n/a, "20 macros; an earlier run gave netlist hold -7.2 ps, which layout repairs"

The estimate misses the clock in ``synth-sorter``, ``synth-sorter1024`` and
``synth-tile_writer``, and each of these meets setup in its layout (see
"Layout results"). ``synth-splat_lookup`` is a combinational module run
alone, and inside ``synth-splat_fetch`` it meets timing. The clock stays at
2,080 ps, and failing paths are to be fixed in the RTL.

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

.. csv-table:: Default build at 256 lanes, ``make synth`` on commit 253be0f
   :header: "Figure", "Value", "Make target"
   :widths: 30, 40, 30

   "Worst setup slack, estimate of layout", "-42 ps (block with row models -42, row alone +2)", "``synth-top_shell``, ``synth-raster_row`` (``make synth`` prints the lesser)"
   Cells, "2,478,068 with 16 row cells, and 16 x 380,864 in the rows", "``synth-top_shell``, ``synth-raster_row``"
   "Cell area, macros and rows included", "1,397,666 um2 (16 x 53,138 in the rows)", ``synth-top_shell``
   Registers, "1,358,205 (the block 526,093 and 16 x 52,007)", "``synth-top_shell``, ``synth-raster_row``"
   "RAM macros", 823, "``synth-top_shell`` (``make synth`` prints it)"
   "Worst hold slack on the netlist, fast corner, ideal clocks", "-22.2 ps (block), +8.2 ps (row)", "``synth-top_shell``, ``synth-raster_row``"
   "Nets of the array shell over 16 loads", "2,529", "``synth-raster_shell`` (see "Array fan-out")"

``make synth SYN_THREADS=2`` took about 12 minutes beside a layout run. The
row meets the clock in the estimate. The block misses it by 42 ps in the
tile writer, from a transmittance copy (``trans_copy_q``) into the first
stage of the ``1 - T`` adder, a path with no logic of the writer in it. SH's
coefficient RAM, the block's latest path before (-69 ps), now has its read
data registered. The miss is listed in the known issues, and the clock stays
at 2,080 ps.

Netlist timing of the block misses setup by 28,648 ps on unbuffered nets.
The netlist holds no buffer trees on the nets that synthesis leaves to
layout (448 of them, up to 301 register pins), so this figure is no measure
of the design. Hold fails on the netlist by up to 22.2 ps where a register
drives a macro pin with no logic between, which layout repairs with hold
buffers.

Array fan-out
~~~~~~~~~~~~~

``make synth`` holds every net of the blend array's shell to 16 loads with
the timer's own check. The netlist of ``synth-raster_shell`` (the default
array with its 16 rows as black boxes) is timed with the row's timing models
and a LEF abstract of the row in place of the boxes, so that row pins count
as loads and row outputs as drivers. Both come from
``synth-raster_row_model``. The abstract is taken from an unplaced floorplan
of the row netlist and serves only to link the shell with LEF views.
Synthesis leaves buffers on some wide nets, which would hide the loads
behind them, so the run removes them first (``remove_buffers``). It then
sets ``set_max_fanout 16`` on the design and writes the timer's
``report_check_types -max_fanout -violators`` and its count of violations to
``fanout.txt`` in the run's folder. ``make synth`` fails when the report
lists a net or when the report or its count is missing. Clock nets are left
out by the timer. The reset input is held inactive with
``set_case_analysis``, which makes its net a constant, and the timer leaves
constant nets out as well.

.. csv-table:: Nets of the array shell over 16 loads (``make synth``, commit 253be0f)
   :header: "Drivers", "Nets", "Worst fan-out"
   :widths: 50, 15, 15

   "Controller, the stream select of the current and next tile (``cur_tile_q``, ``nxt_tile_q``)", 2, 83
   "Setup, operand registers of its binary32 operators and delay lines", 133, 43
   "Job field ``k_sigma_q``, an operand of the setup", 19, 40
   "Logic gates, most inside the setup's operators and the token record select", "2,375", 182

The check fails on this commit. No register of the feeds, the flush path or
the output buffer is listed. The registers that are listed are operands of
multipliers and adders inside one operator of the setup, or the select of
the token record into the setup, and most of the gates are the operators'
own partial-product and alignment logic. The check counts the pins of one
net, so the loads behind an inverter count on the inverter's net, among the
gates (the output buffer's read row counter drives 44 loads behind one), and
a register whose loads are split between its output and an inverter can have
more than 16 loads in all while each net passes. The ports of the rows and units
are held by the port budgets of the layout runs (``syn/dgs_top.sdc``,
``syn/config.mk``) and are not checked on the netlist.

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
   ``rtl/raster/dgs_raster_drain.sv``, ``u_raster.u_out.u_trans.u_ram``, 512 x 128, 8 of ``fakeregfile_128x64``, 0
   ``rtl/raster/dgs_raster_drain.sv``, ``u_raster.u_out.u_sum.u_ram``, "2,048 x 128", 32 of ``fakeregfile_128x64``, 0
   ``rtl/writer/dgs_tile_writer.sv``, ``u_tile_writer.u_beats``, 577 x 32, 13 of ``fakeregfile_32x46``, 672

The worst shape left is the binner's read-back buffer (531 x 256). We propose
to give its 19 words past 512 a ninth column of two macros, which is not made
yet.

Layout
------

Layout takes one run at a time. The default block is far past the size that
the stock flow lays out on one shared machine (the block around black-box
lanes alone is about 2 million cells), so ``make pnr`` lays out the units
below from ``syn/config.mk`` and ``syn/dgs_top.sdc``. ``PNR_RUNS`` holds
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
blocks V4 over a 48 nm strip just inside each pin edge. With the 5 um halo,
which keeps every pin edge at least 5 um from the next macro, the memory port
routes with no violation. Without the snap and the V4 blockage the router
left violations at these pins in every run.

Layout results
~~~~~~~~~~~~~~

Slacks are in picoseconds and area in square micrometres, with the macros
included and fill, tap and end cells left out. Setup is given as worst slack
and total negative slack, hold as worst slack. Time is the wall time of
layout and of the equivalence check. "x as any value" means that the
reference holds x (a read past the end of an array or a constant) and the
proof takes it as any value of the netlist.

.. csv-table::
   :header: "Make target", "Commit", "Cells", "Area", "Macros", "Setup WC", "Hold WC", "Setup BC", "Hold BC", "Unrouted nets, DRC", "Equivalence", "Time (s)"
   :widths: 12, 7, 7, 8, 5, 9, 6, 9, 6, 8, 11, 8

   ``pnr-fetch``, 1256976, "32,647", "4,086", 0, "+23.4, 0", +50.8, "+664.4, 0", +12.0, "0, 0", proved, "1,348 + 83"
   ``pnr-raster_lane``, 743eefe, "31,780", "3,983.2", 0, "+67.8, 0", +39.5, "+764.9, 0", +6.9, "0, 0", proved, 98 + 17
   ``pnr-ctrl``, 743eefe, "58,730", "10,015.4", 20, "+672.9, 0", +47.4, "+1,058.0, 0", +8.1, "0, 0", "proved, x as any value", 247 + 115
   ``pnr-mem_port``, 743eefe, "119,759", "28,255.2", 49, "+74.6, 0", +66.8, "+469.3, 0", +12.1, "0, 0", proved, 504 + 48
   ``pnr-splat_fetch``, f3eda4e, "176,725", "62,239.1", 268, "+70.5, 0", +19.2, "+466.2, 0", +11.5, "0, 0", "proved, x as any value", "3,548 + 279"
   ``pnr-sh``, 7829d32, "255,869", "36,158", 36, "+52.5, 0", +38.0, "+533.0, 0", +5.0, "0, 0", "proved, x as any value", "2,289 + 387"
   ``pnr-project``, 7829d32, "356,036", "48,139", 4, "+77.8, 0", +19.6, "+514.2, 0", +1.4, "0, 0", proved, "2,332 + 716"
   ``pnr-sorter1024``, 743eefe, "234,502", "48,622.9", 46, "+187.8, 0", +25.0, "+555.4, 0", +6.1, "0, 0", "proved, x as any value", 492 + 104
   ``pnr-tile_writer``, 630184f, "479,910", "62,840.1", 13, "+59.0, 0", +15.7, "+539.9, 0", +6.0, "0, 0", "proved, x as any value", "1,372 + 238"
   ``pnr-binner_cover``, e8a677f, "257,464", "40,363.1", 20, "+154.6, 0", +21.3, "+529.1, 0", +4.3, "0, 0", proved, "1,375 + 405"
   ``pnr-raster_lane64``, 865efe3, "47,908", "5,816.4", 0, "+26.5, 0", +37.1, "+740.5, 0", +0.4, "0, 0", proved, 142 + 22
   ``pnr-sorter``, 743eefe, "251,232", "66,929.9", 52, "+9.6, 0", +33.5, "+487.5, 0", +2.4, "0, 0", "proved, x as any value", "1,035 + 157"
   ``pnr-binner``, 114ce44, "851,849", "212,760.2", 341, "+96.8, 0", +25.6, "+545.7, 0", +6.6, "0, 0", "proved, x as any value", "2,197 + 555"
   ``pnr-raster64``, , "154,279 and 64 lanes", n/a, 64 lanes, "missed, best -2,771.5, -18,908,822", "+6.0", not reached, not reached, not routed, not run, n/a
   ``pnr-raster_row``, 51a3875, "410,470", "55,516.0", 0, "+50.8, 0", +15.7, "+121.5, 0", +6.1, "0, 0", proved, 454 + 131
   ``pnr-raster``, 51a3875, "433,874 and 16 rows", "1,976,495.2", "16 rows, 40", "-255.5, -207,893.3", +22.9, "+498.0, 0", -20.7, "0, 0", "proved, x as any value", 479 + 59

The commit is that of the RTL laid out, or of the tree for
``pnr-raster_lane64`` and ``pnr-binner``, whose RTL is that of commits
630184f and c0d7f5d. The rows of commit 743eefe were laid out from the trees
of commits 5e711ca to 6903a8e, and the tile writer's RTL is that of commit
4eff040. Every unit's RTL has changed since its run, because each unit now
registers the job at its port.
``pnr-raster64`` is a run of an earlier 64-lane array around 64 lane macros
(see "Lane row and array of rows"), whose RTL commit is not recorded, and its
figures are those after the clock tree, on estimated wires.

- Every finished unit run routes every net with no DRC violation and meets
  setup and hold at both corners. Most hold buffers sit at input ports whose
  minimum delay counts from the ideal edge. With ``PNR_IO_TREE_<run>`` the
  binner took 1,577 after clock tree synthesis and 13,866 after global
  routing, and the 1,024-entry sorter 3,298 and 1,664.
- The binner took 2,197 s of layout on 5 threads with a peak of 11.9 GB, and
  its 341 macros leave 234,976 of 2,587,136 bits unused. The 4,096-entry
  sorter took a peak of 3.6 GB.
- ``pnr-raster_lane64`` routes signals up to M6 only, so that the lane's
  abstract leaves M7 free for the array's power grid.
- The worst WC setup paths of the memory port start at splat fetch's request
  length (``rd_req_i[148]``), a constant in the block. That of the 4,096-entry
  sorter (+9.6 ps) runs from ``mem_rd_beat_i`` to a table entry register.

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
corner that the array run takes (78 s on 4 threads).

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
register, macro or output port. The region is sized for these cells at the
run's 40% utilization, and the placer keeps them inside it and every other
cell out of it. The feeds, the controller and the rest of the shell take a
strip between the region and the rows' input edge, and the room above and
below the region. The grid of ``tools/pdn_array.tcl`` drops M7 straps onto
the rows' M6 straps. Placement runs without timing rounds
(``GPL_TIMING_DRIVEN``), and the port delays count from the clock tree. Hold
is repaired to a margin of 15 ps before routing and of 5 ps on the routed
design (``PNR_HOLD_MARGIN_raster``, ``PNR_ROUTE_HOLD_MARGIN_raster``),
because at BC the rows' clock pins and their hold times at the row inputs ask
for more than the feeds' last registers give.

Both runs of the table were laid out from the tree of commit a3564b4 (RTL
51a3875) on 5 threads. The row's first equivalence check ran out of its
budget while the disk was full, and ``make eq-raster_row`` on the same
results proved it. ``syn/pnr_report.py`` printed::

    pnr-raster_row
      cells 410470, area 55516.0 um2, macros 0
      WC: WNS 0.0 ps, TNS 0.0 ps, worst setup 50.8 ps, worst hold 15.7 ps
      BC: WNS 0.0 ps, TNS 0.0 ps, worst setup 121.5 ps, worst hold 6.1 ps
      unrouted nets 0, DRC 0, equivalence proved
      time: layout 454 s, equivalence 131 s, peak memory 5.3 GB (5_2_route)
      pass

    pnr-raster
      cells 433874, area 1976495.2 um2, macros 56
      WC: WNS -255.5 ps, TNS -207893.3 ps, worst setup -255.5 ps, worst hold 22.9 ps
      BC: WNS 0.0 ps, TNS 0.0 ps, worst setup 498.0 ps, worst hold -20.7 ps
      unrouted nets 0, DRC 0, equivalence proved (x of the RTL taken as any value)
      time: layout 479 s, equivalence 59 s, peak memory 5.6 GB (5_2_route)
      FAIL: setup at WC, hold at BC

The worst WC path of the array runs inside the setup, from ``rebase1_q`` to
``half10_q`` (a multiply and subtract of one stage, +54 ps when the setup is
synthesized alone), followed by the ``job_flush_i`` port into the setup's and
the shell's control pipelines (-233.7 ps), whose gate drives several hundred
loads. The BC hold misses are at the row inputs, from the feeds' last
registers (``fields_r_q``, ``coef_r_q``). The next steps we see are in the
shell: a register on the job start and flush inputs in front of those
pipelines, the setup kept compact rather than spread along the column beside
the stack, and a hold margin at the row inputs.

``pnr-raster64`` lays out the 64-lane array (``synth-raster64_shell``)
around 4 rows of the 64-lane build (``pnr-raster_row64``) with the same
scripts, and has not been run. Its row in the table is that of an earlier
array around 64 lane macros, which did not route. Most of its failing ends
were lane inputs that one net drove to all 64 lanes, which every lane now
takes through a register of its own.

Gate-level simulation
---------------------

We simulate the synthesized netlist of the 64-lane, 1,024-entry build with SH
degree 3, the smallest build that the tests cover and that still runs the
smoke scene. ``make synth-top_gl`` joins the block around black-box rows
(``synth-top_gl_shell``) and the row of the 64-lane build
(``synth-raster_row64``), and a wrapper of ``dgs_top``'s shape
(``dv/top/tb_gl_top.sv``) holds the netlist, so the top-level testbench runs
on it unchanged. The simulator takes the platform's cell models with delays
and timing checks off and the macro models of ``rtl/macros``.

.. csv-table:: ``make synth-top_gl SYN_STA=0``, RTL of commit 275ce10
   :header: "Make target", "Cells", "Registers", "Area (um2)", "Setup estimate (ps)"
   :widths: 34, 16, 16, 16, 18

   "``synth-top_gl_shell``, 4 rows as black boxes", "2,454,206", "508,096", "526,566", -1
   ``synth-raster_row64``, "505,105", "84,249", "70,553", -5

``make synth-top_gl SYN_STA=0 SYN_THREADS=2`` took 390 s for the shell and
60 s for the row beside a layout run. The netlist timing was left out for
memory, and the joined netlist was not timed. The shell's estimate misses by
1 ps and the row's by 5 ps (see "Whole block" for the row's path).

.. csv-table:: Gate-level tests on the netlist of the RTL of commit 275ce10
   :header: "Make target", "Start", "Checks", "Result"
   :widths: 18, 18, 40, 24

   ``test-gl-reset-x``, "unknown values, reset held 8 clocks", "every bit of valid, ready and last of every channel of both ports, of both response codes and of the interrupt, at each of the 200 clocks after reset; one unknown bit fails the test", "pass (netlist of commit 253be0f), no control output unknown at the end of reset and 14 known for the 200 clocks after it"
   ``test-gl-smoke``, unknown values, ``test-top-smoke``'s scene and checks against the model, "pass (netlist of commit be5865e), 100% of 32,768 RGBA8 channels within 1 LSB, a job of 5,976 clocks"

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
- A layout of the blend array around its rows (``pnr-raster``) that meets
  timing. Its latest run misses setup at WC by 255.5 ps and hold at BC by
  20.7 ps.
- The 64-lane array around its rows (``pnr-raster64``).
- Layout of the sorter at 2,048 entries.
- ``make pnr`` as one call on one commit. Its runs were made one by one on
  the commits of the layout table, and every unit's RTL has changed since
  its run.
