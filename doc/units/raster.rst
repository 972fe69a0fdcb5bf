Setup and blend array
=====================

``dgs_raster`` renders one 16x16 tile at a time from the splat tokens of the
ping-pong splat queue. A setup pipeline rebases each splat's quadratic to the
tile origin and turns it into fixed-point coefficients with a per-splat scale.
The lanes are built as ``Lanes/16`` rows of 16 (``Rows`` = 16, 8 or 4), and
each row is fed through its own registers, so that no register of the shell
drives the lanes directly. Lane ``c`` of row ``r`` sits at pixel
column ``c`` and covers the pixel rows ``r + g*Rows`` for its pixel groups
``g``, so a splat takes ``256/Lanes`` clocks (one slot). Each lane evaluates
the polynomial exactly, computes alpha from a table-and-quadratic exponential,
and keeps the transmittance and the binary32 colour and depth sums of its
pixels. At the end of a tile every lane copies its pixel state into its own
output bank. The banks form a chain through the rows, which drains 16 pixels
per clock through the even-odd join into tile RAMs. The tile writer reads the
tiles from there as 16 ``pix_row_t`` rows while the next tiles run.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``dgs_raster``
     - job field register, token port registers, pixel-group rebase, field delays, central slot control, row feeds and rows
   * - ``dgs_raster_port``
     - register stage of one token stream, two tokens deep
   * - ``dgs_raster_ctrl``
     - token intake, slots, tile change, discard after termination, termination register, perf pulses, idle
   * - ``dgs_raster_setup``
     - per splat and tile: offsets, scaled conic, six coefficients in binary32
   * - ``dgs_raster_scale``
     - splat scale, conversion to lane words, range test
   * - ``dgs_raster_feed``
     - one row's broadcast copy, constant products and two-stage row rebase
   * - ``dgs_raster_row``
     - 16 lanes with their input registers, slot control pipeline, done flag and drain link
   * - ``dgs_raster_lane``
     - one lane: polynomial, support, exponential, alpha, transmittance, interleaved sums, output bank
   * - ``dgs_exp_table``
     - 32-segment quadratic table of 2^-f, written by ``gen_exp_table.py``
   * - ``dgs_raster_out``
     - even and odd sums joined, tile places, row read
   * - ``dgs_raster_drain``
     - one chain's drain: tiles due, row and place counters, tile RAMs
   * - ``dgs_raster_pkg``
     - formats, tree depth, stage numbers

Slots and tile change
---------------------

The controller counts slots of ``256/Lanes`` clocks and takes at most one splat
per slot, always from the stream of the current tile's parity. A ``TokStart``
of the next tile is taken from the other stream as soon as it arrives, so its
tile information is ready before the current tile ends. At the end of a tile
(``TokEnd`` or termination) the same slot carries a boundary marker and, if
the next tile's first splat is at the head of the other stream, that splat
too. The tile change therefore costs no clock.

Every slot carries a control word (``ctl_t``) down the setup and then down a
control pipeline in each row, shared by the row's 16 lanes: splat present,
splat index 0 or 1, index parity, boundary marker, capture, pixel group and
tile tag. A boundary marker resets the pixel state of each pixel as it passes
the stage that holds that state, after the old value has been copied into the
lane's output bank. The hand-off rules are in `Output buffer`_.

After a termination the controller sets a discard window on the tile's stream.
Tokens with that tile's tag are taken and dropped until a token with another
tag arrives, ``TokEnd`` included.

The stream bit of each tile (bit 0 of its sequence number) selects between the
two stream heads, and the controller keeps copies of it so that no copy
drives the whole token. ``cur_select_q`` (current tile), ``nxt_select_q``
(next tile) and ``want_select_q`` (the tile whose ``TokStart`` is awaited, bit
0 of ``want_seq_q``) hold one copy per six bits of the token and one more,
which serves the rest of that stream's control. One select function picks the
token of each from the two heads slice by slice. Assertions check every copy
against the tile it belongs to.

The setup takes the record and tile of a slot's item from the current tile's
head whenever the current tile is active, not terminating and shows an item
there, and from the next tile's head otherwise. Such a tile can neither end
nor start the next tile in that slot, so the choice agrees with the slot
decision for every item, and the select waits only for the head's kind.
``RecordOfItem`` checks it against the slot decision.

Token ports
-----------

Each stream enters through its own ``dgs_raster_port``, a head register and a
skid register, before any select or setup logic. The controller reads the two
head registers as its stream heads, and its ready empties a head.
``splat_ready_o`` is a register that is high when the skid register is free
and the stream may take a token (see below), and the skid register takes the
port in every clock with ready high. A stream that the controller reads every
clock therefore passes one token per clock. We used a skid
register and not a FIFO of two words so that the head is read straight from
a register, with no read pointer in front of the selects.

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Function
   * - ``head_q``, ``head_valid_q``
     - token, 1
     - stream head seen by the controller
   * - ``skid_q``
     - token
     - second token, taken while the head waits
   * - ``skid_valid_q``
     - 26 copies
     - skid holds a token, one copy per 12 bits of the head's load select and one for the control
   * - ``ready_q``
     - 50 copies
     - skid free and the stream allowed, one copy per 6 bits of the skid's load enable and one for ``splat_ready_o``
   * - ``port_seq_q`` (shell)
     - 16
     - splat fetch's current tile, as seen at the port
   * - ``next_taken_q`` (shell)
     - 2
     - the stream of the tile after it has taken a token

Splat fetch keeps the raster's position as its current tile. It moves to the
next tile when that tile's ``TokEnd`` is taken at the port or the tile
terminates, and a ``TokEnd`` of a later tile taken at the port is lost to
it, which stalls the job. The shell therefore keeps a copy of that position
(``port_seq_q``), moved by the same two events. The stream of the current
tile takes a token whenever its skid register is free. The other stream
carries the next tile, whose first token is its ``TokStart``, and takes one
token only until the position reaches that tile. ``PortEndInOrder`` checks
that no ``TokEnd`` of a later tile is taken. Without this rule the default
build stalled in ``make test-top-term-points``, where a one-item tile's
``TokEnd`` was taken while the tile before was still current.

A port net now loads two registers and the position logic, and no port bit
reaches the setup in the clock that it arrives. For splat fetch the stream
rules change as follows:

- A token of the current tile is taken at the port up to two tokens ahead of
  the slot that uses it, and at least one clock before that slot. The next
  tile's ``TokStart`` is taken as before, and its first item once the
  current tile's ``TokEnd`` has been taken at the port. If that ``TokEnd``
  reaches the head register in the clock after the port took it, the next
  tile's first item is a clock late for the tile change, and the change
  costs that clock.
- A token may still be withdrawn after a termination while ``splat_ready_o``
  is low. A token already taken belongs to the array, and the discard window
  drops the terminated tile's tokens from the head as before.
