Layout
======

Turangi-LLR is laid out on ASAP7 by the stock OpenROAD flow in two ways. Each
of the seven units of ``tlr_top`` is placed and routed on its own from the same
flow configuration (``syn/unit.mk``) and the same constraints
(``syn/unit.sdc``), selected by the unit's module name. The whole ``tlr_top``
is also laid out flat from its own configuration (``syn/config.mk``) and
constraints (``syn/constraint.sdc``), which is the only run that times the
paths between units with their wires. The synthesized ``tlr_top`` is 64,551
cells (``make synth``), past the 40,000 cells that the flow is expected to
take whole, so its run is far longer than any unit's and should be started on
its own. Its detailed routing needs more memory than 20 GB (see Top-level
layout).
``tlr_rbuf`` and ``tlr_top`` contain the four SRAM macros of ``tlr_sram_sp``
(two ``fakeram7_256x256`` and two ``fakeram7_256x32``). The other units contain
standard cells only.

Running the layout
------------------

You run the layouts with ``make pnr``. It needs ``FLOW_HOME`` to point to the
``flow`` folder of OpenROAD-flow-scripts and runs outside CI. Each design goes
through the whole flow to a routed, filled layout, and is then timed again at
both corners from its extracted parasitics. At the end a table of all designs
is printed in the form of the one below, followed for ``tlr_top`` by its worst
path between two units at each corner.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``UNITS``
     - ``tlr_top`` and all seven units
     - Designs to lay out, by module name (``make pnr UNITS=tlr_top`` or
       ``make pnr UNITS="tlr_csr tlr_init"``)
   * - ``PNR_JOBS``
     - 2
     - Designs laid out at the same time
   * - ``NUM_CORES``
     - 4
     - Threads given to each design's flow
   * - ``BUILD_DIR``
     - ``build``
     - Results go to ``pnr/<design>`` below it, with the flow log in
       ``pnr/<design>.log``

A run that is repeated picks up where the flow stopped. Remove the design's
folder to start it again from synthesis.

``make pnr`` fails when a design's flow stops, when a report that the table
needs is missing or has a line that the script does not recognize, or when a
design misses one of its layout targets:

* every net routed,
* no violation left by the detailed router,
* no negative setup or hold slack at the slow (WC) or the fast (BC) corner.

The flow's own final report gives the worst slack over both corners together.
The per-corner figures come from ``syn/sta_corners.tcl``, which reads the
final database, the flow's extracted parasitics and the Liberty files of both
corners, and reports setup and hold on each corner alone. It applies the
committed constraints again (``syn/unit.sdc`` with the current
``syn/unit_budget.tcl``, or ``syn/constraint.sdc`` for the top) in place of the
flow's own copy, so a layout made on an earlier budget table is judged by the
current one. The flow does not start again when only the table changes. It also counts the
signal nets that have pins to join but no wire. Its summary is
``reports/asap7/<design>/base/7_corners.txt`` and the five worst paths of each
corner and check are in ``7_paths_<corner>_<max|min>.rpt`` beside it.

For ``tlr_top`` the same script also finds the worst setup and hold path whose
startpoint and endpoint lie in different units, at each corner. The flat
netlist keeps the unit instance name at the front of every cell name
(``u_rbuf.ack_ptr[1]$_SDFF_PP0_``), and the registers and SRAM macros are
grouped by that prefix. A path that leaves a unit and comes back to it is not
counted. The summary gives each such path as its slack, startpoint and
endpoint, and the table script fails when one of the four is missing.

When the detailed routing of a design does not finish, you can still time its
global-routed layout at both corners with the same script. Run the flow's
``run`` target in the design's work folder with ``TIMING_STAGE=grt`` and
``RUN_SCRIPT`` set to ``syn/sta_corners.tcl``. The script then reads
``5_1_grt.odb`` and estimates the parasitics from the global routes, and writes
``7_corners_grt.txt`` and ``7_paths_grt_<corner>_<max|min>.rpt``. Every net
counts as unrouted in that summary, and its slacks are estimates, not
sign-off figures. ``make pnr`` never takes this summary for a pass.

Clock and port budget
---------------------

