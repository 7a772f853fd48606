Layout
======

Turangi-LLR is laid out on ASAP7 by the stock OpenROAD flow one unit at a
time. The synthesized ``tlr_top`` is 65,016 cells, which is past the 40,000
cells that the flow is expected to take whole, so each of the seven units of
``tlr_top`` is placed and routed on its own. Every unit is built from the same
flow configuration (``syn/unit.mk``) and the same constraints
(``syn/unit.sdc``), selected by the unit's module name. ``tlr_rbuf`` is laid
out with the four SRAM macros of ``tlr_sram_sp`` (two ``fakeram7_256x256`` and
two ``fakeram7_256x32``). The other units contain standard cells only.

Running the layout
------------------

You run every unit with ``make pnr``. It needs ``FLOW_HOME`` to point to the
``flow`` folder of OpenROAD-flow-scripts and runs outside CI. Each unit goes
through the whole flow to a routed, filled layout, and is then timed again at
both corners from its extracted parasitics. At the end a table of all units is
printed in the form of the one below.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``UNITS``
     - all seven units
     - Units to lay out, by module name (``make pnr UNITS="tlr_csr tlr_init"``)
   * - ``PNR_JOBS``
     - 2
     - Units laid out at the same time
   * - ``NUM_CORES``
     - 4
     - Threads given to each unit's flow
   * - ``BUILD_DIR``
     - ``build``
     - Results go to ``pnr/<unit>`` below it, with the flow log in
       ``pnr/<unit>.log``

A run that is repeated picks up where the flow stopped. Remove the unit's
folder to start it again from synthesis.

``make pnr`` fails when a unit's flow stops, when a report that the table needs
is missing or has a line that the script does not recognize, or when a unit
misses one of its layout targets:

* every net routed,
* no violation left by the detailed router,
* no negative setup or hold slack at the slow (WC) or the fast (BC) corner.

The flow's own final report gives the worst slack over both corners together.
The per-corner figures come from ``syn/sta_corners.tcl``, which reads the
final database, the flow's extracted parasitics and the Liberty files of both
corners, and reports setup and hold on each corner alone. It also counts the
signal nets that have pins to join but no wire. Its summary is
``reports/asap7/<unit>/base/7_corners.txt`` and the five worst paths of each
corner and check are in ``7_paths_<corner>_<max|min>.rpt`` beside it.

Clock and port budget
---------------------

Every unit runs on ``clk`` at 533 MHz (1,875 ps). The ports of a unit have the
budget below, which is stated once, in ``syn/unit.sdc``.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Maximum input and output delay
     - 30% of the period (562.5 ps)
   * - Minimum input and output delay
     - 20 ps
   * - Output load
     - 2 fF
   * - Reference of the port delays
     - The clock at a register clock pin of the unit

The port delays are measured from the clock as it arrives at a register of the
unit, not from the ideal edge at the ``clk`` port. In ``tlr_top`` the
neighbouring unit's flops hang on the same clock tree, so a value launched by
them leaves as late as this unit's own flops capture. Measured from the ideal
edge, the 20 ps minimum would demand hold buffers worth the whole clock
insertion delay (about 230 ps at the slow corner) on every input, and the flow
stops at its buffer limit in ``tlr_tx`` and ``tlr_rx``.

The unit layouts do not time ``tlr_top``'s own ports against the packer, the
PHY or the APB master. The whole-design timing before placement is
``make synth``.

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
the largest step, on a shared 8-core machine with two or three threads a unit.

.. list-table:: Routed units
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
   * - ``tlr_csr``
     - 3,309
     - 389
     - 42%
     - +169
     - +71
     - +476
     - +44
     - 0
     - 0
     - 29
     - 3.0
   * - ``tlr_lrsm``
     - 352
     - 40
     - 49%
     - +566
     - +31
     - +667
     - +26
     - 0
     - 0
     - 5
     - 1.0
   * - ``tlr_rrsm``
     - 703
     - 76
     - 45%
     - +37
     - +41
     - +428
     - +31
     - 0
     - 0
     - 6
     - 0.8
   * - ``tlr_init``
     - 486
     - 53
     - 47%
     - +673
     - +53
     - +1021
     - +36
     - 0
     - 0
     - 6
     - 1.1

The total negative setup slack is zero at both corners in every unit, and so
is the total negative hold slack in every unit but ``tlr_rx``. ``tlr_rx`` misses
hold at the slow corner by 0.7 ps (total -2.1 ps) on input paths from
``s_phy_rx_data`` through one input buffer into ``in_data_reg``, so
``make pnr`` fails. Its input delays are measured from the clock pin of a
register whose clock arrives about 20 ps before that of the capture flops. The
flow repairs hold before detailed routing, where this unit had +2.5 ps, and the
routed parasitics took that away. A hold margin for the repair step is the
likely remedy. It was not tried, because a run of this unit takes about three
hours on the shared machine, and this was its third run and the first to
reach the end.

``tlr_tx`` and ``tlr_rrsm`` were laid out on the RTL of this state. The other
units ran on RTL that they share with it. The detailed routing of
``tlr_rbuf`` was stopped once by the machine's memory limit and resumed from
global routing, and its run time counts only the resumed step. The worst setup
path of ``tlr_rrsm`` runs from the input ``ack_ptr`` through the window compare
to the output ``rrsm_ack_seq`` with no register in between, so it has only the
750 ps that the two port budgets leave. The worst setup path of ``tlr_csr`` is
of the same kind, from ``s_apb_paddr`` to ``s_apb_prdata``.
