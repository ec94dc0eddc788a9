==========================================
Maybole-ATCM implementation
==========================================

.. ===========================================================================
.. implementation.rst : synthesis, timing and layout on ASAP7
.. ===========================================================================

1 Flow
======

The block is implemented with the stock OpenROAD flow scripts on the ASAP7
PDK, with one 333 MHz clock (3,000 ps) and the slow (WC) and fast (BC)
corners. Synthesis reads the default build (``rtl/mbt_default.f``) through
the slang front end with ``MBT_ASAP7_MACROS`` defined, so that the RAM
wrapper ``mbt_ram_sp`` places every array over 4,096 bits in
``fakeram7_2048x39`` macros. Smaller RAMs and every constant ROM are mapped to
cells.

One configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``) serve the full design and every unit. The make
variable ``MBT_TOP`` selects the top module, and ``syn/filelist.py`` takes
from the file list only the sources that this top instantiates. Every result
of the flow is written under ``build/syn/``.

The following table lists the files in ``syn/``.

=======================  ======================================================
File                     Content
=======================  ======================================================
``syn.mk``               targets, included from the root Makefile
``config.mk``            flow settings for the full design and every unit
``constraints.sdc``      clock, port delays and the reset exception
``filelist.py``          sources needed by one top module
``sta.tcl``              slow-corner timing of the synthesized netlist
``check_timing.sh``      verdict on the pre-placement timing reports
``check_memories.py``    refuses a RAM array over 4,096 bits in cells
``hier_cells.py``        cells per submodule from a hierarchical run
``signoff.tcl``          timing of a routed unit at both corners
``check_layout.sh``      verdict on a routed unit
``gl/mbt_top_gl_tb.v``   gate-level reset check of the synthesized netlist
``gl/mbt_red_gl_tb.v``   gate-level reset check of the routed ``mbt_red``
``gl/fakeram7_2048x39``  simulation model of the RAM macro (``.v``)
``elab_check.py``        structural check used by ``make elab``
=======================  ======================================================

2 Targets
=========

The root Makefile includes ``syn/syn.mk``. The flow is found through the
environment variable ``FLOW_HOME``, and every target fails when it is not
set. Each target prints one PASS or FAIL line per top and exits non-zero
when the check fails or cannot be completed (a failed flow step, a missing
report or a report line that cannot be parsed).

The following table lists the targets.

============================  =================================================
Target                        Function
============================  =================================================
``make synth``                synthesizes ``mbt_top`` and times it at WC
``make synth-unit UNIT=<u>``  the same for one unit module alone
``make pnr``                  lays out every unit and checks the result
``make pnr-<u>``              lays out one unit
``make gl-reset``             simulates the netlist of ``make synth`` from X
``make gl-red``               the same for the routed netlist of ``mbt_red``
``make gl-top``               one top-level case on the netlist of ``make synth``
============================  =================================================

``make synth`` and ``make synth-unit`` run the flow up to the synthesized
database, then ``sta.tcl`` with the WC libraries only. They print the cell
count, the macro count, the worst setup slack (WNS), the total negative
slack and the number of failing endpoints, and they fail on a negative
slack. The 20 worst paths are in ``build/syn/<top>/sta/paths.rpt`` and the
200 worst endpoints in ``endpoints.rpt``.

``make synth-unit`` then synthesizes the unit a second time with
``SYNTH_HIERARCHICAL=1``, which keeps every module as its own level, and
prints the cells of every instance with its subtree (``hier_cells.py``,
also written to ``build/syn/<u>/hier_cells.txt``). The flat run has no
hierarchy left to count. The hierarchical total is a few percent higher
than the flat one, because no logic is optimized across module boundaries.

``make pnr`` runs outside CI. It first runs ``make gl-reset`` and then, for
each unit in ``PNR_UNITS`` (all eleven by default), the stock flow from
synthesis to the final report, followed by ``signoff.tcl`` on the final
database with the extracted parasitics. It ends with ``make gl-red`` when
``mbt_red`` is among the units. A unit passes when every net is
routed, the detailed router reports no violation, and the setup and hold
slack are not negative at WC or at BC. The flow uses ``SYN_CORES`` threads
(2 by default).

``make gl-top`` runs one case of the top-level testbench (``GL_TOP_CASE``,
by default ``short``) on the netlist of ``make synth``. It runs outside CI.

3 Constraints
=============

The clock ``core_clock`` has a period of 3,000 ps and an uncertainty of
60 ps. Every input and output port carries a maximum and a separate minimum
delay, as listed below.

==================  ===========  ===========
Ports               Maximum      Minimum
==================  ===========  ===========
inputs              900 ps       150 ps
outputs             900 ps       150 ps
==================  ===========  ===========

