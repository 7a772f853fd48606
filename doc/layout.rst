Layout
======

Turangi-LLR is laid out on ASAP7 by the stock OpenROAD flow in two ways. Each
of the seven units of ``tlr_top`` is placed and routed on its own from the same
flow configuration (``syn/unit.mk``) and the same constraints
(``syn/unit.sdc``), selected by the unit's module name. The whole ``tlr_top``
is also laid out flat from its own configuration (``syn/config.mk``) and
constraints (``syn/constraint.sdc``), which is the only run that times the
paths between units with their wires. The synthesized ``tlr_top`` is 65,016
cells, past the 40,000 cells that the flow is expected to take whole, so its
run is far longer than any unit's and should be started on its own.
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
corners, and reports setup and hold on each corner alone. It also counts the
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
The budget points are spread over this graph one worst path at a time, and the
slack that is left on a path is shared among its unit segments in proportion
to their synthesized delay. ``scripts/budget.py`` writes the table and fails
when a net has too little flat slack to cover its wire allowances. Such a net
needs an RTL change, not a looser budget. You run ``make budget`` again after
any RTL change that moves a port or a path between units, and commit the
table with it. It runs outside CI, takes ``BUILD_DIR`` and ``NUM_CORES`` as
``make pnr`` does, and took about 8 minutes with two threads, most of them in
synthesis.

On the RTL of this state, ``make budget`` gives every unit-to-unit net at
least 257 ps of flat slack after its wire allowances, and every unit segment
at least 41 ps more than its synthesized delay. The tightest nets lie on the
path from the reset input through ``rx_retry_req``, ``rewind_pending`` and
``replay_pop`` into the replay buffer.

The wire allowance of 60 ps is an estimate, not a measured figure. The
synthesized top is about 16,400 um\ :sup:`2` with its macros, so its core is
about 200 um across at 40% utilization. A 100 um route between neighbouring
units, on the flow's signal wire values of 32 ohm and 0.17 fF per um, has an
RC delay of about 28 ps, and its 17 fF should cost a small driver roughly as
much again. The flat layout of ``tlr_top`` is what shows whether the allowance
holds.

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

The figures below are from ``make pnr`` on this repository's RTL. Cells are the
standard cells placed after routing, with tap cells and the flow's buffers and
without fillers. Area includes the macros, and utilization is taken over the
core. Slacks are in picoseconds, from the routed layout with its extracted
parasitics. The run time adds up the flow's steps and the peak memory is that of
the largest step, on a shared 8-core machine with two or three threads a design.
The last column gives the port budget that a run used. A unit marked 30% was
laid out with the earlier budget of 30% of the period on every port and
without the hold margin, and has not been laid out again with its per-port
budget. A unit marked per port used ``syn/unit_budget.tcl`` of this state and
the 15 ps hold margin, with two threads. The top is laid out with its own
constraints.

.. list-table:: Routed designs
   :header-rows: 1

   * - Unit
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
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - not run
     - Top
   * - ``tlr_rx``
     - 32,421
     - 4,868
     - 42%
     - +418
     - -0.7
     - +655
     - +6
     - 0
     - 0
     - 163
     - 9.8
     - 30%
   * - ``tlr_rbuf``
     - 21,585 and 4 macros
     - 9,047
     - 36%
     - +418
     - +44
     - +573
     - +1
     - 0
     - 0
     - 114
     - 9.8
     - 30%
   * - ``tlr_tx``
     - 15,352
     - 2,281
     - 43%
     - +234
     - +29
     - +515
     - +19
     - 0
     - 0
     - 113
     - 5.1
     - 30%
   * - ``tlr_csr``
     - 3,305
     - 388
     - 42%
     - +80
     - +71
     - +150
     - +44
     - 0
     - 0
     - 22
     - 3.5
     - Per port
   * - ``tlr_lrsm``
     - 353
     - 40
     - 49%
     - +6
     - +33
     - +98
     - +27
     - 0
     - 0
     - 5
     - 1.0
     - Per port
   * - ``tlr_rrsm``
     - 693
     - 75
     - 44%
     - +38
     - +46
     - +124
     - +32
     - 0
     - 0
     - 5
     - 1.2
     - Per port
   * - ``tlr_init``
     - 487
     - 53
     - 47%
     - +114
     - +50
     - +205
     - +34
     - 0
     - 0
     - 4
     - 1.1
     - Per port

The total negative setup slack is zero at both corners in every unit, and so
is the total negative hold slack in every unit but ``tlr_rx``. ``tlr_rx`` misses
hold at the slow corner by 0.7 ps (total -2.1 ps) on input paths from
``s_phy_rx_data`` through one input buffer into ``in_data_reg``, so
``make pnr`` fails. Its input delays are measured from the clock pin of a
register whose clock arrives about 20 ps before that of the capture flops. The
flow repairs hold before detailed routing, where this unit had +2.5 ps, and the
routed parasitics took that away. The hold margin of 15 ps is meant to cover
this, but ``tlr_rx`` has not been laid out with it, because a run of this unit
takes about three hours on the shared machine.

The units with per-port budgets ran on the RTL of this state. In
``tlr_lrsm`` and ``tlr_rrsm`` the worst setup paths are now port-to-port paths
whose budget is close to their synthesized delay. In ``tlr_lrsm`` the path from ``rx_bad`` to ``lrsm_req`` has
a budget of 175 ps against 133 ps in the synthesized top, took 169 ps after
routing, and meets setup by 5.6 ps. In ``tlr_rrsm`` the worst path runs from
``rx_retry_req`` to ``rrsm_ack_req`` and meets setup by 37.6 ps. The window
compare from ``ack_ptr`` to ``rrsm_ack_seq``, which left ``tlr_rrsm`` only
37 ps under the 30% budget, now has 1,119 ps. The whole path from the
register behind ``ack_ptr`` in ``tlr_rbuf`` through ``tlr_rrsm`` into
``tlr_tx`` takes about 1,000 ps in the synthesized top, and ``tlr_rrsm`` has
the largest part of it.

The 30% rows do not show whether those units fit their per-port budgets, which
are tighter than 30% on some ports and looser on others. For example,
``tlr_tx`` now has 482 ps from ``rrsm_ack_seq`` to its registers, where it had
1,313 ps before, against 210 ps in the synthesized top. ``tlr_tx`` was laid out
with the 30% budget on the RTL of this state, and the other 30% units on RTL
that they share with it. The detailed routing of ``tlr_rbuf`` was stopped once
by the machine's memory limit and resumed from global routing, and its run
time counts only the resumed step.

The worst setup path of ``tlr_init`` runs from the ``link_state`` register to
its output port and meets setup by 113.7 ps. In ``tlr_csr`` the worst setup
path now runs from ``crc_injected``, which
arrives late from ``tlr_tx`` (1,665.8 ps), into ``inject_crc`` and meets setup
by 80.2 ps. The path from ``s_apb_paddr`` to ``s_apb_prdata``, the worst under
the 30% budget, keeps that budget because both ports belong to the top, and
meets setup by 127.3 ps.
