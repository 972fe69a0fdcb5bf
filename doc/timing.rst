Timing
======

We synthesize each unit alone at the slow corner of ASAP7 and time it against
the 2,080 ps clock of ``syn/dgs_top.sdc``. The RAM wrappers stay black boxes
everywhere, and the array and the whole block are also built around black-box
lanes, which are timed in a run of their own. Most figures below are
estimates before layout. Sign-off belongs to layout, which takes the same
constraints (``make pnr-<run>`` for one run).

Flow
----

Every run is a make target of ``syn/syn.mk``. The synthesis commands and the
tool that runs them are in ``tools/`` (``tools/synth.mk`` and
``tools/synth.tcl``).

- ``make synth-<run>`` collects the sources of the unit's folders (with the
  package, the common wrappers and the operators), synthesizes the top module
  of the run and then times the netlist at both corners (``make sta-<run>``).
- ``make synth`` builds the whole default block (``synth-top``).
- Results go to ``build/syn/<run>/``: the netlist, the synthesis log, the
  result summary, path reports, cell usage and the timing reports of both
  corners.

Registers keep the polarity of the RTL, so that the netlists can be proved
against it. The runs use up to ``SYN_THREADS`` threads (4 by default).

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

Unit runs use the same file. Note that this puts the 600 ps port budget on
ports that the block drives from registers, above all ``job_i``, which comes
straight from the job register of the control unit. Paths from such ports are
marked in the tables, because they are pessimistic in a unit run and are
judged in the run of the whole block.

RAM wrappers (``dgs_ram_1rw``, ``dgs_ram_1r1w``) are black boxes in every
run. Synthesis then takes their outputs as valid at 40% of the period
(832 ps) and their inputs as needed by 60% (1,248 ps). This is pessimistic
against the platform's macros, whose clock-to-output delay is about 220 ps.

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

Area is the cell area in square micrometres without the black boxes.
Negative setup slack is a failure. Paths from ports are marked (port).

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
     - 1,111
     - 71
     - 128
     - +11
     - +13
     - ``a_i`` (port) to ``sign_q``, exponent compare, align and add of stage 1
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
     - 180,649
     - 46,147
     - 26,229
     - +5
     - +11
     - ``keybuf_size_q`` to ``half_base_q``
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
     - 325,000
     - 38,411
     - 43,399
     - -211
     - +5
     - ``job_i`` (port, view matrix) to ``u_view.g_row[2].u_offset.sign_q``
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
     - 504,818
     - 109,257
     - 75,527
     - -57
     - +8
     - coverage row lanes, counter RAM read to RAM write (netlist timing of
       the same run: +122)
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
     - 28,106
     - 6,656
     - 4,096
     - +20
     - +12
     - tag RAM read data to tag RAM write data (both black box)
   * - ``synth-tile_writer``
     - ``dgs_tile_writer``
     - 357,680
     - 58,957
     - n/a
     - -39
     - +7
     - a background copy, the row register or a reciprocal output into a
       multiplier's first stage (netlist timing of the same run: +110)
   * - ``synth-ctrl``
     - ``dgs_ctrl``
     - 32,695
     - 6,882
     - 4,645
     - +80
     - +15
     - ``u_queue.u_ram`` (black box) to ``u_seq.job_q``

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
     - ``dgs_top``, default build, lanes as black boxes
     - 2,220,909
     - 484,562
     - 325,626
     - -1,338
     - +2
     - ``u_binner.u_scatter.u_groups.rd_ptr_q`` to
       ``u_binner.u_scatter.g_bank[0].u_queue.mem_q``

``synth-top_shell`` took 13 minutes on 4 threads and 8.0 GB of memory. It ran
before the binner's scatter was restructured and has not been repeated. The
binner path misses by so much that synthesis relaxes the whole clock to what
it can reach, so the other paths of this run are not final until that path is
fixed. The only other failing path in its estimate runs from
``u_mem_port.u_wr.u_w_fifo.rd_ptr_q`` to ``m_axi_wdata_o`` (-64 ps). An
earlier pass over older RTL had ``u_binner.band_idx_q`` into the scatter
banks as its worst path (-1,085 ps). Since ``band_cur`` became a register,
that path is not among the 50 worst ends of either run.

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
     - ``job_i`` to ``u_view.g_row[2].u_offset``, ``u_view`` cross terms and
       ``u_dilation_sq``
     - As above, the view matrix and the dilation enter stage 1 of adders and
       multiplies straight from the port. A register on the job fields at the
       unit's input, or the whole block's run, settles it.
   * - ``synth-top_shell``
     - ``u_mem_port.u_wr.u_w_fifo.rd_ptr_q`` to ``m_axi_wdata_o`` and
       ``m_axi_wstrb_o`` (port)
     - The read pointer of a two-entry FIFO selects all 577 bits of the AXI
       write channel, with a fan-out of 577, and drives the ports through the
       mux. The W channel outputs should come straight from registers.
   * - ``synth-splat_lookup``
     - ``issued_i`` to ``tags_next_o``
     - Combinational module run alone. Inside ``synth-splat_fetch`` it meets
       timing.

Paths from ``job_i`` fail only under the port budget of a unit run. In the
whole block they start at the job register of the control unit, and the run of
the whole block decides whether they need a register of their own. That run
cannot tell yet, because the binner path relaxes its clock.

Macros
------