The full design is laid out unit by unit (section 5). A unit reuses the same
file, with ``clk`` and ``rst_n`` in place of ``mbt_clk`` and ``mbt_rst_n``.
The delays then stand for the neighbouring units, 30 % of the period on
each side of the boundary.

3.1 Clock insertion delay at the boundary
-----------------------------------------

The flops that drive an input port and load an output port belong to a
neighbouring unit, or to the logic around ``mbt_top``. On the chip they hang
on the same balanced clock tree, so they are clocked about as late as the
unit's own flops. A port delay given against the ideal clock edge ignores
this. Once the unit's own tree is built, a minimum input delay of 150 ps
then fails hold by up to the full insertion delay (in ``mbt_ing`` the
registers are clocked 190 ps and the RAM macros 350 ps after the ideal
edge). Hold buffers would then pad every input for a launch that cannot
happen on the chip.

The port delays are therefore given against ``core_clock`` with a
reference pin (``-reference_pin``), the clock pin of one register of the
design. After clock tree synthesis a port path is launched or captured at
the propagated clock arrival of that pin, at each corner, as if the flop on
the other side sat on a tree of the same depth. Any register serves as the
reference because the tree balances them. The constraint file takes the
first register clock pin in name order and fails when there is none. The
60 ps clock uncertainty applies to port paths as to every other path and
covers the skew between two trees. Before clock tree synthesis the clock is
ideal and the reference pin adds no delay.

A virtual clock with a fixed source latency was tried first and dropped,
because one latency cannot follow the corner. With a source latency of
190 ps to 350 ps, ``mbt_red`` (whose tree is 70 ps deep at BC) received
11 hold buffers on each output bit and still ended at -6.0 ps of hold slack
at BC (``make pnr-mbt_red`` with that constraint file). The same routed
layout, timed again by hand in OpenSTA with the reference pin, met hold at
BC with 4.2 ps. A virtual clock's network
latency would not do either, because it is dropped once the flow
propagates the clocks.

The same constraints serve ``mbt_top``, whose ports face the logic around
the block on the same chip-level tree.

3.2 Timing exceptions
---------------------

The timing exceptions and their reasons are as follows.

* ``mbt_rst_n`` is a false path at the top. It only feeds the reset
  synchronizer, whose release is asynchronous by design. A unit's
  ``rst_n`` stands for the synchronizer output and is timed like every
  other port, so recovery and removal are checked in the unit layouts.
* Before placement, recovery and removal checks and every path that starts
  at the synchronized reset are left out, because the reset net is not
  buffered yet (it has more than 13,000 loads at the top). These paths are
  timed in the layouts after clock tree synthesis.
* ``SYNTH_MEMORY_MAX_BITS`` is raised to 12,288. The reciprocal seed table
  of the fit (``mbt_fit_recip_rom``, 256 × 17 bits) is inferred as a
  read-only memory of 4,352 bits, above the default limit, and is mapped to
  cells. The sine and logarithm tables are emitted in banks under the
  limit. ``check_memories.py`` still fails the run on any array over 4,096
  bits that has a write port.

4 Synthesis and timing before placement
=======================================

The figures below were measured by ``make synth`` (``mbt_top``) and by
``make synth-unit`` (each unit) on the default build, at WC with data pins
only. Cells include the macros, and WNS is the worst setup slack. Every
path met its setup time, so no failing path is listed.

The following table lists the results.

=========  ========================  =======  ======  ========  =======
Top        Target                    Cells    Macros  WNS (ps)  Levels
=========  ========================  =======  ======  ========  =======
mbt_top    make synth                278,009  17      318.4     32
mbt_ing    make synth-unit           5,928    4       1,176.3   15
mbt_log    make synth-unit           11,768   0       832.9     26
mbt_red    make synth-unit           4,651    0       1,722.0   7
mbt_ang    make synth-unit           12,740   0       816.3     22
mbt_zrf    make synth-unit           19,844   2       786.3     28
mbt_fit    make synth-unit           50,532   2       865.7     31
mbt_mod    make synth-unit           24,206   0       1,392.5   32
mbt_lim    make synth-unit           34,871   4       473.6     34
mbt_chk    make synth-unit           42,176   4       584.1     30
mbt_glk    make synth-unit           16,588   1       1,226.4   18
mbt_reg    make synth-unit           31,226   0       545.3     32
=========  ========================  =======  ======  ========  =======

Levels counts the cells on the worst path. The worst path of ``mbt_top``
runs from the APB address (``mbt_paddr[2]``) through the register decode
to the event drop counter in ``mbt_reg_evt``. In a unit run the inputs
arrive 900 ps into the cycle, so paths from configuration inputs, which
are flops in ``mbt_reg`` at the top, are timed with more pessimism than in
``mbt_top``. The worst unit paths are listed below.

