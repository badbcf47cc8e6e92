Layout and gate-level checks
============================

The hub is laid out unit by unit in ASAP7 by the stock OpenROAD flow, and
its synthesized and routed netlists are simulated from unknown values with
the kit's cell models. The figures of the latest runs are in *Measured
results*, and what the runs showed about hold, area and macro placement is
in *Known issues*, section *Layout*.

Layout flow
-----------

``make pnr`` lays out every unit that ``qtm_top`` instantiates, proves each
routed netlist equal to its RTL, and then runs the gate-level test and the
reset check on the synthesized netlist of the whole hub (*Gate-level test and
reset check* below). It passes only when all of them pass. Run ``make synth``
first, because the gate-level checks take its flat netlist
(``build/syn/qtm_top.v``), and synthesize it themselves when it is missing or
older than the RTL.

.. code-block:: text

   make synth
   make pnr

Each layout runs the stock OpenROAD flow scripts for ASAP7 (``FLOW_HOME``,
``/opt/orfs/flow`` by default) from one configuration, ``syn/pnr/config.mk``,
and one set of constraints, ``syn/pnr/constraints.sdc``. The flow's own
synthesis is replaced by the project's, and the router runs every flow
stage from floorplan to the final report. The hub synthesizes to about
400,000 cells, so it is laid out unit by unit, as the requirements allow
for a block past 40,000 cells, and every unit uses the same configuration
and constraints. The units are read from the instances of the top file
(``syn/pnr/pnr_units.py``), so a new unit is taken without a change to the
Makefile. Each unit is laid out with the parameter values of its instance,
and a unit with instances that differ in their values is laid out once for
each set (21 layouts in all). ``python3 syn/pnr/pnr_units.py --list``
prints them.

``PNR_CORES`` is the number of threads of each layout (2 by default), and
``PNR_JOBS`` the number of layouts that run at once. By default
``syn/pnr/pnr_jobs.py`` takes the cores that the run may use divided by
``PNR_CORES``, and at most one layout for every 4 GB of free memory. The gate-level
checks run as one more job beside the layouts. ``PNR_UNITS`` runs a
subset of the layouts, and may also name a module further down, such as
``qtm_read_cmp_desc``, which then keeps its default parameter values. The
final line then names the layouts that were left out. Each layout's output
goes to ``build/pnr-status/UNIT.log``, and that of the gate-level checks to
``build/pnr-status/gate.log``.

.. code-block:: text

   make pnr PNR_CORES=2 PNR_JOBS=3
   make pnr PNR_UNITS="qtm_read_cmp_desc qtm_access_table"

``make pnr`` fails when the layout or equivalence run of any unit fails,
when a layout misses a constraint check, when a slack is negative, a DRC
violation or an unrouted net remains, when
any figure of its table is missing, or when the gate-level test or the reset
check fails. Each layout goes on to the end when another fails, and the
table at the end gives a row for each layout with these columns.

