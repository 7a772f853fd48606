Layout
======

Turangi-LLR is signed off on ASAP7 unit by unit. Each of the seven units of
``tlr_top`` is placed and routed on its own by the stock OpenROAD flow, from
one flow configuration (``syn/unit.mk``) and one set of constraints
(``syn/unit.sdc``), selected by the unit's module name. ``tlr_rbuf`` contains
the four SRAM macros of ``tlr_sram_sp`` (two ``fakeram7_256x256`` and two
``fakeram7_256x32``), and the other units contain standard cells only.

The requirements (Verification and sign-off) allow a block past 40,000 cells
to be laid out unit by unit from one configuration and SDC. ``tlr_top`` is
well past that size, and its flat layout cannot finish detailed routing in the
memory of the project's machines (see Flat top under Results). The unit
layouts sign off the paths between units because the port budgets compose.
Every unit port that faces another unit has its own maximum delay, and along
every path between units the unit segments and a wire allowance of 60 ps on
each net between them add up to at most one period (see Clock and port
budget). When every unit meets its budgets, every path between units therefore
meets setup, as long as no net between units takes more than its allowance.
That last condition is checked by the flat top taken to global routing (``make
pnr-top``), which is the only run that measures the wires between units.

The unit layouts do not sign off the paths from and to the block's own pins. A
unit port that connects to a port of the top gets the whole 562.5 ps that the
top leaves outside the block, so the wire between the pin and the unit has no
allowance, and the crossing report of ``make pnr-top`` does not measure it.
These paths are timed only in the flat top from its global routes.

Running the unit layouts
------------------------

You lay out the units with ``make pnr``. It needs ``FLOW_HOME`` to point to
the ``flow`` folder of OpenROAD-flow-scripts and runs outside CI. Each unit
goes through the whole flow to a routed, filled layout and is then timed
again at both corners from its extracted parasitics. At the end a table of
all seven units is printed in the form of the one in the README, followed by
a second table with the negative slack totals, the run time and the peak
memory of each unit.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``UNITS``
     - All seven units
     - Units to lay out in this run, by module name
       (``make pnr UNITS="tlr_csr tlr_init"``)
   * - ``PNR_JOBS``
     - 2
     - Units laid out at the same time
   * - ``NUM_CORES``
     - 4
     - Threads given to each unit's flow
   * - ``BUILD_DIR``
     - ``build``
     - Results go to ``pnr/<unit>`` below it, with the flow log in
       ``pnr/<unit>.log`` and the corner timing log in
       ``pnr/<unit>.corners.log``

``UNITS`` only chooses which units are laid out in this run. The table always
covers all seven, so a run on a few units passes only when the others were
laid out before in the same build folder and still meet every target. A run
that is repeated picks up where the flow stopped and times each of its units
again. Remove a unit's folder to start it again from synthesis. ``make pnr`` does not
take ``tlr_top``.

``make pnr`` fails unless every unit meets every target:

* every net routed,
* no violation left by the detailed router,
* no negative setup or hold slack at the slow (WC) or the fast (BC) corner.

It also fails when a unit's flow stops, when a report that the table needs is
missing or has a line that the table script does not recognize, or when a
unit was timed against other constraints than the committed ones.

The flow's own final report gives the worst slack over both corners together.
The per-corner figures come from ``syn/sta_corners.tcl``, which reads the
final database, the flow's extracted parasitics and the Liberty files of both
corners, and reports setup and hold on each corner alone. It applies the
committed constraints again (``syn/unit.sdc`` with the current
``syn/unit_budget.tcl``) in place of the flow's own copy, so a layout made on
an earlier budget table is judged by the current one, and the flow does not
start again when only the table changes. It also counts the signal nets that
have pins to join but no wire. Its summary is
``reports/asap7/<unit>/base/7_corners.txt``, and the five worst paths of each
corner and check are in ``7_paths_<corner>_<max|min>.rpt`` beside it.