=========  ===================================  ==============================================
Unit       Start                                End
=========  ===================================  ==============================================
mbt_ing    ``mbt_das_tdata[0]``                 CRC register in ``mbt_ing_frame``
mbt_log    ``mbt_reg_cfg_bhc_c3``               Horner accumulator in ``mbt_log_bhc``
mbt_red    ``mbt_reg_cfg_lead_last``            leading row-group select
mbt_ang    ``mbt_reg_cfg_lookahead``            target view number
mbt_zrf    ``mbt_reg_cfg_lookahead``            couch step product in ``mbt_zrf_core``
mbt_fit    ``mbt_reg_cfg_load``                 correction enable in ``mbt_fit_sums``
mbt_mod    organ window weight                  product stage ``mbt_mod_q2_s14``
mbt_lim    ``mbt_reg_cfg_nviews``               window sum in ``mbt_lim_hist``
mbt_chk    ``mbt_reg_cfg_heat_kcool``           cooling partial product in ``mbt_chk_decay``
mbt_glk    ``mbt_cmd_tready``                   readback history macro
mbt_reg    ``mbt_paddr[3]``                     event drop counter
=========  ===================================  ==============================================

5 Layout
========

The full design has 278,009 cells, well past 40,000, so it is laid out unit
by unit with ``syn/config.mk`` and ``syn/constraints.sdc``, the same files
as synthesis. The floorplan is sized from a core utilization of 40 % with an
aspect ratio of 1, and the macros keep a halo of 2 µm. Hold is repaired
10 ps past zero, because the extracted parasitics of the routed layout take
a few picoseconds of hold slack at BC. A larger margin runs into the
repair's limit of hold buffers (20 % of the cells) in ``mbt_red``, whose
boxcar window is one long shift register.

The following table lists the layouts that were run, each with
``make pnr-<u>`` and one flow thread. Slack is in picoseconds. Cells
include the buffers inserted by the flow and exclude filler and tap cells.

=========  =======  ======  =====  ========  ========  =======  =======  ======
Unit       Cells    Routed  DRC    Setup WC  Setup BC  Hold WC  Hold BC  Result
=========  =======  ======  =====  ========  ========  =======  =======  ======
mbt_red    5,526    yes     0      1,624.8   1,887.4   26.5     5.4      PASS
mbt_log    12,783   yes     0      771.2     1,468.0   40.5     5.0      PASS
mbt_ing    none     no      none   none      none      none     -243.6   FAIL
=========  =======  ======  =====  ========  ========  =======  =======  ======

``mbt_ing`` does not complete. Its port delays are given against the ideal
clock edge, but its propagated clock reaches the registers after about
190 ps and the four gain-table macros after about 350 ps. The minimum
input delay of 150 ps is then too short for hold at the first flops and at
the macro data pins (-243.6 ps at BC before repair), and the repair stops at
its buffer limit with -38.1 ps left. Before repair, hold paths that start at
registers are at worst -44.1 ps, and those that start at ports at
-246.1 ps. A neighbouring unit's flops would see the same insertion delay,
so this is a property of the unit constraints and not of the RTL. The port minimum delays of the macro units need a clock
latency term before their layouts can pass.

6 Gate-level reset check
========================

``make gl-reset`` simulates the netlist of ``make synth`` in Icarus Verilog
with the PDK's cell models and a model of the RAM macro in
``syn/gl/fakeram7_2048x39.v``. Every register and memory starts from X. The
reset is held for 16 cycles with every input idle and ``mbt_cmd_tready``
high, and then released for 400 cycles.

The check fails when any control output is unknown in any cycle, or when,
during reset, a ready or valid output is high or ``mbt_safe_state`` is low.
The control outputs are ``mbt_das_tready``, ``mbt_rb_tready``,
``mbt_pready``, ``mbt_pslverr``, ``mbt_cmd_tvalid``, ``mbt_cmd_tlast``,
``mbt_irq`` and ``mbt_safe_state``. With the reset left out, the same
testbench reports the outputs as unknown, so the check can fail.

``make gl-red`` does the same for the routed netlist of ``mbt_red``, with
its hold buffers and clock tree. After reset it sends one view of 16
samples and fails unless ``mbt_red_valid`` is known in every cycle and
pulses exactly once.

The following table lists the results.

===============  ========================================================
Target           Result
===============  ========================================================
make gl-reset    PASS, after reset the outputs read ready on both stream
                 inputs, no frame, no interrupt and safe state held
make gl-red      PASS, one metric out, valid known in every cycle
===============  ========================================================

7 Not run
=========

The following checks were not run, and no result is claimed for them.