.. list-table::
   :header-rows: 1

   * - Column
     - Source
   * - stage
     - last flow stage whose log was written (``final`` when the final report ran)
   * - WC setup, WC hold, BC setup, BC hold
     - worst slack in ps at each corner, from ``6_corner_slack.rpt``
   * - DRC
     - violations after detailed routing, from the flow's metrics
   * - unrouted
     - nets without a wire, from ``5_route_nets.rpt`` (``open`` is added when the router's check fails)
   * - cells um2, macros um2
     - standard-cell area without fill and macro area, from the final report
   * - equivalence
     - ``equal`` for exit 0 of the equivalence run, otherwise its exit code

Before any layout starts, ``make pnr`` fails when ``PNR_JOBS`` or
``PNR_CORES`` is not a whole number from 1, or when a name in ``PNR_UNITS``
cannot be laid out. Each layout first deletes its unit's folders in
``build/pnr/`` and ``build/eq/``, so that no report of an earlier run can
enter the table. Only one ``make pnr`` can run in a tree at a time, because
the runs share the status files and the unit folders. It holds
``build/pnr-status/lock`` from the first layout to the end of the table, and a
second run fails at once. Every job inherits the lock, so a layout that an
interrupted run left running keeps it until it ends. Note that no layout or
equivalence run has a time limit, so a step that never returns holds
``make pnr`` until you stop it.

The failure paths of ``make pnr`` were tried with the deliberate test bugs
below. Each was applied to a copy of the tree in a temporary folder, never
to the product, and ``make pnr`` was run in that copy with ``PNR_CORES=1``
on some of ``qtm_tx_replay_arb``, ``qtm_selfcheck``, ``qtm_pio_join`` and
``qtm_membership``, with a different bug in each unit of a run. The four in a
copy without a bug passed. Every run with a bug exited 2 with the line
given, and the other units of the run went on to their end.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Line of ``make pnr`` that names the miss
   * - the route check raises an error for ``qtm_tx_replay_arb``
     - ``pnr: qtm_tx_replay_arb: the layout run exited 2``
   * - the layout of ``qtm_selfcheck`` runs at a 150 ps clock
     - ``pnr: qtm_selfcheck: setup missed at corner WC`` (-252.5 ps), and at BC
   * - the layout of ``qtm_selfcheck`` runs at a 600 ps clock
     - ``pnr: FAIL: missed: clock clk period 600 ps`` (setup met, 35.2 ps)
   * - 2,500 ps of setup uncertainty in the final timer of ``qtm_tx_replay_arb``
     - ``pnr: qtm_tx_replay_arb: setup missed at corner WC`` (-1682.6 ps), and at BC
   * - 400 ps of hold uncertainty in the final timer of ``qtm_pio_join``
     - ``pnr: qtm_pio_join: hold missed at corner WC`` (-366.5 ps), and at BC
   * - the equivalence run of ``qtm_membership`` exits 2
     - ``pnr: qtm_membership: the equivalence run exited 2``
   * - the equivalence run of ``qtm_pio_join`` exits 0 without a proof
     - ``pnr: qtm_pio_join: build/eq/qtm_pio_join/report.json is missing``
   * - one NAND2 of the routed netlist of ``qtm_tx_replay_arb`` made an AND2 after the flow
     - ``pnr: qtm_tx_replay_arb: equivalence verdict NOT-EQUIVALENT``
   * - the cell that drives ``halt_o`` in the hub netlist drives a new net
     - ``pnr: gate-level checks: the gate-level test exited 2``, and the same for the reset check
   * - the layout job of ``qtm_membership`` is killed before it writes a status, with the files of a passing earlier run in place
     - ``pnr: qtm_membership: build/pnr-status/qtm_membership.status is missing``, and every figure of its row ``missing`` (the earlier run's figures before the unit folders were cleared)
   * - a second ``make pnr`` in the same tree
     - ``pnr: FAIL: build/pnr-status/lock is held by another make pnr in this tree, or by a layout left running by one``
   * - ``PNR_JOBS`` set to ``0``, ``abc``, ``-1`` or ``1 2``, ``PNR_CORES`` to ``0``
     - ``pnr: FAIL: PNR_JOBS is '0', not a whole number from 1`` and the like
   * - ``PNR_UNITS`` naming ``qtm_nosuch``
     - ``pnr-units: FAIL: qtm_nosuch is no layout of qtm_top`` and the list of layouts

The route check of ``qtm_tx_replay_arb`` made to wait forever held
``make pnr`` for 10 minutes without a line, until it was stopped.

One layout can also be run alone, for example to try a change. ``make
pnr-unit`` lays out the layout that ``PNR_TOP`` names (a name from
``pnr_units.py``, a module further down, or ``qtm_top`` for the whole hub),
``make pnr-eq`` proves its routed netlist equal to the RTL, and ``make
pnr-report`` prints the summary of its last run again.

.. code-block:: text

   make pnr-unit PNR_TOP=qtm_fabric_tx-u_fabric_tx0 PNR_CORES=2
   make pnr-eq PNR_TOP=qtm_fabric_tx-u_fabric_tx0
   make pnr-unit PNR_TOP=qtm_top PNR_TARGET=place PNR_CORES=2

``PNR_TARGET`` is the flow's make target (``finish`` by default). The flow's
logs, reports and results are written to ``build/pnr/UNIT/``, and each run
starts from an empty folder. ``make pnr-unit`` first runs ``make macros``,
and at the end prints the unit's layout summary: the clock period and the
port and end point constraints that the timer holds, the worst setup and
hold slack at both corners, the DRC count after routing, the utilization,
the core and die area and the standard-cell area without fill. A missing
report or section fails it, and so does a constraint miss (described
below), negative setup or hold slack at either corner or a DRC violation,
after the whole summary has been printed. ``make pnr-eq`` writes a
reference from the unit's RTL and proves the routed netlist of the last run
equal to it, with the macros compared at their pins. Only exit 0 of the
equivalence checker passes.

The floorplan makes a square core from the cell and macro area at 40%
utilization, and ``syn/pnr/macro_place.tcl`` places the macros in rows from
its lower left corner, 4 µm apart, and locks them. The macros of the RAM
wrappers under one parent instance stay together in one row, and so do the
macros of a RAM wrapper at the top of the layout, which has no parent. Before the core is made, ``syn/pnr/core_size.tcl`` works out the core
that this utilization gives and packs the rows on it. Where a row would
leave the core, it lowers the utilization in steps of 1% until the rows fit,
and it stops the floorplan when no step down to 20% fits. A unit whose rows
fit at 40%, or that has no macros, keeps exactly the core of 40%. The line
of the floorplan log (``2_1_floorplan.log``) that begins with ``core size:``
gives the utilization asked for, the one used and the reason.
``macro_place.tcl`` still stops on a row that leaves the core, because the
flow removes dead logic after the area has been read, which can only make
the core smaller.

No layout of ``make pnr`` needs a larger core. ``qtm_read_cmp_desc`` laid
out alone with its defaults does: at 40% its two memories of two
6.08 by 16.8 µm macros each fit a 37.6 µm core neither in one row nor in
two. ``make pnr-unit PNR_TOP=qtm_read_cmp_desc PNR_CORES=2`` on commit
``594bcca`` used 35% (a 40.3 by 40.0 µm core), placed each memory's two
macros 4 µm apart in a row of its own, and met every check (setup +384.1
and +727.6 ps, hold +58.9 and +22.7 ps at the slow and fast corners, no DRC
violation, none of 2,697 signal nets unrouted), and ``make pnr-eq`` proved
its routed netlist equal to the RTL. These deliberate test bugs, each
applied to a copy of the tree and never to the product, showed that the
sizing fails loudly.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug in the copy
     - Result of the floorplan of ``qtm_read_cmp_desc``
   * - a macro halo of 30 µm instead of 2 µm, so that no utilization step fits
     - the floorplan stopped before the core was made, naming the memory
       that reaches past the top of the core at 40% and at 20%
   * - the predicted core 20% larger on each side than the one the floorplan makes
     - the sizing kept 40%, and macro placement stopped at the first macro
       outside the 37.6 µm core

Right after detailed routing, ``syn/pnr/route_check.tcl`` counts the signal
nets of two or more pins that carry no wire, and asks the router whether
every pin is joined, which also finds an open inside a wire. It writes both
to ``reports/.../5_route_nets.rpt``, and the layout fails when a net is
unrouted, when the router says the design is not routed, or when the report
or one of its lines is missing.

The final report writes the constraints as the routed design's timer holds
them to ``reports/.../6_constraints.rpt`` (``syn/pnr/constraint_report.tcl``),
one figure a line as in the table below. The port delays are read from a
dump of the timer's constraints, written beside the report as
``6_constraints.sdc``. Both edges of each port are checked at both delay
types, so a port with only a rising minimum delay is listed as lacking a
minimum delay, and the clock ports are left out of the inputs. A path query
from each port cannot take the place of this, because a port that drives no
timed path (an unused configuration bit, for example) has no path at either
delay type even with both delays set. An end point lacks a setup or a hold
check when its worst slack of that type is unbounded. The timer also lists
every cell or macro output that drives nothing as such an end point (the
unused sum output of a full adder, or an unused read data bit of a
register-file macro), although no path ends there, so these are listed
apart and counted, and do not fail the layout. The timer's own check
for missing port delays and unconstrained end points, which leaves constant
ports out, is run as well and gives the last line.

.. list-table::
   :header-rows: 1

   * - Line
     - Content
   * - ``clock NAME period_ps P sources PORTS``
     - period of each clock in ps, and the ports it is defined on
   * - ``clocks N``
     - number of clocks
   * - ``input_ports N``, ``output_ports N``
     - ports checked, the inputs without the clock ports
   * - ``input_without_max N`` and the same for ``min`` and for outputs
     - ports that lack that delay on at least one edge
   * - ``input_lacks_max PORT`` and the same for ``min`` and for outputs
     - one line for each such port
   * - ``endpoints N``
     - timing end points
   * - ``endpoints_unloaded N``, ``endpoint_unloaded PIN``
     - end points with an unbounded slack that are cell or macro outputs driving nothing, left out of the two counts below
   * - ``endpoints_without_setup N``, ``endpoints_without_hold N``
     - end points whose setup or hold slack is unbounded
   * - ``endpoint_lacks_setup PIN``, ``endpoint_lacks_hold PIN``
     - one line for each such end point
   * - ``timer_check_setup pass`` (or ``fail``)
     - the timer's own check for missing port delays and unconstrained end points


The layout summary prints the period it read for each clock, and gives it
with the setup and hold verdicts. It fails when the period of a clock differs
from that of ``clk_i`` in the table of settings below, when a port lacks a
maximum or a minimum delay, when an end point has no setup or no hold check,
or when the timer's own check fails, and it names the first ten ports or end
points of each miss. A missing report, or a line that is missing or does not
agree with its count, fails it at once.

The worst slack at each corner is read from the timer's slack table for each
corner and delay type, which the final report prints with three decimals.
Every line of a table must hold a path group and a number, so a slack printed
as ``INF`` or a table without a path fails the summary instead of being passed
by, and a slack printed as ``-0.000`` counts as negative. The timer prints no
row for a path group that has no path at a delay type. The end point check
above is what finds the end points that no group times.

The constraint checks were tried with three deliberate test bugs. Each was
applied to a copy of the tree in a temporary folder, never to the product,
and the unit's layout was run in that copy to the final report. Every slack,
DRC and routing verdict of the three runs was met, and the summary as it was
before these checks passed all three on the same reports.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug in ``syn/pnr/constraints.sdc``
     - Unit
     - Last line of the summary
   * - minimum input delay left off the first data input (``[lrange $data_inputs 1 end]``)
     - ``qtm_selfcheck``
     - ``pnr: FAIL: missed: min input delay on 1 port (fatal_i[0]), the timer's check of port delays and end points``
   * - maximum output delay left off the first output (``[lrange [all_outputs] 1 end]``)
     - ``qtm_tx_replay_arb``
     - ``pnr: FAIL: missed: max output delay on 1 port (cmp.req_addr[0]), setup check at 1 end point (cmp.req_addr[0]), the timer's check of port delays and end points``
   * - ``clock_period`` set to 2400
     - ``qtm_selfcheck``
     - ``pnr: FAIL: missed: clock clk period 2400 ps``

The configuration and the constraints hold these settings.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - clock ``clk_i``
     - 2,222 ps, 60 ps uncertainty for setup and 20 ps for hold
   * - data inputs
     - max delay 555.5 ps, min delay 40 ps
   * - data outputs
     - max delay 555.5 ps, min delay -15 ps
   * - ``rst_ni``
     - max delay 888.8 ps, min delay 40 ps
   * - corners
     - WC (SS, 0.63 V, 100 °C) for setup and BC (FF, 0.77 V, 25 °C) for hold
   * - macros
     - every macro of ``syn/macros.txt``, 2 µm halo
   * - floorplan
     - 40% core utilization, lowered in steps of 1% down to 20% where the macro rows need a larger core, aspect ratio 1, 2 µm core margin, placement density 0.60
   * - hold repair
     - 10 ps margin, and a second pass after the clock tree that may add buffers up to 60% of the instance count (``syn/pnr/hold_repair.tcl``)


Hold is launched and captured on the same clock edge, so the jitter that the
60 ps setup uncertainty covers does not apply to it. The 20 ps that remain
cover skew between the launch and capture branches, which the two corners
do not model. The minimum delays stand for a register of the neighbouring
unit at each port. An input changes no earlier than the clock-to-Q of the
smallest flip-flop at the fast corner (about 34 ps at a light load) plus 5 ps
of wire. An output must stay stable for the hold time of the capturing
flip-flop, up to 15 ps at the fast corner for clock and data transitions up
to 40 ps, with no credit for the wire. A hold time enters the constraints
as a negative minimum output delay, so the value is -15 ps. The flow's own hold repair stops at buffers for 20%
of the instance count, which left the paths from input ports to the end of a
unit's clock tree short of hold, so the second pass raises that limit.

The reset is a synchronous input of every control register and gates ready and
valid outputs combinationally, so it is timed as a data input at every stage
of the flow. It leaves the integrator's synchronizer and reaches each unit
through buffer trees outside the hub and at its top, which no unit layout
contains, so its maximum delay is 40% of the period instead of 25%. Its
minimum delay is that of a data input, because the synchronizer is a register
as well and the top tree is given no credit. Full-size synthesis
(``syn/constraints.sdc``) contains the hub's own reset tree, so there the
reset has the window of the other data inputs, and you must deliver
``rst_ni`` to the hub's port within 25% of the period, as any other input.

``make macros`` reads the LEF and Liberty views of every macro that the RAM
tiles can instantiate and compares them with the behavioral models in
``rtl/common/macros/``: port names, directions and widths, and a read that
is registered on the clock of the Liberty arc. It also elaborates each tile
setting in Verilator, which fails on a port of the wrong width. It found no
mismatch in the seven macros. ``fakeregfile_64x64`` is not in
``syn/macros.txt``, because no memory of the hub uses it, so synthesis and
layout would lack its views if one did.

Gate-level test and reset check
-------------------------------

``make gate`` runs ``top_pio_out`` on the flat netlist of the whole hub that
``make synth`` writes (``build/syn/qtm_top.v``), with the kit's standard-cell
Verilog models from ``FLOW_HOME`` and the behavioral macro models of
``rtl/common/macros/``. The netlist is synthesized first when the RTL is newer.
The testbench, ``dv/gate/tb_gate.sv``, drives the hub through the same
environment as ``tb_top`` but reaches no signal inside the hub, and the
simulator runs it in four states with every register starting unknown and
the cells' timing checks off. Throughout the run, it requires every
handshake, halt and interrupt output to be known from the second reset cycle
on, and every payload field to be known while its valid is asserted (the
data bytes of a memory write or transmit beat only where their strobe or
keep bit is set). ``GATE_TEST`` chooses another test of the gate testbench and
``GATE_NETLIST`` another netlist of ``qtm_top``.

``make gate-reset`` holds reset for 10 cycles from unknown values, leaves the
inputs idle for 200 cycles, configures the hub through the register block,
and fails on any unknown control output in that time. It also lists every
register bit that synthesis built with a synchronous reset (its name carries
``$_SDFF``) and fails when one of them is unknown 200 cycles after reset or
after configuration. Some such registers hold payload next to a valid or
enable bit and are loaded on every cycle, so their payload bits can stay
unknown. These fields are listed with their reasons in
``dv/gate/reset_payload.tsv`` and left out of the check, which compares every
other bit. Registers without a reset (the data of queues, tables and
pipelines) are not checked.

``make gate-unit`` runs one test of ``dv/tests.list`` on the routed netlist of
the last layout of a unit (``6_final.v``), from unknown values, with the
same cell and macro models. The unit's RTL file and every assertion file
list of the test are left out, because the assertions bind to signals inside
the unit that the netlist no longer has. The routed module is renamed and
wrapped in the RTL module's own header, which joins a flattened interface
port such as ``prog.commit`` to its interface member, so the testbench runs
unchanged. A test that reaches inside the unit cannot run this way, and a
unit with parameters is refused, because its netlist has the default values.
The target fails when the netlist, the test or the test's ``TEST PASSED`` line
is missing.

.. code-block:: text

   make pnr-unit PNR_TOP=qtm_access_table PNR_CORES=2
   make gate-unit PNR_TOP=qtm_access_table GATE_UNIT_TEST=access_table