- A tile can terminate after its ``TokEnd`` has been taken at the port but
  before the controller reads it. Splat fetch has then moved on and ignores
  the termination, which is correct because every token of the tile has
  left splat fetch. The array drops the ``TokEnd`` that it holds. The cover
  point ``cp_term_after_port_end`` of the top-level testbench counts this
  order of events (see Verification).
- A job start or flush empties both stages in its own clock, and a token
  taken in that clock is dropped. ``splat_ready_o`` is no longer forced high
  under ``job_flush_i``. It is high from the clock after.
- ``idle_o`` stays low while a head register holds a token.

The window between a terminating splat and the termination pulse is counted
from the controller's slot, which takes the splat from the head register. The
port stage adds at least one clock between the handshake at the port and
that slot.

Setup
-----

The setup expands each splat's quadratic around a pivot pixel ``(i0, j0)``
of the tile, the pixel nearest to the mean, clamped to the tile on each axis
(``i0 = floor(u) - 16*tx`` limited to 0 to 15, and the same for ``j0``). With
pixel offsets ``i, j`` in 0 to 15 and the pivot's offset from the mean
``X0 = 16*tx + i0 + 0.5 - u``, ``Y0 = 16*ty + j0 + 0.5 - v``, the lanes
evaluate ``y = L*q`` with ``L = log2(e)/2``, so that ``exp(-q/2) = 2^-y``.
The setup scales the conic by ``L`` (``aL = L*a``, ``eL = L*e``) and forms,
in binary32 through the shared operators:

.. code-block:: none

   w   = X0 + r*Y0
   p20 = aL             p11 = 2*aL*r        p02 = aL*r*r + eL
   p10 = 2*aL*w         p01 = 2*(aL*r*w + eL*Y0)
   p00 = aL*w*w + eL*Y0*Y0

The coefficients come from the factored form, so none is the small difference
of the large terms of the expanded conic, and ``p00`` is a sum of two
non-negative products. The pivot's centre is exact in binary32, so each offset
is rounded once. The support level ``L*k^2`` is a job constant.

After the conversion to fixed point below, the polynomial is shifted from the
pivot to the tile origin in integers:

.. code-block:: none

   c20 = p20      c11 = p11      c02 = p02
   c10 = p10 - 2*i0*p20 - j0*p11
   c01 = p01 - 2*j0*p02 - i0*p11
   c00 = p00 - i0*(p10 - i0*p20 - j0*p11) - j0*(p01 - j0*p02)

The shift is exact, so every pixel sees the pivot's polynomial at its own
offset ``(i - i0, j - j0)``. We expand around the pivot because the rounding
of a binary32 coefficient is relative to that coefficient. Around the tile
origin, a needle at the dilation bound lying on row 15 of its tile has
``c00`` and ``c02*225`` near 1.7e5 and ``c01*15`` near -3.3e5, and on its
own row they cancel to zero, so their roundings left ``y`` off by about 0.02 and the row
2 LSB dark. Around the pivot the needle's row has ``j = j0``, and the thin
direction's terms are zero there. The multiplications by ``i0`` and ``j0``
are by 4-bit values and take four pipeline stages: the pivot products, the
linear terms with the inner sums of ``c00``, the two products of the inner
sums, and ``c00``. The inner sums have a register of their own because a
44-bit subtract and its product in one clock were the worst path of the
array's layout. Each product takes its offset from four copies of the
offset register, one per 11-bit slice of the word, so that no offset bit
drives more than 11 partial product gates.

Ten of the setup's twelve binary32 multipliers take three copies of each
operand, one per partial product and one for the exponent and special cases
(the ``Copies`` parameter of ``dgs_fp32_mul``). The operators that feed them
(``u_y0``, ``u_w``, ``u_a_l``, ``u_p1``, ``u_h`` and ``u_g``) keep four copies
of their result register, three for the multiplier and one for the delay
lines, and the delay lines in front of the multipliers keep three copies of
their last stage (the ``Copies`` parameter of ``dgs_delay``). A line that
also feeds a later line (``y0``, ``e*L`` and ``w``) keeps a fourth copy for
it, so that every copy of a multiplier operand loads that multiplier alone,
which the fan-out check of ``make synth`` requires. A product that
reads ``y0`` or ``w`` through a delay line starts at least a clock after the
adder, so that it reads the line's copies and not the adder's result
register. The other two multipliers, ``u_k_level`` and ``u_a_l``, take one
copy of each operand.

Four multipliers read another multiplier's result register straight in:
``u_p1`` (``aL``), ``u_p1r`` (``p1``), ``u_hy`` (``h``) and ``u_gw`` (``g``).
These have the split first stage (``SplitStage`` of ``dgs_fp32_mul``), which
forms three 24 x 8 partial products and adds them in a stage of its own, so
each takes ``FpMulSplitLat`` = 3 clocks. ``make synth`` had the path from
``u_p1``'s result into ``u_p1r``'s first stage 30 ps short of the clock, and
the other three are paths of the same kind. The delay lines are set so that
every product meets its partner as before. The chain of ``u_p1`` and
``u_p1r`` takes two clocks more and still ends before the constant term.
``u_hy`` and ``u_gw`` feed the constant term's last sum (``u_c00``), which
ends a clock later, and every output of the setup moves with it. ``u_k_level``,
``u_a_l`` and ``u_e_l`` keep the short form. Their second operand is the
constant ``L``, so their first stage adds a few shifted copies of one operand
and is shorter than a full partial product.

The splat scale ``2^K`` bounds the largest eigenvalue of the scaled conic
(``K`` = larger exponent of ``p20`` and ``p02``, plus 2) and ``L*k^2/512``.
Every coefficient and the support level are then converted to 44-bit integers
in units of ``2^(K-28)``. For a tile that the splat can reach,
``p00 < 2^(K+11)`` and ``|p10|, |p01| < 2^(K+7)``. When a converted
coefficient is above these bounds, every pixel of the tile has ``y`` above
``2^(K+9)``, which is at least the support level, so the splat is marked out
of range and skipped at every pixel of the tile. The same happens for a
non-finite coefficient or an invalid record. ``K`` below -26 is raised to
-26. Within these bounds the shifted words stay below ``2^(K+13)``, and the
lane's sums wrap in two's complement, which leaves ``Q`` exact whenever its
true value fits its word. The scale keeps a copy of each coefficient's sign,
and of the support level's saturation flag, per 11-bit slice of the word, and
each copy negates or saturates its own slice. The setup latency is 23 clocks
(``SetupLat``).

Range of the splat scale
------------------------

