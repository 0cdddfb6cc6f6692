=================================
Nanning-RDMA Physical Design Flow
=================================

1. Design
=========

The engine is implemented on ASAP7 with one clock (``clk``, 400 MHz,
2,500 ps) and the kit's fakeram and fakeregfile macros. Every array over
4,096 bits is placed behind ``nr_ram_sp`` or ``nr_ram_1r1w``, which map it to
macro tiles when ``NR_ASAP7`` is defined. Both flows read the macros as
liberty black boxes. The behavioural models in ``rtl/common/asap7`` are read
only so that the front end can resolve the module names, and they are used
again in gate-level simulation.

Two make targets run the flow outside CI:

* ``make synth`` synthesizes the shipped build (``NR_CFG_DEFAULT``) with Yosys
  and times each netlist with OpenSTA at the slow corner.
* ``make pnr`` takes the reduced build (``NR_CFG_REDUCED``) through the stock
  OpenROAD flow and checks the routed layout at both corners.

The whole ``nr_top`` is past 40,000 cells even at reduced size, so both
targets work unit by unit. Each of the twelve units is its own top, with the
same configuration struct, the same settings and the same SDC. The port
budgets of that SDC are set so that a path between two units is checked for
hold by the two units' own runs (section 4.1). Setup between units, the
wires between units and the route of the synchronized reset in ``nr_top`` are
not timed. The gate-level checks of section 6 cover their function only.

2. Configurations
=================

The configuration is selected at the top parameter ``Cfg`` without editing
the RTL. Yosys passes it to slang as ``-G Cfg=<struct>``, and the layout flow
does the same through ``VERILOG_TOP_PARAMS``.

=====================  ==========================  =======================================
Build                  Struct                      Used by
=====================  ==========================  =======================================
Shipped                ``NR_CFG_DEFAULT``          ``make synth``, gate-level checks
Reduced                ``NR_CFG_REDUCED``          ``make pnr``
=====================  ==========================  =======================================

The reduced struct keeps every interface width and cuts the entry counts
(64 slots, 16 CQs, 64 keys, 8 KB RX buffer, 16 AXI IDs and so on), so every
unit keeps its logic depth while its arrays shrink.

3. Files
========

The flow is held in the following files.

==========================  ==============================================================
File                        Content
==========================  ==============================================================
``syn/nr_synth.tcl``        Yosys synthesis of each top and the call of the timing script
``syn/nr_sta.tcl``          OpenSTA timing of one netlist (slow corner, data pins only)
``syn/constraint.sdc``      Clock, port delays and exceptions, shared by both flows
``syn/config.mk``           OpenROAD flow settings, top picked by ``NR_UNIT``
``syn/nr_pnr.sh``           Layout of each unit and the routed checks
``syn/nr_signoff.tcl``      Setup and hold at each corner, unrouted nets, router DRC count
``syn/nr_gls.sh``           Gate-level checks of the synthesized ``nr_top``
``syn/nr_gls_reset_tb.sv``  Reset from unknown state in Icarus
==========================  ==============================================================

Every script needs ``FLOW_HOME`` to name the OpenROAD flow directory, whose
ASAP7 platform supplies the libraries, LEF files and cell functions. Yosys
needs ``TMPDIR=/tmp`` and a terminal type other than ``dumb``, because ABC
hangs otherwise, and the scripts set both.

4. Constraints
==============

4.1 Clock and ports
-------------------

Each neighbour of a top is assumed to sit on the same clock tree. The clock
tree of every unit is assumed to reach its flops 200 ps after the ideal
edge, and a flop of the kit is taken to switch at least 50 ps after its
clock. Port delays are times after the ideal edge that include the
neighbour's clock insertion delay (``-network_latency_included``). While the
clock is ideal, ``core_clock`` carries the assumed insertion delay as its
latency, so the budgets read the same before and after clock tree
synthesis. The values are as follows.