The summary also holds a CRC-32 of ``syn/unit.sdc`` and of
``syn/unit_budget.tcl`` as the script read them. The table script compares
them with the committed files and fails a unit whose timing was taken against
other ones (``other constraints`` in the Budget column), or whose summary has
no CRC because an earlier corner script wrote it (``not recorded``). It still
prints the figures of such a unit. Run ``make pnr`` again to time it against
the committed constraints, which does not lay it out again.

You can print the table on its own over an existing build folder, which reads
the reports and lays out nothing:

.. code-block:: sh

   python3 scripts/pnr_table.py build/pnr
   python3 scripts/pnr_table.py build/pnr tlr_csr tlr_init

Nets between units
------------------

You measure the nets between units with ``make pnr-top``. It takes the whole
``tlr_top`` flat through the flow, from its own configuration
(``syn/config.mk``) and constraints (``syn/constraint.sdc``), as far as global
routing (the flow's ``grt`` target). It then runs ``syn/sta_corners.tcl`` with
``TIMING_STAGE=grt``, which reads ``5_1_grt.odb``, estimates the parasitics
from the global routes and times the layout at both corners against the
committed ``syn/constraint.sdc``. Its figures are timing from global routes,
not from a routed layout, and none of them is a sign-off figure. The run
takes about 50 minutes with two threads and should be started on its own.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``NUM_CORES``
     - 2
     - Threads given to the flow
   * - ``CROSSING_PATHS``
     - 100
     - Worst setup paths between units read at each corner
   * - ``BUILD_DIR``
     - ``build``
     - Results go to ``pnr-top/tlr_top`` below it, with the flow log in
       ``pnr-top/tlr_top.log`` and the timing log in
       ``pnr-top/tlr_top.corners.log``

``make pnr-top`` synthesizes the top with every module kept
(``SYNTH_HIERARCHICAL=1`` and ``SYNTH_MINIMUM_KEEP_SIZE=0`` on the flow's
command line), as ``make budget`` does, and then places and routes it flat.
``make synth`` keeps its flat synthesis from the same configuration. Every
cell of a unit keeps the unit instance at the front of its name
(``u_rx/_35849_``). The flow names a buffer that it adds on a net inside a
unit within that unit (``u_rbuf/u_sram/place6729``), and a buffer on a net
between units at the top level (``place7825``), as it does the tap cells and
the clock tree. Flat synthesis would not do, because only its registers and
macros keep their unit in their names, and 557 of the 1,227 bits between units
had neither a top-level nor a unit name in its netlist.

A crossing is where a path leaves one unit and enters the next. The script
walks the pins of a path and takes each pin's unit from its instance name. A
crossing runs from the last pin of one unit, the output of its last cell, to
the first pin of the next unit, the input of its first cell, and its delay is
the difference between the path's arrival times at the two pins. It holds the
wire and every buffer that the flow put on the net between the units.

The script first finds every unit input pin whose net is driven by another
unit, looking back through the flow's buffers and inverters. Each of these
crossings is measured from the latest arrival times at its two ends, which are
those of the slow corner, rise to rise and fall to fall (or crossed behind an
odd number of inverters), and the larger of the two is taken. It then reports
the worst setup paths through these pins at each corner (``CROSSING_PATHS``),
the same number of worst setup paths that a register launches (the worst paths
start at the ``rst_n`` port) and the ten worst hold paths, each split into its
crossings. As a check of the name split, ``make pnr-top`` also reads the RTL
top with its units as black boxes, and the report gives the number of bits
that a unit output drives into another unit beside the number of nets between
units found in the layout.

``scripts/pnr_top_report.py`` prints the report, and you can run it on its
own over an existing build folder (``python3 scripts/pnr_top_report.py
build/pnr-top``). It gives the cells and the setup and hold slack of each
corner from the global routes, the cells of each unit, the ten worst setup
paths between units at WC of either kind and the worst path of every other
corner and check with the delay of each crossing, and the crossings over the
60 ps allowance.
Only setup paths count against the allowance, because a long crossing on a
hold path adds hold slack. The timing summary is
``reports/asap7/tlr_top/base/7_corners_grt.txt``, the crossings are in
``7_crossings_grt.txt`` beside it and the five worst paths of each corner and
check in ``7_paths_grt_<corner>_<max|min>.rpt``.

``make pnr-top`` fails when the flow stops, when a report is missing or has a
line that the report script does not recognize, when no net between units is
found, or when the global routes give negative setup or hold slack at either
corner. A crossing over the allowance is reported, not failed, because it is
a finding against the port budget rather than against the layout.

Clock and port budget
---------------------

Every design runs on ``clk`` at 533 MHz (1,875 ps). The top keeps 30% of the
period (562.5 ps) outside the block on each of its own ports, in
``syn/constraint.sdc``, which the flat top is timed against. A unit port that
connects to another unit gets its own maximum delay from the table
``syn/unit_budget.tcl``, which ``syn/unit.sdc`` reads for the unit being
built.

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

Because the synthesis of the whole top varies by up to about 100 ps from run
to run, a fresh table moves the budgets of every unit, and every unit must
then be laid out again. After an RTL change that adds or reconnects a few
ports, you can keep the committed points instead and derive only the rows of
the new ports. ``BUDGET_OPTIONS`` passes options to ``scripts/budget.py``:

.. list-table::
   :header-rows: 1

   * - Option
     - Effect
   * - ``--keep``
     - Reads the committed table first and fixes the point of every net that
       has a row on it. An output row of B ps gives the point 1,875 ps less
       B, and an input row gives B less the wire allowance. A row with no path
       fixes nothing.
   * - ``--renew UNIT,DIRECTION,PORT``
     - Derives the named row again although its port is still present, for a
       port that now drives another net. It can be given more than once.

With ``--keep`` the script fails when the committed rows of one net give
different points, and the segment check fails a kept point that leaves a
segment of the new synthesis with less than its margin. It prints every row
that differs from the table it replaces, and the header of the table records
the command that wrote it.

The margin is there because layout adds delay that the synthesized netlist
does not contain. The flow places a buffer on every port of a unit, and each
costs about 20 to 35 ps at the slow corner, so a port-to-port segment carries
two of them. Without the margin, a segment with little synthesized delay got
little of its path's slack. ``tlr_lrsm`` then missed setup at WC by 1.2 ps
from ``rx_bad`` to ``lrsm_req``, whose budget was 33.3 ps above its
synthesized delay of 132.5 ps. The margin cannot be raised much further,
because the tightest path has four segments and 303.1 ps of flat slack after
its wire allowances.

The table of this state was derived by ``make budget`` from the RTL in which
the replay FIFO's pop no longer reaches the write enables of its entries. It
gives every unit-to-unit net at least 303.1 ps of flat slack after its wire
allowances, and 103.1 ps after the margins as well. Every unit segment gets at
least 67.0 ps more than its synthesized delay (``tlr_rx`` from ``rst_n`` to
``rx_retry_req``). The tightest nets lie on the path from the reset input
through ``rx_retry_req``, ``rewind_pending`` and ``replay_pop`` into the
replay buffer, which crosses ``tlr_rx``, ``tlr_rrsm``, ``tlr_tx`` and
``tlr_rbuf``.

The RTL changed once more after that, in ``tlr_init``, which now leaves the
retrain state when the request has fallen. ``make budget`` on the final RTL
gives a table that differs from the committed one by up to about 100 ps on
ports in every unit, because the synthesis of the whole top varies from run to
run, and it was not committed, so the unit layouts stay on one table. The
segment delays of that synthesis were checked against the committed table by
hand, with the functions of ``scripts/budget.py``. Every segment still has at
least 67.7 ps over its synthesized delay, more than the 50 ps margin, and the
table's points did not move, so its paths still add up to at most one period.

The committed table was then written by ``make budget
BUDGET_OPTIONS='--keep --renew tlr_lrsm,output,phy_retrain_req'`` on the RTL
in which ``tlr_lrsm`` gates ``phy_retrain_req`` with ``rst_n`` at the top's
port and drives ``tlr_init`` and ``tlr_csr`` from the request's flop on a port
of its own (``retrain_req``). It kept the points of 98 of the 100 nets, all
but the renewed ``phy_retrain_req`` and ``s_apb_pprot``, which has no path.
Two rows changed:

.. list-table::
   :header-rows: 1

   * - Row
     - Before (ps)
     - After (ps)
   * - ``tlr_lrsm,output,phy_retrain_req``
     - 1,290.2
     - 562.5
   * - ``tlr_lrsm,output,retrain_req``
     - none
     - 1,290.2

The first is the budget of a port to the top's own ports, and the second is
the point that the unchanged input rows of ``tlr_init`` and ``tlr_csr`` give.
Every segment of that synthesis has at least 67.7 ps over its synthesized
delay (``tlr_rrsm`` from ``rx_retry_req`` to ``rrsm_ack_req``). No other
unit's rows changed, so only ``tlr_lrsm`` was laid out again. The later change
inside ``tlr_lrsm``, a retry success outside the active state, touches none of
its ports, and ``make budget`` was not run again after it.

The wire allowance of 60 ps comes from an estimate. The synthesized top is
about 16,400 um\ :sup:`2` with its macros, so its core is about 200 um across
at 40% utilization. A 100 um route between neighbouring units, on the flow's
signal wire values of 32 ohm and 0.17 fF per um, has an RC delay of about
28 ps, and its 17 fF should cost a small driver roughly as much again. The
flat top taken to global routing measures it (see Flat top under Results).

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

The unit figures below are from ``make pnr`` and are printed by its table
script. Cells are the standard cells placed after routing, with tap cells and
the flow's buffers and without fillers. Area includes the macros, and
utilization is taken over the core. Slacks are in picoseconds, from the routed
layout with its extracted parasitics. The run time adds up the flow's steps
and the peak memory is that of the largest step, on a shared 8-core machine.
Every unit was laid out on the RTL of this state and on the committed
``syn/unit_budget.tcl``, with the 15 ps hold margin, into one build folder,
and the table script timed all seven against that table. The units ran side
by side on the shared 8-core machine, beside tests, proofs and synthesis, at a
load average of about 15 to 30. ``tlr_rbuf`` had four threads, ``tlr_tx`` two,
and ``tlr_rrsm``, ``tlr_csr``, ``tlr_lrsm`` and ``tlr_init`` one each.
``tlr_rx`` was taken to global routing with two threads beside them. Its
detailed routing waited until that of ``tlr_rbuf`` had finished, because the
two together need more memory than the machine has, and then ran with six
threads. Each unit was laid out by ``make pnr UNITS=...`` except the first
part of ``tlr_rx``, which ran the flow's ``grt`` target with the same
variables, and the table was printed over the build folder by
``scripts/pnr_table.py``. The five units whose RTL has not changed since
their layouts before gave the same cells, area and slacks as then.

.. list-table:: Unit layouts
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
   * - ``tlr_rx``
     - 32,367
     - 4,862
     - 42%
     - +43.1
     - +8.3
     - +120.5
     - +10.1
     - 0
     - 0
     - 77
     - 11.8
     - Per port
   * - ``tlr_rbuf``
     - 23,344 and 4 macros
     - 9,148
     - 36%
     - +14.1
     - +30.5
     - +120.8
     - +22.4
     - 0
     - 0
     - 71
     - 11.2
     - Per port
   * - ``tlr_tx``
     - 15,373
     - 2,299
     - 43%
     - +10.4
     - +34.5
     - +127.4
     - +23.9
     - 0
     - 0
     - 82
     - 5.8
     - Per port
   * - ``tlr_csr``
     - 2,905
     - 368
     - 42%
     - +79.3
     - +61.6
     - +147.3
     - +41.3
     - 0
     - 0
     - 42
     - 2.5
     - Per port
   * - ``tlr_lrsm``
     - 366
     - 41
     - 48%
     - +36.3
     - +28.4
     - +132.7
     - +24.8
     - 0
     - 0
     - 12
     - 0.9
     - Per port
   * - ``tlr_rrsm``
     - 696
     - 76
     - 44%
     - +23.1
     - +43.4
     - +110.6
     - +31.6
     - 0
     - 0
     - 14
     - 0.9
     - Per port
   * - ``tlr_init``
     - 667
     - 73
     - 45%
     - +81.9
     - +50.4
     - +231.2
     - +34.1
     - 0
     - 0
     - 14
     - 0.9
     - Per port

Flat top
~~~~~~~~

The flat ``tlr_top`` was taken to global routing by ``make pnr-top`` with two
threads, in 26 minutes of flow steps with a peak of 2.2 GB, on the RTL of this
state, beside the tail of the unit layouts. It has 72,059 standard cells and
the four macros, 16,888 um\ :sup:`2` and 41% utilization. Of its instances,
63,459 carry a unit in their name, the four macros among them and the buffers
that the flow put on a unit's own nets. The other 8,604 are tap cells, the
clock tree and the buffers on top-level nets. The figures below are timing
from the global routes, not from a routed layout.

.. list-table:: Flat top from global routes
   :header-rows: 1

   * - Corner
     - Setup WS (ps)
     - Hold WS (ps)
   * - WC
     - +47.8
     - +27.5
   * - BC
     - +413.2
     - +15.1

No path has negative slack, so the total negative slack is zero at both
corners. The worst setup path at WC runs from the ``s_apb_paddr`` input
through the read decode of ``tlr_csr`` to the ``s_apb_prdata`` output, a path
between two pins of the block that no unit layout signs off with its wires
(see the start of this document). The worst hold path at WC runs from the
``s_phy_rx_data`` input into the input register of ``tlr_rx``. The worst
setup path between units has +118.6 ps at WC and starts at the ``rst_n``
input, through ``tlr_rx`` and ``tlr_rrsm`` into the ``head_data`` register of
``tlr_tx``, with crossings of 1.3 ps and 0.4 ps. The worst setup path between
units that a register launches has +288.3 ps at WC, from the ``wr_ptr``
register of ``tlr_rbuf`` through ``tlr_rrsm`` into the same ``head_data``
register, with crossings of 10.9 ps and 1.6 ps, and +1,053.0 ps at BC. The
worst hold path between units has +102.0 ps at WC and +15.1 ps at BC, the
latter from ``head_data_reg[339]`` of ``tlr_tx`` into the SRAM write data of
``tlr_rbuf``, with a crossing of 23.0 ps. The retrain request from the flop of
``tlr_lrsm`` reaches ``tlr_init`` in at most 6.3 ps and ``tlr_csr`` in
12.9 ps.

The RTL top has 1,227 bits that a unit output drives into another unit, and
the layout has 1,219 nets between units with 2,977 unit input pins on them.
The counts differ because the flow removes the buffers that synthesis left on
some of these nets, after which one gate drives two bits that carry the same
value. Two crossings lie on no timed path, because a tie cell of ``tlr_init``
holds their gate in ``tlr_csr`` constant.

1,071 crossings on 502 nets take more than the 60 ps wire allowance. The
longest takes 436.2 ps, from ``head_data_reg[282]`` of ``tlr_tx`` into a
check-bit encoder of ``tlr_rbuf``. No path through any of them is close to
failing, because the worst setup slack through a crossing over the allowance
is +295.1 ps. A net that feeds several units is counted once for each pair
below.

.. list-table:: Crossings over the 60 ps allowance
   :header-rows: 1

   * - From
     - To
     - Crossings over
     - Nets over
     - Largest (ps)
     - Worst setup slack (ps)
   * - ``u_tx``
     - ``u_rbuf``
     - 946
     - 480
     - 436.2
     - +330.0
   * - ``u_rbuf``
     - ``u_csr``
     - 33
     - 12
     - 118.8
     - +912.8
   * - ``u_rbuf``
     - ``u_rrsm``
     - 27
     - 8
     - 113.3
     - +295.1
   * - ``u_csr``
     - ``u_init``
     - 22
     - 1
     - 115.6
     - +1,074.5
   * - ``u_init``
     - ``u_tx``
     - 15
     - 2
     - 113.8
     - +694.7
   * - ``u_rrsm``
     - ``u_rbuf``
     - 11
     - 1
     - 115.6
     - +391.7
   * - ``u_rx``
     - ``u_lrsm``
     - 8
     - 4
     - 92.5
     - +1,416.2
   * - ``u_rx``
     - ``u_csr``
     - 3
     - 3
     - 88.2
     - +1,356.3
   * - ``u_rx``
     - ``u_tx``
     - 3
     - 1
     - 91.4
     - +1,404.2
   * - ``u_rbuf``
     - ``u_tx``
     - 2
     - 2
     - 117.2
     - +1,507.9
   * - ``u_csr``
     - ``u_lrsm``
     - 1
     - 1
     - 116.0
     - +1,346.5

Most of them are the write data from ``tlr_tx`` into ``tlr_rbuf``. Every data
bit goes to the SRAM input and to several gates of the check-bit encoders, and
the flow drives that fan-out through buffers on the top-level net, which it
places for load and slew during placement. The other long crossings are
control nets with many loads, such as ``ack_ptr`` from ``tlr_rbuf``. The 60 ps
allowance therefore holds for a net with a few loads, but not for a net whose
fan-out the flow buffers at the top level. The unit sign-off stays sound on
this layout only because every path through such a net has at least 295.1 ps
of setup slack in the flat top. A budget that counted the fan-out
buffers of a net, or an allowance derived from these figures, has not been
tried.

Detailed routing of the flat top was tried on an earlier state, synthesized
flat to 70,028 cells, with six threads. The router held 21 GB by its own count
and 24 GB of resident memory, all of the machine's, at 70% of its first pass
after 40 minutes, with 6,639 violations still open, and it was stopped. The
router's memory grows with the share of the design it has routed and with the
design's size. The 32,280 cells of ``tlr_rx`` took 3.9 GB at 10% of the first
pass with four threads and 10 GB at its end, against 9.3 GB for the flat top
at 10% with six. A flat top of about 70,000 cells therefore needs more than
the 20 GB that a layout may take here. A routing with fewer threads was not
run to its end.

Units
~~~~~

Every unit is routed with no DRC violation and no unrouted net, and meets
setup and hold at both corners on the committed table, so ``make pnr``
passes.

``tlr_rbuf`` meets WC setup by 14.1 ps, on the path from its
``replay_pop`` input to the fill count of the replay FIFO. Its layout before
the FIFO's indices wrapped at the depth met by 23.3 ps, on the path from its
``ack_ptr`` register to its output port, and the one before that missed by 73.9 ps on paths
from the ``replay_pop`` input into the registers of the replay FIFO, because
the FIFO let a pop make room for a push into a full FIFO in the same cycle,
which put ``replay_pop`` on the write enable of every entry, over a thousand
flops. The replay FIFO is never full when it is pushed, because its read
credit holds reads back until it has room, so the FIFO now refuses a push when
full and its pop drives only the read index and the fill count. An assertion
of ``dv/checkers/tlr_fifo_sva.sv`` checks that no push comes while the FIFO is
full. No cycle was added, and the replay buffer is the only user of
``tlr_fifo``.

``tlr_tx`` has the least setup slack of the units, +10.4 ps at WC on its
port-to-port path from ``rewind_pending`` to ``tx_sel``. ``tlr_rx`` has the
least hold slack, +8.3 ps at WC on ``s_phy_rx_data`` into ``in_data_reg``,
above zero but under the 15 ps margin that the flow repairs to, because routed
parasitics took a few picoseconds after the repair.