The wrappers still build every array from registers. We list the arrays that
go through them and how they would map to the platform's RAMs. The platform
has one-port RAMs (``fakeram7_*``, one read or one write a clock, no write
mask) and small two-port register files (``fakeregfile_*``, one read and one
write a clock).

.. list-table::
   :header-rows: 1

   * - Wrapper instance
     - Kind
     - Words x bits
     - Mapping
   * - ``dgs_splat_fetch`` record data
     - 1R1W
     - 2,048 x 256
     - 64 of ``fakeregfile_128x64``
   * - ``dgs_splat_fetch`` tags (two)
     - 1R1W
     - 256 x 232
     - 8 of ``fakeregfile_128x64`` each
   * - ``dgs_sorter`` scratch banks
     - 1RW
     - 1,024 x 256
     - 4 of ``fakeram7_256x256`` per bank
   * - ``dgs_binner_wcb`` keys
     - 1R1W
     - 2,048 x 64
     - 16 of ``fakeregfile_128x64``
   * - ``dgs_binner_wcb`` tile state
     - 1R1W
     - 1,080 x 69
     - 18 of ``fakeregfile_128x64``
   * - ``dgs_binner_count`` counts (two)
     - 1R1W
     - 2,160 x 20
     - 17 of ``fakeregfile_128x64`` each
   * - ``dgs_binner_readback``
     - 1R1W
     - 128 x 512
     - 8 of ``fakeregfile_128x64``
   * - ``dgs_binner_recwr`` (two)
     - 1R1W
     - 64 x 256
     - 4 of ``fakeregfile_64x64`` each
   * - ``dgs_mem_rob`` reorder buffers
     - 1R1W
     - 128, 160 and 192 x 514
     - 9 of ``fakeregfile_128x64`` per 128 words
   * - ``dgs_sh`` coefficients
     - 1R1W
     - 32 x 1,536
     - 34 of ``fakeregfile_32x46`` side by side
   * - ``dgs_front_outbuf``
     - 1R1W
     - 128 x 259 and 64 x 117
     - ``fakeregfile_128x64`` and ``fakeregfile_64x64`` tiles
   * - ``dgs_tile_writer`` row buffer
     - 1R1W
     - 32 x 577
     - 13 of ``fakeregfile_32x46``
   * - ``dgs_splat_queue`` halves
     - 1R1W
     - 256 x 62
     - 2 of ``fakeregfile_128x64`` each
   * - ``dgs_mem_rd`` and ``dgs_mem_wr`` addresses
     - 1R1W
     - 128 x 40 and 160 x 40
     - 1 and 2 of ``fakeregfile_128x64``
   * - ``dgs_ctrl_queue``
     - 1R1W
     - 8 x 2,681
     - stays in registers, as 8 words are too few for a macro

Nearly every wrapper instance is 1R1W, so most arrays map to tiles of the
register files, of which the largest is 128 x 64 (the record cache takes 64).
Only the sorter's scratch can use the larger one-port RAMs. A macro per size
would be chosen in the wrappers by a ``define`` (for example
``DGS_RAM_MACROS``), with a generate block that tiles the macro over depth and
width, decodes the upper address bits and registers the tile select for the
read mux. The RTL model stays the default for simulation. The macros' LEF and
Liberty files then go into ``RAM_MACROS`` of ``syn/config.mk``. Each macro
also needs a simulation model of its own. The register file has a read and a
write clock, both tied to ``clk_i``, and a write mask, tied high.

The output banks of the array (``u_out.acc_bank_q`` and ``u_out.trans_bank_q``
in ``dgs_raster_out``, 147,456 bits) are register arrays outside the wrappers,
written by every lane in the same clock. They are 86% of the registers of
``synth-raster64_shell``.

Layout
------

``syn/config.mk`` is the configuration for the stock OpenROAD flow. It takes
the netlist of a run as synthesized (``SYN_UNIT`` names the run and
``DESIGN_NAME`` its top module), the same constraints, and both corners.
``make pnr-<run>`` lays out a run whose netlist has no black boxes, in
``build/syn/<run>/pnr/``.

Three runs went through layout, with the constraints as they stand now. All
routed with no DRC violation and closed setup and hold at both corners.

.. list-table::
   :header-rows: 1

   * - Make target
     - Setup slack, slow (ps)
     - Hold slack, fast (ps)
     - Area after repair
     - Hold buffers
     - Worst setup path
   * - ``pnr-fp32_add``
     - +108
     - +19
     - 142
     - 0
     - ``a_i`` (port) to ``sign_q``
   * - ``pnr-raster_lane``
     - +54
     - +7
     - 3,227
     - 918
     - ``ctl_i`` (port) to ``g_acc[0].u_acc.sign_q``, forwarding select into
       the colour sum
   * - ``pnr-sorter_merger``
     - +171
     - +15
     - 6,904
     - 5,780
     - ``read_pending_q`` to ``read_addr_o`` (port)

Not run
-------

- ``synth-top`` and ``synth-raster64``. A lane is 22,000 cells, so the default
  build holds about 5.7 million cells in its lanes alone, and the 64-lane array
  about 2.5 million (1.8 million of them in lanes). Neither fits the time and
  memory of a shared machine. The array is covered by ``synth-raster_lane``,
  ``synth-raster_lane64``, ``synth-raster64_shell`` and ``synth-top_shell``.
- Equivalence of the netlists with the RTL, and layout of the runs not listed
  under Layout.