=============================  ===========  =====================================================
Constraint                     Value (ps)   Reason
=============================  ===========  =====================================================
Clock period (``core_clock``)  2,500        400 MHz, stated clock of the engine
Clock uncertainty              50           Jitter and margin, both flows
Clock latency (ideal only)     200          Assumed insertion delay of a unit's clock tree
Input delay, maximum           500          20% of the period outside the top
Input delay, minimum           250          Insertion delay plus 50 ps clock-to-output
Output delay, maximum          500          20% of the period outside the top
Output delay, minimum          -250         Minus the minimum input delay
=============================  ===========  =====================================================

The two minimum delays meet at 250 ps after the edge. A unit must hold each
output until then, and the unit that receives it holds its own flops from
then on, so a path between two units is checked for hold in full by the two
units' runs, at whatever insertion delay each tree really has. The maximum
delays do not meet in the same way. A unit may take up to 2,000 ps from the
edge to an output, while the receiving unit assumes its inputs at 500 ps, so
a path between two units is not checked for setup.

Every port except ``clk`` gets both input or both output delays, ``rst_n``
included (section 4.3).

4.2 Port drive and load
-----------------------

A port is taken to lie within 100 um of a repeater of the route between
units. The drive and load of the ports are set as follows.

========================  ===================  =====================  ===================================================
Constraint                Ports                Value                  Reason
========================  ===================  =====================  ===================================================
``set_load``              Outputs, data        18 fF                  100 um of signal wire (0.173 fF/um in the
                          inputs                                      platform RC table) and a 0.51 fF repeater input
``set_driving_cell``      Data inputs          ``BUFx4_ASAP7_75t_R``  The repeater of the route drives the port
Driving cell input slew   Data inputs          60 ps                  Output slew of the same buffer into 18 fF at the
                                                                      slow corner (57 ps), so every stage is alike
``set_input_transition``  ``clk``, ``rst_n``   60 ps                  Top-level buffer trees, taken to switch like one
                                                                      repeater stage
========================  ===================  =====================  ===================================================

OpenSTA takes the slew of a port with a driving cell from that cell, so the
input slew of the data inputs is given on the driving cell. ``clk`` and
``rst_n`` have no driving cell, so their nets are ideal before placement and
are buffered by the layout flow. The ABC constraint file of ``make synth``
keeps its own driving cell (``BUFx2_ASAP7_75t_R``) and load (3.898 fF) for
mapping only.

4.3 Reset and timing exceptions
-------------------------------

On a unit, ``rst_n`` stands for the synchronized reset, which the
synchronizer of ``nr_top`` launches on ``core_clock``. It is timed as an input
with the budgets of section 4.1, and recovery and removal are checked at
every reset pin. ``make synth`` checks them against an ideal reset net, so it
checks the budget against the flops. The layout flow checks them through the
unit's buffered reset tree, and ``syn/nr_signoff.tcl`` counts recovery with
setup and removal with hold. The route from the synchronizer to the twelve
unit ports must deliver the reset between 250 and 500 ps after the edge. It
is not laid out, so no flow checks it.

The design has the following exception and no other.

=======================================  ================================================================
Exception                                Reason
=======================================  ================================================================
``set_false_path -from rst_n``, on       ``rst_n`` is asynchronous and feeds only the reset
``nr_top`` only                          synchronizer, whose output tree is timed from its flops
=======================================  ================================================================

5. Flow settings
================

5.1 Synthesis
-------------

``make synth`` reads the sources with ``read_slang`` from ``rtl/nr_top.f`` and
``rtl/asap7_models.f`` (``-D SYNTHESIS -D NR_ASAP7``), keeps the hierarchy
down to the units, and maps to the RVT cells of the slow corner with the same
cells excluded as in the layout flow (``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*``).
ABC runs with the speed script of the flow and a 2,500 ps target. The slang
unroll limit is raised to 1,000,000 because one loop in ``nr_sched`` passes
the default at full size (section 8).