Every design runs on ``clk`` at 533 MHz (1,875 ps). The top keeps 30% of the
period (562.5 ps) outside the block on each of its own ports, in
``syn/constraint.sdc``. A unit port that connects to another unit gets its own
maximum delay from the table ``syn/unit_budget.tcl``, which ``syn/unit.sdc``
reads for the unit being built.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Maximum delay of a port to another unit
     - From ``syn/unit_budget.tcl``
   * - Maximum delay of a port to the top's own ports
     - 562.5 ps (30% of the period)
   * - Maximum delay of a port with no timing path in its unit
     - 562.5 ps
   * - Wire allowance per unit-to-unit net
     - 60 ps
   * - Minimum input and output delay
     - 20 ps
   * - Output load
     - 2 fF
   * - Reference of the port delays
     - The clock at a register clock pin of the unit

Each unit-to-unit net has a budget point B, the time at which its value must
be ready at the driving unit's output port. The driver gets an output delay of
1,875 ps less B, and every load gets an input delay of B plus the wire
allowance. A path through several units then fits in one period by
construction, because each unit's share ends where the next one starts and
every net between them has its allowance. An earlier budget that gave every
port 30% let a path crossing two units use 140% of the period.

The budget points come from the synthesized timing of ``tlr_top``, which you
derive with ``make budget``. It synthesizes the top by the flow with every
module kept (``SYNTH_HIERARCHICAL=1``), then times each unit of that netlist
alone at the slow corner with OpenSTA. The delays from its registers to each
output, from each input to its registers and from each input to each output
form a graph of the nets between units, with the wire allowance on every net.
The budget points are spread over this graph one worst path at a time. Every
unit segment of a path first gets its synthesized delay plus a margin of 50 ps,
and the slack that is left after the margins and wire allowances is shared
among the segments in proportion to their synthesized delay.
``scripts/budget.py`` writes the table and fails when a net has too little
flat slack to cover its wire allowances and the margins of its path, or when
a segment of the table ends up with less than its margin (0.1 ps is allowed
for the rounding of the table). Such a net needs an RTL change, not a looser
budget. You run ``make budget`` again after any RTL change that moves a port
or a path between units, and commit the table with it. It runs outside CI,
takes ``BUILD_DIR`` and ``NUM_CORES`` as ``make pnr`` does, and took about 8
minutes with two threads.

The margin is there because layout adds delay that the synthesized netlist
does not contain. The flow places a buffer on every port of a unit, and each
costs about 20 to 35 ps at the slow corner, so a port-to-port segment carries
two of them. Without the margin, a segment with little synthesized delay got
little of its path's slack. ``tlr_lrsm`` then missed setup at WC by 1.2 ps
from ``rx_bad`` to ``lrsm_req``, whose budget was 33.3 ps above its
synthesized delay of 132.5 ps. The margin cannot be raised much further,
because the tightest path has four segments and 211.5 ps of flat slack after
its wire allowances, and 60 ps makes ``make budget`` fail.

On the RTL of this state, ``make budget`` gives every unit-to-unit net at
least 211.5 ps of flat slack after its wire allowances, and 11.5 ps after the
margins as well. Every unit segment gets at least 52.1 ps more than its
synthesized delay (``tlr_rrsm`` from ``rx_retry_req`` to ``rewind_pending``).
The tightest nets lie on the path from the reset input through
``rx_retry_req``, ``rewind_pending`` and ``replay_pop`` into the replay
buffer, which crosses ``tlr_rx``, ``tlr_rrsm``, ``tlr_tx`` and ``tlr_rbuf``.

The wire allowance of 60 ps is an estimate. The global-routed flat top (see
Results) has at least 360 ps to spare on every path between units, which
covers it, but no routed layout has measured it. The
synthesized top is about 16,400 um\ :sup:`2` with its macros, so its core is
about 200 um across at 40% utilization. A 100 um route between neighbouring
units, on the flow's signal wire values of 32 ohm and 0.17 fF per um, has an
RC delay of about 28 ps, and its 17 fF should cost a small driver roughly as
much again.

The port delays are measured from the clock as it arrives at a register of the
unit, not from the ideal edge at the ``clk`` port. In ``tlr_top`` the
neighbouring unit's flops hang on the same clock tree, so a value launched by
them leaves as late as this unit's own flops capture. Measured from the ideal
edge, the 20 ps minimum would demand hold buffers worth the whole clock
insertion delay (about 230 ps at the slow corner) on every input, and the flow
stops at its buffer limit in ``tlr_tx`` and ``tlr_rx``.

The flow repairs hold to a margin of 15 ps in every design
(``HOLD_SLACK_MARGIN``), because the routed parasitics take a few picoseconds
off the slack that the repair leaves before detailed routing.