* Layouts of ``mbt_ang``, ``mbt_zrf``, ``mbt_fit``, ``mbt_mod``,
  ``mbt_lim``, ``mbt_chk``, ``mbt_glk`` and ``mbt_reg``, and therefore
  ``make pnr`` as a whole. ``mbt_fit`` (50,532 cells) and
  ``mbt_chk`` (42,176 cells) are themselves past 40,000 cells and would
  be laid out at reduced sizes.
* A top-level test on the synthesized netlist. Only the reset check of
  section 6 was simulated at gate level.
* Timing of the full design after placement. Section 4 gives the
  pre-placement figures only, without wire load.

8 Area
======

The limiter, checker and modulation units carried arithmetic that was
duplicated or idle for most of the record interval. A view-path unit
accepts a record at most every 16 cycles, and views are at least 21 cycles
apart, so an operator that a record needs in a few fixed cycles can serve
several steps. Such operators were shared inside each unit. Limiter and
checker share no module with each other, because the checker must stay a
diverse recomputation, and the loop from one final setpoint to the next
keeps its length of ``MBT_LIM_LOOP`` (11) cycles, within the 14 allowed.

8.1 Results
-----------

The following table lists the cell counts and the worst setup slack (WNS) of
``make synth-unit`` at the slow corner before and after the sharing. Before
is the design without the changes of this section, in which the checker
also used the limiter's heat bound module.

=========  ===================  ============  ===========  ==========  ==========
Unit       Target               Cells before  Cells after  WNS before  WNS after
=========  ===================  ============  ===========  ==========  ==========
mbt_chk    ``make synth-unit``  42,176        30,495       584.1 ps    575.2 ps
mbt_lim    ``make synth-unit``  34,871        29,298       473.6 ps    547.7 ps
mbt_mod    ``make synth-unit``  24,206        19,275       1,392.5 ps  1,231.6 ps
=========  ===================  ============  ===========  ==========  ==========

8.2 Shared
----------

The following table lists what is shared. The module sizes come from the
flow's synthesis step run with ``SYNTH_HIERARCHICAL=1``, which keeps every
module, so they add up to slightly more than the flat counts above.

=========  ==========================================================  ==================
Unit       Change                                                      Cells
=========  ==========================================================  ==================
mbt_chk    δ(H) and δ(δ(H)) formed in turn by one ``mbt_chk_decay``    two of 6,923 to
           pipeline and held, instead of two pipelines running every   one
           cycle
mbt_chk    a(m) of the command and kV·m of the power test taken from   top level 11,332
           the pipeline that forms the heat of the final setpoint,     to 7,291
           which is idle when a command enters, so the kV·k_heat
           register and the command's own heat products are gone
mbt_lim    δ(H) and δ(δ(H)) formed in turn by one ``mbt_lim_decay``    two of 6,771 to
           pipeline                                                    one
mbt_mod    Q1, both products of step 4, M·w and both products of Q3    top level 16,058
           on two 16 × 18 multipliers instead of six, and Q1 held in   to 11,560
           one register instead of a twelve-stage delay line
=========  ==========================================================  ==================

The decay pipelines restart when H or k_cool changes. H changes at most
once in a record interval (one final setpoint, or one cooling step while
disabled), so δ(H) is ready four cycles and δ(δ(H)) seven cycles after the
change, before the checker's heat test of the next record and before the
next heat snapshot. The bound assertions in ``dv/checkers/`` check that each
held value equals the decay of its input whenever the sequence is idle, and
that no two uses of a shared operator fall in one cycle.

The checker's own heat bound (``mbt_chk_bound``, 10,499 cells) replaced the
shared ``mbt_lim_bound`` instance (10,792 cells in the checker), so the
diversity of section 10.9.3 of the specification costs no area.

8.3 Left as they are
--------------------

The following operators were looked at and left, with the reason.

* The limiter's heat bound (``mbt_lim_bound``, 10,750 cells). It is needed
  in stage s1 of every record, and at the shortest record spacing the
  limiter's decay pipeline is still busy with the previous final setpoint
  then, so the two cannot share multipliers.
* The checker's heat bound. It starts in c1, after the decay sequence of the
  previous final setpoint has ended, so its six limb products could also
  form the decay's partial products. This was not attempted, and the saving
  was not measured.
* The limiter's heat of the final setpoint, (K·f) >> s. The limiter forms no
  other product of that shape.
* The exp2 product of modulation (17 × 18, stage s10). It could join the two
  shared multipliers, but it sits inside ``mbt_mod_exp2``, whose ports its
  own unit test (``mod_exp2``) drives.
* The organ window's divider (seven pipelined stages of two quotient bits)
  and its drop product. The window runs free from the target angle without a
  record valid, so an iterative divider or a shared product needs a start
  signal and a new window stage plan. The saving was not measured.
* The record FIFO of modulation (two records). Its latency of 17 cycles
  exceeds the record spacing of 16, so two records can be in flight.