``NR_SYNTH_TOPS`` names the tops to synthesize (for example
``make synth NR_SYNTH_TOPS=nr_tmr``), and all twelve units are taken when it
is empty. The reports land in ``$(BUILD)/synth``: a netlist, an area report, a timing
summary, the 20 worst setup and hold paths and the failing endpoints of each
top, and a summary of all tops in ``summary.rpt``. The timing summary gives
the worst slack and the failing endpoints of the setup and hold checks, and
the worst recovery and removal slack. Before placement every net is ideal,
so the slack figures are optimistic where fanout is high and the cells have
not been sized. The design-rule report lists those nets.

5.2 Layout
----------

``make pnr`` runs the stock flow once per unit with the settings below. The
script lays out every unit, or only the units named in ``UNITS`` (for
example ``make pnr UNITS=nr_cq``), and writes ``summary.txt`` in the output
folder.

=============================  ====================================================
Setting                        Value
=============================  ====================================================
``SYNTH_HDL_FRONTEND``         ``slang``
``SYNTH_ARGS``                 ``-noabc``
``VERILOG_TOP_PARAMS``         ``Cfg nr_pkg::NR_CFG_REDUCED``
``ADDITIONAL_LEFS/LIBS``       The twelve macros that the RAM wrappers use
``CORNER``, ``CORNERS``        ``WC``, ``WC BC``
``WC_LIB_FILES``               Slow NLDM libraries and the macro libraries
``BC_LIB_FILES``               Fast NLDM libraries and the macro libraries
``MACRO_PLACE_HALO``           2 2
``GDS_ALLOW_EMPTY``            ``fake.*``
``ADDER_MAP_FILE``             empty
``NUM_CORES``                  4
``CORE_UTILIZATION``           40%
``PLACE_DENSITY``              0.60
=============================  ====================================================

The file lists go in through ``SYNTH_SLANG_ARGS``. ``VERILOG_FILES`` names
only ``rtl/nr_pkg.sv``, which is also in the list and is read once, because
this Yosys build finds no top module when every file is passed as an argument.

A unit passes when ``syn/nr_signoff.tcl`` reads the final database with its
extracted parasitics and finds all of the following:

* setup and hold slack of at least zero at ``WC`` and at ``BC``,
* no signal net with two or more pins left without routing,
* a last violation count of zero in the detailed router log.

6. Gate-level checks
====================

``syn/nr_gls.sh`` runs two checks on the synthesized ``nr_top`` of the shipped
build. It synthesizes that netlist first if ``$(BUILD)/synth`` does not hold
it, which takes far longer than the unit runs of ``make synth``. The cell
behaviour comes from the functions in the kit liberty, written out by Yosys,
because the kit Verilog models need delayed timing-check nets that neither
simulator provides. The macros use the project's behavioural models.

* Reset from unknown state. Icarus starts every flop and ``rst_n`` at X and
  drops ``rst_n`` between two clock edges. The outputs are sampled 312 ps
  later, before any edge, and again 16 edges later. At both points every
  handshake, last and response code at the ports must be known, every ready
  (``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
  ``m_axi_bready``, ``m_axi_rready``, ``s_axis_rx_tready``) must be low, and
  every valid must be low. After ``rst_n`` rises, the same outputs must be
  known in each of the 8 cycles that follow.
* One top-level test. Verilator builds the top-level testbench around the
  netlist, and ``send_basic`` (seed 1) must pass with its packet check.

The script must not be run until the top-level tests pass on the RTL.

7. Results
==========

7.1 Synthesis of the shipped build
----------------------------------

The synthesis figures of every unit, with the commit each was measured on,
are given once, in the measured results of the README. This section adds the
detail of the ``nr_tmr`` and ``nr_cq`` runs.

The ``nr_tmr`` figures were measured by ``make synth NR_SYNTH_TOPS=nr_tmr``
from commit ``e528c3b``, whose timer unit loads every RAM address into a
register per bank of 512 entries and walks each bucket in two lanes. Its
cell count includes 132 ``fakeregfile_128x64`` macros (8.36 um by 33.6 um,
275.2 um2 each, 36,326 um2 in all), used as follows.