Replay buffer floorplan
-----------------------

The macros of ``tlr_rbuf`` take 6,288 um\ :sup:`2` against about 2,500
um\ :sup:`2` of standard cells. The unit's core is sized at 35% utilization of
macros and cells together, which gives a core of about 158 um by 158 um, and
every macro has a halo of 2 um. The flow's macro placer picks the macro
positions. A ``fakeram7_256x256`` is 33.25 um by 84 um and a
``fakeram7_256x32`` is 8.36 um by 42 um, with all pins on one long edge, so
the low utilization leaves room for the 576 data and check bits to fan out
from those edges.

Results
-------

The figures below are from ``make pnr`` and are printed by its table script.
Cells are the standard cells placed after routing, with tap cells and the
flow's buffers and without fillers. Area includes the macros, and utilization
is taken over the core. Slacks are in picoseconds, from the routed layout with
its extracted parasitics. The run time adds up the flow's steps and the peak
memory is that of the largest step, on a shared 8-core machine. The last
column gives the port budget that a run was timed against. Every unit row is
timed against ``syn/unit_budget.tcl`` of this state with the 15 ps hold
margin. The four small units were laid out on it. ``tlr_rx`` and ``tlr_tx``
were laid out on the table derived before the segment margin was added and
then timed again, by the corner script of ``make pnr``, against the table of
this state. ``tlr_tx`` was laid out on the RTL before its output stage learned
to report a poisoned flit only once its last beat has left, which adds one
register and one gate to the unit.

.. list-table:: Laid-out designs
   :header-rows: 1

   * - Design
     - Cells
     - Area (um\ :sup:`2`)
     - Utilization
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Run (min)
     - Peak (GB)
     - Budget
   * - ``tlr_top``
     - 70,028 and 4 macros
     - 16,512
     - 41%
     - +52.6
     - +22.1
     - +437.6
     - +16.0
     - not routed
     - not routed
     - 86 to global routing
     - 2.2 to global routing
     - Top
   * - ``tlr_rx``
     - 32,280
     - 4,856
     - 42%
     - +50.4
     - +10.5
     - +126.9
     - +14.9
     - 0
     - 0
     - 123
     - 11.5
     - Per port
   * - ``tlr_rbuf``
     - 22,166 and 4 macros
     - 9,123
     - 36%
     - -73.9
     - +31.3
     - +119.6
     - +5.7
     - 0
     - 0
     - 151
     - 10.4
     - Per port
   * - ``tlr_tx``
     - 15,561
     - 2,296
     - 43%
     - +39.6
     - +25.1
     - +156.5
     - +15.5
     - 0
     - 0
     - 113
     - 5.8
     - Per port
   * - ``tlr_csr``
     - 2,904
     - 368
     - 42%
     - +89.0
     - +60.1
     - +157.4
     - +41.5
     - 0
     - 0
     - 22
     - 3.3
     - Per port
   * - ``tlr_lrsm``
     - 351
     - 40
     - 49%
     - +7.0
     - +31.1
     - +105.3
     - +26.6
     - 0
     - 0
     - 4
     - 1.0
     - Per port
   * - ``tlr_rrsm``
     - 696
     - 76
     - 44%
     - +42.5
     - +44.3
     - +130.3
     - +31.7
     - 0
     - 0
     - 5
     - 1.1
     - Per port
   * - ``tlr_init``
     - 613
     - 69
     - 46%
     - +53.2
     - +47.2
     - +245.1
     - +33.3
     - 0
     - 0
     - 5
     - 1.1
     - Per port

Top-level layout
~~~~~~~~~~~~~~~~

The flat ``tlr_top`` was laid out twice, with six threads. The row above is
the second run, on the RTL of this state before the transmit unit's poison
report moved to its output stage. It was placed, its clock tree was built and
it was globally routed, and its row gives the timing estimated from the global
routes (``TIMING_STAGE=grt``), not from extracted parasitics. The worst setup
path runs from the ``rst_n`` input port, with the 30% budget of a top port,
into the replay FIFO of ``tlr_rbuf``. The worst hold slack is near the 15 ps
margin of the hold repair, on ``s_phy_rx_data`` into ``in_data_reg`` of
``tlr_rx``.

The worst paths between two units, from the same global routes, are these.