Job validation refuses a DILATION below 2^-10. We show that the conic then
never needs ``K`` above 11, so the setup has no skip for a large ``K``, and
that the lane words are then fine enough for the accuracy targets. The
assertion ``ConicBeyondScale`` of ``dgs_raster_scale`` still flags a valid,
finite record whose conic asks for more than 22.

- Every eigenvalue of the projected covariance ``S`` is at least the
  dilation, so every eigenvalue of the conic ``S^-1`` is at most 2^10.
- The record's ``a = Syy/D`` and ``a*r^2 + e = Sxx/D`` are the diagonal
  entries of ``S^-1``, so both are at most 2^10. The projection forms ``D``
  as a sum of squares and dilation terms, so its binary32 result is within a
  few ulps.
- ``a``, ``r`` and ``e`` are float24 with 15 fraction bits, so each is
  rounded by at most 2^-16 relative. All terms of ``a*r^2 + e`` are
  non-negative, so the stored values give at most ``2^10 (1 + 2^-16)^3``.
- The setup scales by ``L = 0.7213`` and rounds about four times in
  binary32. ``p20`` and ``p02`` stay below ``0.7214 * 2^10``, which is below
  2^10, so their binary32 exponent is at most 9.
- ``K`` is that exponent plus 2, at most 11, against the limit of 22.
- The coefficient words hold ``QFrac = 28`` fraction bits below 2^K, so each
  is rounded by at most 2^(K-29). With pixel offsets of at most 15 the
  weights of the six words of a pixel sum to less than 2^10, so ``y`` is off
  by less than 2^(K-19), at most 2^-8 for ``K = 11``. That moves alpha by
  less than 0.3% relative, below one RGBA8 step. At the earlier bound of
  2^-20 (``K = 21``) the same sum allows an error of 4 in ``y``, and
  ``tb_raster`` saw colour errors of up to 164 LSB there.

The support level can still ask for a larger ``K``, but only for ``K_SIGMA``
above about 54,000, since ``L*k^2`` must reach 2^31. ``K`` is then held at 22
and the support level saturates at the largest word, so every pixel of the
polynomial's range passes the support test.

The far test removes no pixel that could blend. With ``Q`` the scaled
quadratic and ``d`` the offset of a pixel from the pivot,
``Q(pivot) <= 2 Q(pixel) + 2 Q(d)``, and ``Q(d) <= 450 * 2^K`` because the
trace of the scaled conic is below ``2^K`` and ``|d|^2 <= 450``. A tile with
``p00 >= 2^(K+11)`` therefore has ``y >= 574 * 2^K`` at every pixel, above
the support level (below ``2^(K+9)``) and, for ``K >= -3``, above 64, where
alpha is below 2^-64. The tests on ``p10`` and ``p01`` follow from the one on
``p00``, because positive definiteness gives ``p10^2 <= 4 p00 p20`` and
``p01^2 <= 4 p00 p02``.

A tile also never lies 2^13 pixels from a splat that reaches the blend
array. The OFFSCREEN cull keeps a splat only when the square of half-side
radius (at most 2,047) around its mean meets the viewport (at most 1,440
pixels), so the mean lies within 2,047 pixels of the viewport on each axis.
Every pixel of the viewport is then within 3,487 pixels on each axis and
4,932 pixels in all, below 2^13 = 8,192. The far test is therefore a guard
for the fixed-point words and not a limit on distance.

Array tree
----------

The setup output reaches the lanes through four registers, so that every net
between them has at most 16 register loads and a wire between two rows is a
single register-to-register hop:

.. list-table::
   :header-rows: 1

   * - Clock after the setup output
     - Register
     - Work
   * - 1
     - broadcast copy (``dgs_raster_feed``, one per row)
     - six coefficients of the slot's pixel group, splat fields already delayed to their stage, slot control, job fields, drain shifts, flush
   * - 2
     - row products (``dgs_raster_feed``)
     - ``r*c01``, ``r*r*c02`` and ``r*c11``, everything else passed on
   * - 3
     - row rebase (``dgs_raster_feed``)
     - ``c00 + r*c01`` and ``c10 + r*c11``, everything else passed on
   * - 4
     - row rebase (``dgs_raster_feed``)
     - three coefficients of the row, everything else passed on
   * - 5
     - row input (``dgs_raster_row``)
     - lane stage 0