==================  ===============  ======  =====================================
RAM                 Size             Tiles   Arrangement
==================  ===============  ======  =====================================
Next pointers       4,096 x 13 bits  32      8 banks of 4 rows of 128 words
Previous pointers   4,096 x 12 bits  32      8 banks of 4 rows of 128 words
Entry words         4,096 x 79 bits  64      8 banks of 4 rows, 2 columns
Bucket heads        512 x 24 bits    4       4 rows of 128 words
==================  ===============  ======  =====================================

The standard cells take 9,231 um2, of which 10,616 are flops (4,096 slot
holds, the 2,048 bits of the duration tables, 1,024 head valid bits, 512 lane
turn bits, the bank address and data registers and the pipeline). Before
technology mapping the unit had 62,365 cells.

The worst path runs from the ``tmr_req`` input port through the duration
table lookup and the deadline add to ``in_q`` (+491.5 ps). The worst path
between flops and macros runs from a next-pointer tile through the end of a
walk and the start of the next wheel step to ``u_clock.ref_plus_one_q``
(+799.4 ps). Every address and data pin of the pointer and entry tiles is
driven by a bank register, and the worst macro input is the read address of
the bucket head tiles, which stage 2 drives through the placement logic
(+1,345.7 ps). The bank registers are needed for that figure. The tree of
commit ``481ed30``, whose issue and commit logic drove the tiles directly,
failed by 3,400.8 ps at 1,799 endpoints, all on the unbuffered nets to 64 or
128 tiles. The six pins over the slew limit lie on one net.

The ``nr_tmr`` figures were measured with port constraints older than those
of section 4 (no clock latency, drive or load, a minimum output delay of
-25 ps) and with setup timed alone.

``nr_cq`` was synthesized with ``make synth NR_SYNTH_TOPS=nr_cq`` with the
constraints of section 4. It has 60,730 cells and 14,432 um2, among them 16
``fakeram7_128x64`` and 2 ``fakeregfile_128x64`` macros. Its checks at the
slow corner before placement are as follows.

==========  ================  ==================
Check       Worst slack (ps)  Failing endpoints
==========  ================  ==================
Setup       +650.2            0
Hold        -7.9              14
Recovery    +2,173.1          0
Removal     -35.4             5,484
==========  ================  ==================

The worst setup path runs from a ``stage_cmd`` flop to the
``sq_done_valid[1]`` output, whose last gate drives the 18 fF port load in
156 ps. The failing hold endpoints are read address pins of the two
``fakeregfile_128x64`` tiles, driven straight from the ``cqe_wr_done``
inputs. A tile needs 50 ps of hold and the clock uncertainty adds 50 ps, so
an input that arrives at 250 ps misses by 7.9 ps. The removal check fails at
every reset pin for the same reason: a release at 250 ps against the
capture clock at 200 ps, 50 ps of uncertainty and 35.4 ps of removal time.
Before placement the reset net is ideal and the ports have no buffers, so
both are left to the hold repair and the reset tree of the layout flow,
which has not been run with these constraints.

This section holds only the runs described in it. The other units have
either no figure or one taken on a tree older than this one.

``nr_req`` was synthesized with ``make synth NR_SYNTH_TOPS=nr_req`` from
commit ``31420fe5df3cb82111f04c964132e931996437de`` of ``main`` and has no
figure. Generic synthesis handed 427,574 cells to ABC, among them 49,209
flops without reset, 33,428 with an asynchronous reset, 1,031 with a
synchronous clear, 247,703 two-input multiplexers and the macros below. ABC
had not finished when the run was stopped after 60 minutes of run time
(about 45 of them in ABC, not counting 30 minutes in which the process was
suspended while ``nr_tmr`` was synthesized), on a host with a load average of
24 to 30.

==========================  ======
Macro                       Count
==========================  ======
``fakeregfile_128x64``      136
``fakeram7_128x64``         48
``fakeram7_64x28``          37
``fakeregfile_32x46``       26
==========================  ======