.. list-table::
   :header-rows: 1

   * - Corner and check
     - Slack (ps)
     - From
     - To
   * - WC setup
     - +462.6
     - ``u_rx`` ``rx_seq[0]``
     - ``u_rbuf`` FIFO ``mem_reg[0][291]``
   * - WC hold
     - +100.0
     - ``u_tx`` ``head_data_reg[300]``
     - ``u_rbuf`` SRAM ``wd_in[44]``
   * - BC setup
     - +1,134.3
     - ``u_rx`` ``rx_seq[0]``
     - ``u_rbuf`` FIFO ``mem_reg[0][322]``
   * - BC hold
     - +21.1
     - ``u_tx`` ``head_data_reg[300]``
     - ``u_rbuf`` SRAM ``wd_in[44]``

The first run, on the RTL before the init hold-off, gave +86.3 ps and +18.1 ps
at WC and +439.1 ps and +15.0 ps at BC, and +360.8 ps on its worst path between
units at WC setup (from ``u_rbuf`` ``ack_ptr`` to ``u_tx`` ``head_data_reg``).
Every path from the receive verdict in ``tlr_rx`` through ``tlr_rrsm`` into
``tlr_tx`` and ``tlr_rbuf`` therefore has at least 360 ps to spare at the slow
corner with its estimated wires, and no path between units needs a repair in
the RTL on this evidence.

Detailed routing did not finish, and the second run was not routed. In the
first run the router held 21 GB by its own count and 24 GB of resident
memory, all of the machine's, at 70% of its first pass after 40 minutes, with
6,639 violations still open, and it was stopped. The router's memory grows
with the share of the design it has routed and with the design's size. The
32,280 cells of ``tlr_rx`` take 3.9 GB at 10% of the first pass with four
threads, with or without ``MALLOC_ARENA_MAX=2``, and 10 GB at its end, against
9.3 GB for the flat top at 10% with six. A flat top of about 70,000 cells
therefore needs more than the 20 GB that a layout may take here. A routing
of the top with fewer threads was not run to its end.

Units
~~~~~

Every unit that was laid out is routed with no DRC violation and no unrouted
net. The four small units were laid out again on the table with the 50 ps
segment margin, one at a time with two threads each, and all four meet every
slack target.

``tlr_lrsm`` now has +7.0 ps at WC setup on its port-to-port path from
``rx_lost`` to ``lrsm_req``, where it missed by 1.2 ps on the table without
the margin (``rx_bad`` goes through the same gates). The budget of that
segment grew from 165.8 ps to 186.6 ps, but the layout used most of the extra
room. The flow repairs timing only up to zero slack, so the path kept small
port buffers, which take 61.4 ps of its 179.7 ps. ``tlr_init`` has 36.4 ps
less setup slack at WC than before, on its path from ``tx_sel`` to the
``timer`` register, because its budget from ``tx_sel`` is 28.5 ps shorter on
the new table.

``tlr_rx`` was laid out with its per-port budget and the hold margin, and
meets every target. The hold miss of its earlier run (-0.7 ps at WC on
``s_phy_rx_data`` into ``in_data_reg``) is gone, and the same paths now have
+10.5 ps, the worst hold slack of the unit. It was laid out on the table
before the segment margin, where its worst setup path, from the ``rx_seq``
register to its output port, had +12.3 ps. The table of this state gives that
port 38 ps more, so the same layout has +50.4 ps there. Its detailed routing
was stopped once by the machine's memory limit, while the flat top was routing
beside it, and resumed from global routing. The run time adds up the steps of
both attempts.

``tlr_tx`` was laid out on its per-port budget of the table before the segment
margin (+33.8 ps at WC setup and +25.1 ps at WC hold there) and meets every
target on the table of this state. Its RTL lacks the output-stage poison
register of this state.

``tlr_rbuf`` misses WC setup by 73.9 ps (TNS -91,177 ps) on its per-port
budget, on paths from the ``replay_pop`` input into the registers of the
replay FIFO, and meets every other target. The table of this state gives
``replay_pop`` an arrival of 1,493.2 ps, which leaves 382 ps for a pop that
enables over a thousand FIFO flops. The synthesized delay from which the
budget is derived has no buffer tree for that fan-out, and the 50 ps margin
does not cover it. On the table before the margin, on which the unit was laid
out, it missed by 53 ps. In the global-routed flat top the whole chain, from
the ``rst_n`` input through ``rx_retry_req`` and ``rewind_pending`` into the
FIFO, has +52.6 ps. A repair needs a register on the pop inside ``tlr_rbuf``,
which delays the start of every replay by a cycle, or a budget that counts
fan-out. Neither has been tried.