Each source register of the shell (the setup's output, the field delay lines,
the job field register, the drain's shift and the flush register) drives the
16 broadcast copies and nothing else. The setup doubles its last control
stage, so that the central slot control and the pixel group select take the
second copy, and each drain keeps a copy of its busy flag as the shift. Every
row sees every event on the same clock. The package names the depth
``TreeLat`` = 5. The constant products have a register of their own, and
their sum takes two more, so that no clock holds a product and a 44-bit add
together. Each of those sums is written as a carry select, the low half
beside the high half for either carry, because synthesis built the whole-word
sums as ripple adders that the feed's strip in the array's layout stretched
past the clock.

With fewer than 256 lanes, pixel group ``g`` of a slot covers the pixel rows
from ``j0 = g*Rows``. The shell shifts the polynomial by ``j0`` rows ahead of
the broadcast copies, and each feed then shifts it by its own row ``r`` with
constant multipliers:

.. code-block:: none

   group:  c00' = c00 + j0*c01 + j0*j0*c02     c01' = c01 + 2*j0*c02     c10' = c10 + j0*c11
   row:    c00'' = c00' + r*c01' + r*r*c02     c10'' = c10' + r*c11       c20'' = c20

Both shifts are exact in 44-bit wrapping arithmetic, so every pixel sees the
same integer value of the polynomial in every build, and everything after it
is the same sequence of operations. Output is bit-identical for 64, 128 and
256 lanes.

The setup takes a slot's record in phase 0 only, and the shell holds that
setup for the later groups. Its valid is low in the other phases, because the
stream head then shows the next token or, with the stream empty, an undefined
payload that an unwritten queue word can make look like a valid record.

The shell delays the splat fields centrally to a clock ahead of their stage
(``StQ`` for the support level, shift and range flag, ``StM`` for the
opacity, ``StW`` for the colour and depth), the tree adds its four clocks to
them as to the coefficients, and the lane's input register adds the last
one. The job fields that the array uses (``k_sigma``, ``alpha_cap``,
``alpha_min``, ``t_term``) are taken into a register at the port on every
clock, and only that register is read. ``k_sigma`` is read by the setup
alone and is held in six copies, three for each operand of the multiplier
that squares it. The control unit holds the job from a clock before the
start pulse, so the register has the new job in the pulse's clock.

The shell keeps one central copy of the slot control for the drain. Since
the rows run ``TreeLat`` clocks behind the setup output, an event that must
reach the rows at stage ``s`` is raised from the slot ``s`` clocks after the
setup output, and then travels the tree like the slot.

Reset
~~~~~

Every register of the shell and the output buffer takes ``rst_ni`` from the
port. The rows are hardened blocks whose timing model times their reset pin
as a data input, and the farthest rows lie about 1.5 mm from the reset port
in the layout, more than a net from the port crosses in the part of the
clock that the row leaves the array. Each row therefore takes its reset from
a release register of its own (``g_rst_row``, ``dgs_rst_stage``), which
placement puts beside the row's pin: it asserts the row's reset with the
port and releases it one clock later, which the assertion ``RowResetLater``
checks. The rows thus leave reset one clock after the shell. No splat can
reach the array that early, because a job needs its register writes and its
submit first. Outside synthesis the register's model is masked with the
port's reset, as the cell's clear holds it (the known issues say why).

A tree of such registers for the whole array, released together, met
recovery in layout, but the equivalence check answers no for a register
that drives an asynchronous clear (the known issues), so the shell and the
output buffer keep the port.

Flush
~~~~~

A job start or flush is registered at the port three times, and each of
these registers drives copies of its own, so that every register on the
flush path has at most 16 loads. The setup's control pipeline, the central
slot control, the output buffer and the feeds all take the flush from a copy
``FlushLat`` = 2 clocks after the port, and each is empty in the clock after.
A clear resets only the slot flags that act (item, first, second, marker,
capture and live) and lets the rest of the control word move on. The central
slot control is read by the drains alone, so there a clear resets marker and
capture.

.. list-table::
   :header-rows: 1

   * - Register
     - Clock after the port
     - Loads
     - Clears
   * - ``flush_tree_q``
     - 1
     - 16
     - the feeds' copies
   * - ``flush_q`` of each feed
     - 2
     - 9
     - slot flags and shifts at the broadcast copy, and marks the flush there
   * - ``flush_setup_q``
     - 1
     - 15
     - the setup's 12 copies and the central slot control's 3 copies
   * - ``clear_q`` of the setup, 12 copies
     - 2
     - 12
     - the six flags of two control stages each, the last copy those of the last stage and its double
   * - ``central_clear_q``, 3 copies
     - 2
     - 16, 16, 14
     - marker and capture of eight central stages each
   * - ``flush_out_q``
     - 1
     - 7
     - the output buffer's and the drains' copies and the valid mask
   * - ``clear_q`` of the output buffer, 2 copies
     - 2
     - 16 or fewer (fan-out check of ``make synth``)
     - tile places, row read and valid
   * - ``clear_copy_q`` of the output buffer, 5 copies
     - 5
     - 16 or fewer (fan-out check of ``make synth``)
     - one read address copy each
   * - ``clear_q`` of each drain, 2 copies
     - 2
     - 13, 5 or 7
     - tiles due, busy, row, place and shift, write valid
   * - ``flush_q`` of each row
     - 7
     - 505
     - the row's control pipeline, done flag and shift enables

The setup's output in the two clocks before its clear goes to the feeds
unmasked, and so does the drains' shift. These slots reach the rows ahead of
the flush marker, and the row's flush clears them with its whole control
pipeline. From the clock of the feeds' copy the setup's output is masked, and
from the clock after it the setup is empty. The slots that the rows still
evaluate meanwhile were all issued before the flush. Their captures load
banks that no drain reads, because the output buffer has cleared its tiles
due, and their done flags meet a controller that the flush has left with no
active tile.

The output buffer masks ``pix_valid_o`` with its flush register and the
copy behind it until its clear has passed, so that the port's valid is low
from the clock after the port's flush, as before. The tile writer is flushed
in the port's clock and never sees a row after it.

The controller keeps the ports for what must react in the flush's own clock.
There it takes every token (``splat_ready_o`` high under ``job_flush_i``) and
issues no slot. Its state clears a clock later from registers of its own
(``clear_q`` and ``start_q``), and the slot, the token capture, the
termination and the discard stay blocked in that clock too. The job start
hold is loaded from ``start_q``, so the first slot of a job comes
``2 + HoldClocks`` = 11 clocks after the start, as before. The rows clear
their done flags ``FlushLat + TreeLat`` = 7 clocks after the start, and the
controller's termination register has passed the last stale flag in the
clock after, before the first tile is active.

Idle follows every clock of a flush that meets a busy array down a shift
register of ``FlushLat + TreeLat + 1`` stages, and stays low until that
clock has passed the rows. A flush is held until the units report idle, so
a flush that meets an idle array leaves idle high, and idle never falls when
a flush is released. The quiet count that covers the pipelines restarts on
every slot with a splat or a boundary marker.

Lane rows
---------

Every row is the same module with ``Lanes`` as its only parameter, so it is
one layout for all rows of a build. Its 16 lanes take their column as a
constant of the row's own text (``Column`` = 0 to 15). Every row input goes
straight into a register, at most through a select, and every row output
comes straight from one.

.. list-table:: ``dgs_raster_row`` ports
   :header-rows: 1

   * - Port
     - Width
     - Function
   * - ``flush_i``
     - 1
     - flush, registered in the row
   * - ``coef_i``
     - 3 x 44
     - ``row_coef_t``, one clock before stage 0
   * - ``k2_i``, ``shift_i``, ``in_range_i``
     - 44, 6, 1
     - two clocks before stage ``StQ``
   * - ``opacity_i``
     - 19
     - two clocks before stage ``StM``
   * - ``color_i``
     - 4 x 32
     - two clocks before stage ``StW``
   * - ``ctl_i``
     - ``ctl_t``
     - slot control, one clock before stage 0
   * - ``alpha_cap_i``, ``alpha_min_i``, ``t_term_i``
     - 32 each
     - job fields
   * - ``shift_trans_i``, ``shift_sum_i``
     - 1 each
     - drain shifts
   * - ``trans_chain_i``, ``sum_chain_i``
     - 16 x 32, 16 x 256
     - entry 0 of each lane of the row below (zero for the last row)
   * - ``trans_chain_o``, ``sum_chain_o``
     - 16 x 32, 16 x 256
     - entry 0 of each lane, to the row above or the output buffer
   * - ``done_o``, ``done_seq_o``
     - 1, 16
     - all pixels of the row done, and the tile of the slot that set the flag

The row pipelines its control word ``Stages`` deep and hands the lanes every
stage. Synthesis keeps only the fields that a stage's readers use.

Lane datapath
-------------

The lane takes the row's three coefficients and multiplies only by its column
constants ``i`` and ``i^2``. Every lane input passes a register of the lane
first (stage 1 for the coefficients), so that a register of the row drives
the 16 lanes across the strip and no logic. The lane copies each stage of
the slot control that it reads from the row's stage before it, and registers
the drain shifts. Stage numbers count clocks from the row's input register.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - lane input register
   * - 2
     - ``c00 + c10*i`` and ``c20*i^2``
   * - 3 (``StQ``)
     - ``Q = c00 + c10*i + c20*i^2`` (44 bits, exact)
   * - 4
     - support ``Q <= k2``, and ``y`` by a right shift of ``{Q, 16'b0}`` by ``22-K``, 6 integer and 22 fraction bits, saturating at 64
   * - 5
     - table lookup by ``y[21:17]`` and the square of the offset's top 14 bits
   * - 6, 7 (``StM``)
     - ``m = c0 - c1*d + c2*d^2``, 26 fraction bits, held at 0.5 or above
   * - 8, 9
     - ``opacity*m`` (12 x 26 bits), rounded to binary32 with exponent ``opacity_exp - floor(y)``
   * - 10 (``StAlpha``)
     - ``alpha = min(cap, alpha)``, pass when supported and not below the minimum alpha
   * - 11-12
     - ``f = 1 - alpha`` (1 when the splat does not pass)
   * - 13-14
     - ``P(n) = f(n-1)*f(n)``
   * - 15-16 (``StT``)
     - ``T(n+1) = T(n-1)*P(n)``
   * - 17 (``StTerm``)
     - termination test ``T(n+1) < t_term``, done flag, ``T(n)`` for the weight
   * - 18-21
     - ``w = alpha*T(n)``, then ``w*red``, ``w*green``, ``w*blue``, ``w*z``
   * - 22-23 (``StAcc``)
     - even or odd sum by splat index parity

Caps, floors and the termination threshold are compared as integer bit
patterns, since every operand is non-negative.

Transmittance and sums
----------------------

The transmittance loop uses a two-splat lookahead. ``T(n+1)`` is formed from
``T(n-1)`` and the pair product ``P(n) = (1-a(n-1))*(1-a(n))``, which is
computed ahead of the loop. Each pixel keeps two chains (even and odd ``n``),
and a chain's value is needed again two slots later. With 256 lanes that is two
clocks, so the multiplier alone is the loop, and a result that leaves the
multiplier in the clock it is needed is forwarded from its output. For splat 0
and 1 the chain input is 1.0, and ``f(-1)`` is 1.0.

The colour and depth sums work the same way with the adder: even and odd
splats sum into separate chains, and the output bank joins them with one add
per channel when the tile is streamed. The result is one fixed sequence of
roundings per pixel, independent of lane count, memory timing and
backpressure.

The timing-critical loops are two kinds of 2-clock loop. One runs from the
multiplier output through a three-way select (1.0, forwarded, stored) into the
first multiplier stage, which adds one AND-OR level in front of it. The other
runs around each of the four accumulator adders, which read their sums a clock
ahead of the add. The stored sum of the item's group and parity, or the sum
written in that clock, goes into a read register. Only builds whose group
count divides the adder latency (256 and 128 lanes) keep a two-way select
that forwards a sum still in the adder, and with 64 lanes the adder takes its
operand straight from the register. The forward select has a copy for each
16-bit half of the sum, so that no copy drives more than 16 loads. The
termination test is a 31-bit compare on the registered multiplier output
feeding the done flag.

A slot that does not blend is gated at the colour products and not at the
adders. The sign and exponent of the weight and of each colour are cleared,
so the product is +0 and adds exactly +0 to the sums, and each adder takes
its operand straight from the product register. The significands are left
alone, because the multiplier reads a zero exponent as zero, so the gate
stays off the significand product. The weight's gate and each of the four
colour gates have their own copy of the blend flag. The assertion
``SkipAddsZero`` checks that every product of such a slot is zero.

Termination
-----------

A pixel is done when a passing splat would take its transmittance below
``t_term``. The splat is not blended and the pixel's transmittance stays
``T(n)``. Each lane keeps a done flag per pixel group. Once the last pixel
group of a live slot has passed the termination test, each row registers the
AND of its lanes' flags together with the slot's tile tag. The controller
ANDs the row flags in its own termination register, with row 0's tag, and
accepts the result only when the tag is the current tile's and the tile is
active and not already terminating. It then pulses ``term_valid_o`` with the
tile's tag, stops taking the tile's splats and ends the tile in the next slot.

A row flag that the tile before left high carries that tile's tag, so it
never terminates the tile after, even when the new tile starts in the slot
after the old tile's last splat. A job start clears the row flags through the
flush, and the hold before the first slot outlasts it, so a terminated last
tile of one job never terminates the first tile of the next. The controller
asserts that every row returns the same tag and that a tile is never
terminated before it has taken a splat.

The terminating splat's slot (phase 0, clock ``t``) reaches the pulse in 47
clocks:

.. list-table::
   :header-rows: 1

   * - Clocks
     - Step
   * - 23
     - setup
   * - 5
     - broadcast copy, row products, two row rebase registers, row input (lane stage 0)
   * - 17
     - the lane's input register and lane stages to the lane's done register (``StTerm``)
   * - 1
     - row done register
   * - 1
     - controller termination register, pulse in the same clock

With ``G = 256/Lanes`` pixel groups the row samples at the slot's last phase,
so the pulse is at ``t + 46 + G``. The controller takes a splat at every slot
boundary ``t + k*G`` up to and including the pulse's clock, so a terminated
tile evaluates at most ``1 + floor(46 * Lanes/256)`` splats after the
terminating one:

.. list-table::
   :header-rows: 1

   * - Lanes
     - Pulse after the terminating slot
     - Splats evaluated after the terminating splat
   * - 256
     - 47 clocks
     - 47
   * - 128
     - 48 clocks
     - 24
   * - 64
     - 50 clocks
     - 12

These splats count as evaluated pairs and leave the output unchanged. Before
the tree the pulse came 41 clocks after the slot (21 of setup, a broadcast
register, 17 lane stages and two steps of done reduction), which gave 41, 21
and 11 splats. The tree puts three more registers in front of the row and the
lane's own input register one more, and the lane's polynomial takes one stage
fewer, so the window grew by three clocks. The setup's fourth rebase register
added one more, and the feeds' product register another, which adds a splat at
256 lanes only. The split first stage of the setup's multipliers added one
more, which adds a splat at 256 and 128 lanes.

The splat fetch clears a tile's stream in the clock after its termination.
A token that the port has not taken may then be withdrawn, and the array's
stream hold assertion allows that. Tokens of the tile that the port stage
already holds are dropped by the discard window.

Output buffer
-------------

When the boundary marker passes stage 16 (``StT``) each lane copies the
transmittance of its pixel group into its output bank, and when it passes
stage 23 (``StAcc``) the even and odd sums. A capture takes priority over a
shift. Entry ``g`` of the lane in column ``c`` of row ``r`` holds the pixel
at column ``c`` of pixel row ``r + g*Rows``. On a shift entry ``g`` takes
entry ``g + 1`` of the same lane, and the last entry takes entry 0 of the same
column in the row below. The transmittance and sum chains are therefore two
shift registers of 16 pixels a step, whose end is entry 0 of row 0. A lane
drains its groups one after another, and at most one pixel row (16 x 288
bits) crosses a row boundary per clock, whatever ``Lanes`` is.

Drained row ``n`` (0 to 15) of a tile is pixel row
``(n mod Groups)*Rows + n/Groups``, a rotation of the bits of ``n``, and the
drain writes it at that pixel row's RAM address. With 256 lanes this is
``n`` itself.

After the last pixel group is captured, each chain is shifted once per clock
for 16 clocks by its own ``dgs_raster_drain``, which counts the tiles due,
the row and the tile place, and writes the rows into its RAMs. The drain
starts from the central slot control, and its shift reaches the rows through
the tree and the lane's shift register, so the row that a shift brings to row
0's output arrives ``TreeLat`` + 1 clocks after the shift command. Each transmittance row goes straight from row
0's banks into a RAM whose word is one row, and each sum row goes through 64
binary32 adders, which join the even and odd chains, into four RAMs side by
side. The write latencies from the shift command are 6 and 8 clocks, ``TreeLat`` and
the lane's shift register, and for the sums the join. The join is the
same single add per channel as before, so the output is bit-identical for 64,
128 and 256 lanes. The five RAMs are ``dgs_ram_1r1w`` wrappers of eight
macros each, with ``OutTiles`` = 8 tile places of 16 rows. Each is read
through its own copy of the read address, so that the drain's write register
and every address copy drive eight macros only. The output buffer loads the
five copies with the next place and row on every read, and an assertion
checks each copy against the read counters. Each RAM also takes a read
enable of its own, made from copies of the ready count and valid flag, so
that the gate that takes the pixel port's ready sits beside its RAM rather
than driving the whole band; assertions check every copy against the
central enable. The output buffer counts a tile place from the controller's
finish without the job start and flush at the port (``capture_o``), so that
the port's flush reaches no counter of the band in its clock. In that clock
it may count a place that no finish takes, which the shell's flush register
clears with the rest of the output buffer two clocks later; outside a flush
the two agree (assertion ``PlaceAtFinish``).

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits
     - Bits
     - Macros
   * - transmittance
     - 128 x 512
     - 65,536
     - 8 of ``fakeregfile_128x64``
   * - joined sums (red, green, blue, depth sum)
     - 4 RAMs of 128 x 512
     - 262,144
     - 32 of ``fakeregfile_128x64``, 8 per RAM

Eight places fill the 128 words of the register files, so no macro bit is
unused. The 40 macros are also the fewest that take a row per clock, because
each register file writes 64 bits per clock and a drain writes a row of 512
or 2,048 bits. With six places (96 words) the same 40 macros left a quarter
of their words empty.

A tile is readable once its last sum row is written. Rows are read in order,
and the RAM's read register holds the row until ``pix_ready_i``, so it serves
as the output register and no row is read twice.

Hand-off
~~~~~~~~

The controller ends a tile only when it can guarantee both drains:

- a tile place is free (``space_o``). The place is taken when the tile ends
  and returned when its last row is read, so a drain never waits for the
  writer.
- the previous tile ended at least ``16 + Groups - 1`` clocks earlier. The
  chains have then drained the previous tile by the time the next capture
  arrives, whatever the tiles' lengths.

Tiles of any length, empty ones included, therefore follow each other at one
tile per 16 clocks at 256 lanes (18 at 128 and 20 at 64 lanes), which is the
rate at which the writer takes the rows of RGBA8 colour. At 256 lanes a tile
end reaches the rows' ``StAcc`` 50 clocks later, its sums are in the RAM 21
clocks after that, and its last row is read 16 clocks later if the writer
never waits. A place is thus held for 87 clocks, and eight places cover that
at one tile per 16 clocks with two tiles to spare for a writer that waits. A
writer that takes fewer rows per clock fills the places and then holds the
tile ends back. On the measured scene the tiles are long enough that the
hand-off does not set the pace: ``make test-top-throughput`` gave an accept
rate of 0.937 and 191,581 job cycles with the tree (commit 51a3875), against
0.90 and a budget of 199,407 cycles.

We keep the second bank as registers in the lanes and hold only the tiles
that wait for the writer in RAM wrappers, for these reasons:

- The capture stays a single register load at a fixed stage, so the lanes
  never stall and their two-clock loops are untouched.
- The chain needs no row multiplexer. Each bank entry takes one 2:1 choice
  between capture and shift.
- Writing RAM banks directly from the lanes needs a port as wide as a whole
  tile (73,728 bits at 256 lanes) or lanes that hold their state for 16
  clocks, which would stall the splat stream at every tile end.
- The even-odd join costs 64 adders at the bottom of the chain. Joining in
  the lanes would take 4 adders per lane.

.. list-table::
   :header-rows: 1

   * - Storage
     - Before
     - Now
   * - flops of the output banks
     - 147,456 in two banks in ``dgs_raster_out``
     - 73,728 in the lanes, 288 per pixel group (1,152 per lane at 64 lanes)
   * - row multiplexer
     - 16 to 1, 4,608 bits
     - none
   * - RAM bits in wrappers
     - none
     - 327,680

Fixed-point formats
-------------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - coefficients, ``Q``, support level
     - 44-bit signed, units of ``2^(K-28)``
   * - ``y``
     - 28-bit unsigned, 22 fraction bits
   * - table ``c0``, ``c1``, ``c2``
     - 26 bits (26 fraction), 22 bits (22 fraction), 16 bits (18 fraction)
   * - ``m``
     - 26 bits, 26 fraction bits, in [0.5, 1)
   * - alpha and everything after
     - binary32

Exponential table
-----------------

``2^-f`` on [0, 1) is split into 32 segments. Each has a quadratic through the
three Chebyshev nodes of the segment, rounded to the formats above, with
``c0`` shifted to centre the truncation error of the two products.
``gen_exp_table.py`` evaluates the table exactly as the lane does and reports
a worst relative error of 1.07e-7 (2^-23.2) against ``2^-f``.

Error budget
------------

The budget is in relative terms on one splat's alpha or factor, against 1 LSB
of RGBA8 (3.9e-3 absolute) and 2 binary16 ulps (at least 9.8e-4 relative).

.. list-table::
   :header-rows: 1

   * - Source
     - Bound
   * - coefficient rounding, 6 terms, weights up to 706, at ``K = 3``
     - ``y`` within 1.1e-5, alpha within 7.3e-6
   * - the same at ``K = 11``, the dilation bound
     - ``y`` within 2.7e-3, alpha within 1.9e-3
   * - ``y`` truncated to 22 fraction bits
     - alpha within 1.7e-7
   * - exponential table
     - 1.07e-7
   * - alpha rounded to binary32
     - 6.0e-8
   * - setup in binary32, about four roundings on terms up to ``q`` at the pivot and the quadratic terms of the pixel's offset from it
     - ``q`` within 2.4e-7 times the largest term
   * - blend in binary32, six roundings per splat
     - 3.6e-7 per splat, 3.6e-5 after 100 splats

``K = 3`` covers every splat with the usual 0.3 pixel dilation, whose conic
eigenvalues stay below 3.4. The sum of these terms is then below 1e-4
relative, which is more than ten times inside both targets. At the dilation
bound the coefficient rounding grows to 1.9e-3, which is half an RGBA8 step
at full alpha and about two binary16 ulps. The specification's accuracy
section says which pixels fall outside its tolerances there. Errors beyond 1 LSB can only
come from a decision that flips near a threshold: the support edge (alpha at
most ``opacity*exp(-k^2/2)``, 0.011 at ``k = 3``), the minimum alpha (one step
of ``alpha_min``) or termination (a change of at most ``t_term`` in
transmittance).

Lane ports
----------

The lane's column is a parameter, so its stage-1 products are constant
multiplies in every compile, and the 16 lanes of a row are 16 elaborations
of one module.

.. list-table::
   :header-rows: 1

   * - Port or parameter
     - Width
     - Function
   * - ``Lanes``, ``Column``
     - 
     - build's lane count, pixel column within the row
   * - ``ctl_i``
     - ``Stages`` x ``ctl_t``
     - the row's control word at every stage
   * - ``coef_i``
     - 3 x 44
     - row polynomial at stage 0
   * - ``k2_i``, ``shift_i``, ``in_range_i``, ``opacity_i``, ``color_i``
     - 
     - splat fields at their stages
   * - ``alpha_cap_i``, ``alpha_min_i``, ``t_term_i``
     - 32 each
     - job fields
   * - ``done_o``
     - 1
     - all pixels of the lane done
   * - ``shift_trans_i``, ``shift_sum_i``
     - 1 each
     - shift the output banks
   * - ``trans_chain_i``, ``sum_chain_i``
     - 32, 256
     - entry 0 of the same column in the row below
   * - ``trans_chain_o``, ``sum_chain_o``
     - 32, 256
     - the lane's bank entry 0

Known limits
------------

- The setup rounds in binary32. The pivot removes the cancellation between
  the constant, linear and quadratic terms along a needle's own row or
  column, but not the one inside the quadratic terms of a needle at an
  angle. There ``p20*i^2``, ``p11*i*j`` and ``p02*j^2`` nearly cancel along
  the needle, and three roundings of ``p11`` and ``p02`` move ``y`` by up to
  ``3 * 2^-24 * p02 * (j - j0)^2``, which is 0.03 for a needle at the
  dilation bound 15 rows from the pivot.
- Termination is seen 47 clocks after the completing splat's slot at 256
  lanes, and the splats taken meanwhile count as evaluated pairs.
- With 128 and 64 lanes the chains start to drain only after every pixel
  group is captured, and a tile ends only at a slot boundary, so short tiles
  take 18 and 20 clocks instead of 16.
- The output buffer's second ``clear_q`` also clears the five read address
  copies, so it gates 48 flops in the RTL. Synthesis shares it with the load
  enables, and its net has 11 loads in ``make synth-raster_shell`` on commit
  92f845b, where the fan-out check passes it. A synthesis that gated each
  flop apart would take it past the limit of 16.
- The port stages and the feeds' product register have been through neither
  ``make synth`` nor layout, so it is not known whether they close the
  array's WC miss. ``make synth-raster_shell`` alone is in the timing notes.
- Each port stage loads its head register when the controller reads it.
  That enable is a gate net of 282 to 300 loads per stream in ``make
  synth-raster_shell``, which the fan-out check leaves to layout, and it
  follows the controller's slot decision in the same clock.
- A tile change loses a clock when the current tile's ``TokEnd`` reaches the
  head register in the clock after the port took it, because the next
  tile's first item is then taken at the port a clock too late.

Synthesis
---------

The unit targets of ``syn/syn.mk`` synthesize at the slow corner with the
2.08 ns clock and time the netlist with ideal clocks. The row is synthesized
alone by ``synth-raster_row`` and ``synth-raster_row64``, and the shell with
the rows as black boxes by ``synth-raster_shell`` and
``synth-raster64_shell``. None of these has been run on the tree yet, so the
table below is of the array before it, when the lane took the whole tile's
polynomial, the shell broadcast one register to every lane, and
``synth-raster_shell`` held the lanes as black boxes.

.. list-table::
   :header-rows: 1

   * - Target, before the tree
     - Cells (registers)
     - Area (um2)
     - Result
   * - ``synth-raster_lane`` (256 lanes, position on ports)
     - 25,758 (2,860)
     - 3,504
     - met by 15 ps in the layout estimate, netlist -17 ps setup from ``col_i`` and +8 ps hold, transmittance loop 457 ps and accumulator loops 453 ps of slack
   * - ``synth-raster_lane64`` (lane 63 of a 64-lane build, position as a parameter)
     - 28,422 (3,727)
     - 3,911
     - met by 39 ps in the layout estimate, transmittance loop 532 ps and accumulator loops 505 ps of slack
   * - ``synth-raster_setup``
     - 33,808 (6,973)
     - 4,857
     - met by 8 ps in the layout estimate, worst register path inside a binary32 adder
   * - ``synth-raster_shell`` (256 lanes as black boxes, with the setup, controller and output buffer)
     - 134,971 (18,210), 40 macros
     - 28,224
     - met by 29 ps in the layout estimate (worst path in the setup's ``u_c01h`` adder), netlist -190 ps setup and -22 ps hold before repair

In the ``synth-raster_lane`` run the position came in on ports with a 600 ps
input delay, so the stage-1 products were general 44 x 8 multiplies and the
worst netlist path ran from ``col_i`` into a product register. The lane now
takes its column as a parameter and multiplies by ``i`` and ``i^2`` only.
The ``synth-raster_lane64`` row is from an older lane with its position as a
parameter, and the ``synth-raster_setup`` row is from the setup before the
pivot was added. The worst path of ``synth-raster_shell`` before repair ran
from the pivot's delay line into the rebase product ``j_c02_q``, because each
pivot bit fans out to the partial products of six multipliers. Hold is not
fixed before layout.

The setup with its four rebase registers and the offset copies was
synthesized alone by ``make synth-raster_setup SYN_STA=0``: 42,310 cells
(9,570 registers), area 6,188.8 um2, met by 53 ps in the layout estimate.
Its worst path now runs from ``rebase1_q`` into the linear terms of
``rebase2_q`` (``c10`` and ``c01``, a three-operand 44-bit subtract). The
netlist was not timed in that run. That run predates the operand and result
copies of the setup's operators, the fourth offset copy and the scale's sign
copies, and no synthesis of the setup with them is recorded.

With the split first stage in ``u_p1``, ``u_p1r``, ``u_hy`` and ``u_gw``,
``make synth-raster_setup SYN_THREADS=2 SYN_STA=0`` gave 44,030 cells (10,121
registers), area 6,466.2 um2, met by 61 ps in the layout estimate. The latest
path runs from a copy register of the ``e*L`` delay line into the low
partial product of ``u_h``, and the next register path from ``u_w``'s result
into ``u_g`` (64 ps). The latest path into a split first stage comes from the
``y0`` delay line into ``u_hy`` (68 ps). The netlist was not timed.

Verification
------------

``make test-raster`` runs ``tb_raster`` three times. The testbench holds three
arrays (256, 128 and 64 lanes) fed the same 73 tiles through their own random
stream timing and ``pix_ready`` backpressure. Tiles are empty, whole-tile
opaque (terminating on the third splat), equal-depth groups, termination in
mid-list, thin and long splats, random ones, two tiles of splats at the
dilation bound and, at the end, a run of 32 tiles that alternate between
empty and one splat. Records are packed from random splats with the float24
and ufloat19 rounding of the specification, and a float64 reference computed
from the packed values gives the expected colour, transmittance and depth sum
of every pixel. After a termination, upstream drops the rest of the tile on
two tiles in three and keeps sending on the third. While a stream's valid is
low, its payload is a valid item whose conic is beyond the splat scale, so
that a setup taking it fails ``ConicBeyondScale``.

The checks are: every row in order, the outputs of the three builds equal bit
for bit, composited RGBA8 and binary16 values against the targets with a
random background, a termination pulse only for tiles that the reference
completes and always when at least 48 clocks' worth of splats remained, and
idle at the end. The same job is then started again, flushed after 100 to 600
clocks, and run a third time after the units report idle. The third run must
repeat the first bit for bit. The third configuration also starts the lanes'
registers from random values. Throughput is the accept count over cycles with
``perf_work_o`` high.

The short run is timed from row 0 of its second tile to row 0 of its last.
With full streams and ``pix_ready`` always high, the testbench's stand-in for
the writer takes a row per clock, so a tile may take at most 16 clocks plus
one slot (``256/Lanes`` clocks), and at 256 lanes no clock inside the run may
pass without a row. The array with two output banks, run on a copy, took 30.5
clocks per tile at 256 lanes in run 2 and fails both checks.

The dilation-bound tiles hold round splats of variance 2^-10 within 0.06
pixel of a pixel centre, thin splats of variance 9 by 2^-10, and two needles
of variance 36 by 2^-10 lying exactly on the tile's last row and last column.
They are scored apart: the testbench reports the pixels that only the
reference blends, those that only the design blends and the RGB channels
beyond 1 LSB. A channel beyond 4 LSB, or more than 0.1% of the bound tiles'
channels beyond 1 LSB, fails the run. The needles check the expansion around
the pivot. With the setup expanded around the tile origin, run on a copy, run
1 gave 3 channels beyond 1 LSB with a worst of 2 LSB, and fails.

The tables give ``make test-raster`` on the array tree. They were entered
with commit c5d7d93, before the flush copies, the gated colour products, the
copies of the setup, scale and controller and the split output RAMs. The
run on the port stages is given after them.

.. list-table::
   :header-rows: 1

   * - Run (seed, stream valid, pix ready)
     - RGBA8 channels, beyond 1 LSB, worst
     - binary16 channels beyond 2 ulps, worst
     - accept / work cycles at 256 lanes
     - short run, clocks per tile at 256, 128, 64 lanes
   * - 1, 80%, 70%
     - 72,704, 0, 0 LSB
     - 0, 1 ulp
     - 729 / 930
     - 23.00, 22.47, 22.90
   * - 2, 100%, 100%
     - 72,704, 0, 0 LSB
     - 0, 1 ulp
     - 753 / 775
     - 16.00, 18.00, 20.00
   * - 3, 50%, 25%, random register start
     - 72,704, 0, 0 LSB
     - 0, 1 ulp
     - 758 / 1,545
     - 64.30, 61.93, 63.10

.. list-table:: Dilation-bound tiles (512 pixels)
   :header-rows: 1

   * - Run
     - blended by the reference only
     - blended by the design only
     - RGB channels beyond 1 LSB, worst
   * - 1
     - 0
     - 0
     - 0, 0 LSB
   * - 2
     - 0
     - 0
     - 0, 1 LSB
   * - 3
     - 0
     - 0
     - 0, 0 LSB

Worst transmittance error against the reference, outside the bound tiles,
was 3.6e-7, and worst relative depth-sum error 3.1e-6. In run 2 no clock of
the short run at 256 lanes passed without a row. Every run passed with no
assertion failure. The three array builds together have 448 lanes, which
makes this the slowest unit test to compile.

``make test-raster`` on commit 89f8c82, with the port stages and the feeds'
product register, passed all three runs with every RGBA8 channel within 1
LSB, no binary16 channel beyond 2 ulps and no dilation-bound channel beyond 1
LSB. At 256 lanes the runs took 729 of 926, 753 of 789 and 770 of 1,485 work
cycles, and the short run took 22.57, 16.00 and 64.93 clocks per tile. Run 2
took 775 work cycles with the port stages before the rule on the next tile's
stream was added, so the 14 clocks between are tile changes that wait for
the next tile's first item.

With the split setup multipliers (23 clocks of setup), the three runs of
``make test-raster`` passed with every RGBA8 channel within 1 LSB, no
binary16 channel beyond 2 ulps and no dilation-bound channel beyond 1 LSB. At
256 lanes they took 729 of 949, 753 of 789 and 779 of 1,497 work cycles, and
the short run took 23.40, 16.00 and 61.73 clocks per tile.

The top-level cover point ``cp_term_after_port_end`` is hit when a tile
terminates while its ``TokEnd`` waits in the port stage of its stream, taken
at the port in an earlier clock and not read by the controller in the
pulse's clock. We ran ``test-top-term-points``, ``test-top-term-next``,
``test-top-term-merge`` and ``test-top-throughput`` at 256 lanes with the
point compiled in, and none of them reached it. ``make
test-top-term-port-end`` runs the termination scene through the three jobs
of the backpressure test (fixed latency, read stalls, write stalls), each
checked against the model. In the job under write stalls the
tile writer falls behind, the output buffer has no free place, and a tile's
``TokEnd`` waits in the head register until the tile's termination arrives.
That run hit the point once. In the 64-lane coverage build, ``make
cov-run-top-term-points`` counted it once as well.