``nr_rdat`` was synthesized the same way from the same commit of ``main`` and
has no figure either. Generic synthesis took 5 minutes and handed 201,131
cells to ABC, among them 90,140 two-input multiplexers, 47,450 flops and 134
macros (86 ``fakeregfile_128x64`` and 48 ``fakeram7_128x64``). ABC had not
finished after 41 minutes when the run was stopped at 48 minutes, because no
more time was left for it.

A run of all twelve units takes several hours on a loaded machine.

7.2 Layout of the reduced build
-------------------------------

The following figures were measured by ``make pnr UNITS=nr_cq`` on the tree
of commit ``fd51af8`` (whose ``nr_cq`` and flow files are those of this
tree), on a host with a load average of about 23 on 8 cores, where each step
of the flow got 20% to 60% of a core.

No unit has finished layout, so no unit has passed. The run of ``nr_cq`` was
stopped in the pin access step of global routing, 96 minutes after it
started, when no time was left for it. Detailed routing, extraction and the
checks of section 5.2 were not reached, so there is no DRC count and no
slack at either corner after routing. The figures up to that point are
progress only.

==========================================  ============================================
Stage of ``nr_cq``                          Figure
==========================================  ============================================
Cells after synthesis                       54,031 (8,048 um2, two
                                            ``fakeregfile_128x64``)
Core area at 40% utilization                20,108 um2
Global placement (timing driven)            Worst slack -500 ps before repair, 19.5 min
Repair after placement                      2,649 buffers in 359 nets, 2,034 port
                                            buffers, 5,596 buffers removed
Clock tree                                  9,810 register sinks, 4 macro sinks
Setup after clock tree synthesis            No violation found
Hold after clock tree synthesis             1,715 endpoints failing, repaired with
                                            6,708 buffers to +0.001 ps (8.3 min)
Global routing                              Stopped in pin access
Detailed routing, extraction, checks        Not reached
==========================================  ============================================

A run on a tree older than this one (43,057 cells) reached detailed routing
and was killed there (signal 9) at a peak of 15 GB, when the machine ran out
of memory. It found no setup or hold violation after global routing, with a
setup slack of +585.0 ps. The flow routes with 4 threads (``NUM_CORES``) to
cut that memory. The other eleven units have not been
laid out.

Two warnings of the kit bear on the fast-corner checks and were not
resolved. The ``BC`` library of the SIMPLE cells is a link to a later release
(``asap7sc7p5t_SIMPLE_RVT_FF_nldm_250407``), whose arcs of the XOR, XNOR and
half-adder cells do not match those of the ``SS`` release, and OpenSTA
reports each such arc as not found (STA-1111). The macro libraries exist for
one corner only and are read for both (STA-1140). Hold at ``BC`` through
those arcs and macros is therefore not known to be computed with fast-corner
data.

7.3 Gate-level checks
---------------------

``syn/nr_gls.sh`` has not been run, because it needs the synthesized
``nr_top``, which has not been made.

8. RTL timing cases
===================

No path of ``nr_cmd`` or ``nr_ctx`` fails 2,500 ps at the slow corner before
placement, and neither does any path of ``nr_tmr``, whose RAM addresses are
registered per bank (section 7.1). The other units are not covered here, so this section is not
complete. The following RTL structures affect the flow and are listed for
the designers.

==========  ==========================================================  ==================================
Unit        Structure                                                   Effect
==========  ==========================================================  ==================================
nr_sched    Phase and tracked flops of every slot, each written         Three flops per slot and six
            through a decoder of the writer's slot index                2,048-way decoders
nr_req      Per-slot ``granted_q``, ``active_q``, ``alloc_busy_q``,     Over 25 minutes to read, and
            ``restarting_q`` and ``msg_count_q`` in flops, each set     2,048 decoders per flag
            and cleared through a compare with every slot index
nr_ctx      The ``hold`` input carries one bit per slot from each       A bus of 2,048 bits per holder
            holder unit                                                 between units in the full build
nr_tmr      Address and data registers per bank of 512 entries in       About 2,800 more flops. The walk
            front of the pointer and entry tiles, two lanes per         keeps one entry per cycle, a
            bucket, one more pipeline stage                             relink waits about two cycles more
==========  ==========================================================  ==================================
