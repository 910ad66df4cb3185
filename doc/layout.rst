Hauyne LLC layout
=================

``make pnr`` lays out one slice (``hyl_slice``, slice 0) at reduced capacity
on ASAP7 and signs it off at the 2.5 ns clock. ``PNR_BUILD`` picks the build
(``inc`` by default, or ``noninc``), and ``make pnr-all`` lays out both, one
after the other. The full eight-slice design is only synthesized and timed
(``make synth``). The tools behind each step are listed under ``tools/``.

Reduced capacity
----------------

The layout run uses ``SET_W = 5``, which gives 32 sets of 16 ways (32 KiB)
in place of the 1,024 sets of a full slice. Everything else in the slice keeps
its full size: 32 tracker entries, eight writeback slots, the line buffer with
its fill and writeback halves, the pipeline, the snoop filter of the
non-inclusive build and the memory handler.

The size was picked by what the RAM wrappers build. Arrays of up to 4,096 bits
become flops, and larger ones become fakeram macros. At the full size a slice
needs over 200 macros, which no run of tens of minutes can place. With 32
sets, each tag column (8 x 48 bits) and each replacement row array fall under
the limit and become flops, while the data and check banks and the line buffer
still map to macros. The recipe lists the macros that the synthesized netlist
holds, and hands that list to the flow, so a macro that the RTL adds is placed
without an edit of the configuration:

=====================  =========  =============  ======================================
Macro                  Inclusive  Non-inclusive  Use
=====================  =========  =============  ======================================
``fakeram7_256x256``   4          4              Data banks, 256 rows of 256 bits
``fakeram7_256x32``    4          4              SECDED check bits of the data banks
``fakeregfile_64x64``  8          8              Line buffer, two halves of four 64-bit
                                                 columns
``fakeregfile_32x46``  24         24             Fill and writeback halves of the line
                                                 buffer on the memory side
=====================  =========  =============  ======================================

The snoop filter of the non-inclusive build keeps one column of 8 x 46 bits
for each of its 12 ways in each of four banks at this size, so its 48 columns
are flops, as the tag columns are. At the full size they become macros, which
no layout run places.

The slice has about 36,000 flops at this size in the inclusive build and
50,000 in the non-inclusive one. Roughly 25,000 of them hold the tag columns,
and in the non-inclusive build another 18,000 hold the filter columns, which
are macros at the full size. The flop count here therefore says nothing about
the specification's limit of 8,000 flops a slice.

Constraints
-----------

The clock is 2.5 ns. Every port of a slice meets a register of the fabric,
the memory port or the register block across a short wire, so we give the
far side a fifth of the period.

=============  ========  ========
Port delay     Maximum   Minimum
=============  ========  ========
Inputs         500 ps    50 ps
Outputs        500 ps    -50 ps
=============  ========  ========

The port delays count from the clock as the slice's registers see it, not
from the clock port. In the full design the far register hangs on the same
clock tree as the slice's own, so its clock arrives after the same insertion
delay. The constraints name the clock pin of the netlist's first register as
the reference pin of every port delay, so the delays follow the built tree at
each corner, and before the tree is built they count from the ideal clock.
Counted from the clock port instead, every input path would need hold
padding as long as the whole insertion delay (about 260 to 580 ps at the
slow corner), and that padding would also sit in its setup path. The spread
of the tree's leaves around the reference leaf is left to the port delays'
margins, and sign-off reports the tree's shortest and longest latency.

The reset is synchronous and is timed as data. There are no timing
exceptions. The slow corner is the platform's WC (SS cells, 0.63 V, 100 C)
and the fast corner is BC (FF cells, 0.77 V, 25 C). The macros have a single
Liberty view, which is used at both corners.

Flow
----

``make pnr`` runs these steps in order, and all output goes to
``build/pnr/<build>``:

1. Synthesis of the slice at the slow corner, flat, into ``synth/hyl_slice.v``,
   and the list of the macros in that netlist (``macros.txt``).
2. The stock OpenROAD-flow-scripts from that netlist to a routed and filled
   design, with ``syn/config.mk`` (45% core utilization in the inclusive
   build and 36% in the non-inclusive one, placement density 0.55, a 2 um
   macro halo).
3. ``syn/pnr_signoff.tcl`` on the final database with its extracted
   parasitics. It writes setup and hold slack and the clock tree's shortest
   and longest latency at each corner, the hold buffers, the count of signal
   nets without wires and the router's design rule check to ``signoff.txt``.
4. An equivalence check of the routed netlist (``6_final.v``) against the RTL.
5. ``tb_slice_reset`` on the synthesized and on the routed netlist, four-state
   from X, with the kit's cell models and the macro models. Reset is held for
   300 cycles with every valid input low, and every control output (valids,
   readies, ``m_ddat_req``, ``init_done``, ``maint_done``, ``evt`` and the
   error pulses) must be known on each of the 200 cycles that follow.

The target fails on any negative slack, unrouted net, rule violation,
failed proof or unknown control output, and on any figure that is missing
from ``signoff.txt``.

Results
-------

Measured on this RTL and these constraints. ``make pnr-all`` ran both builds
one after the other, the inclusive slice at 45% core utilization and the
non-inclusive one at 36%, while the random regression ran beside it (load
average about 10 to 13 on eight cores). Both slices passed every check.

====================================  ==================  =====================
Figure                                Inclusive           Non-inclusive
====================================  ==================  =====================
Core utilization                      45%                 36%
Cells after layout                    183,148             248,625
Macros                                40                  40
Cell area (um\ :sup:`2`)              42,120              51,229
Setup at WC: WNS, TNS (ps)            0, 0                0, 0
Setup at WC: worst slack (ps)         +519.7              +495.1
Hold at WC: worst slack (ps)          +38.6               +45.7
Setup at BC: worst slack (ps)         +1,142.4            +1,160.6
Hold at BC: worst slack (ps)          +13.2               +19.1
Clock latency at WC (ps)              208.3 to 506.1      251.9 to 515.1
Clock latency at BC (ps)              127.2 to 290.9      153.6 to 306.9
Hold buffers                          2,360               3,123
Signal nets                           187,016             252,514
Unrouted nets                         0                   0
Design rule violations                0                   0
Equivalence, routed netlist and RTL   Equivalent          Equivalent
Reset from X, synthesized netlist     Outputs known       Outputs known
Reset from X, routed netlist          Outputs known       Outputs known
Run time of ``make pnr``              19 minutes          25 minutes
====================================  ==================  =====================

With the port delays counted from a leaf of the tree, repair inserted 2,360
and 3,123 hold buffers, where constraints that counted from the clock port
had needed 17,858 and 28,729 on an earlier RTL. The worst setup path at WC
starts at a tracker entry's state in both builds. In the inclusive slice it
ends in the tracker's set count, which decide takes over the set waiters of
the decide stage's set, and in the non-inclusive one it ends in the pass
arbiter's candidate set register. Sign-off counts the hold buffers by the
names that repair gives them. No ECO or metal-change script exists in the
tree, so the layout needs none.

Gate-level test of the top
--------------------------

``make gate-test`` synthesizes the whole top at ``SET_W = 5`` in each build,
flat, and runs ``t_smoke``, ``t_hit_latency`` and the first seed of
``t_random_shared`` from ``dv/tests/tests.list`` on the netlist, with the
testbench ``tb_top`` as it is, the kit's cell models without timing and the
project's SRAM models. The bound checkers of ``dv/checkers`` are left out,
since the modules they bind to are gone. A test passes when the simulator
exits with 0 and the log holds ``TEST PASSED``. The target runs outside CI.

The testbench's commit monitor is bound into ``hyl_slice`` and reads the
slice's commit, allocate and retire nets, and ``dv/gate/gate_shim.py``
writes a wrapper that brings those nets of the flat netlist to a stand-in
``hyl_slice`` in each ``g_slice`` scope. The stand-in data array has a
``tb_flip`` task that fails the test, because a bit flip needs the RTL's
arrays. A hook bit that the netlist does not hold fails the target with its
name.

Synthesis drops or renames nets that only the monitor reads, so the slice
declares its hook wires with a ``keep`` attribute under ``HYL_GATE_HOOKS``,
a define that only this target gives. Product synthesis never sees it. The
testbench's wait for the end of initialization follows its ``SET_W``
parameter, which the target sets to the netlist's 32 sets.

``make gate-test`` on this RTL gave these results, on a machine shared with
the random regression (times are wall time):

================================  =====================  ======================
Figure                            Inclusive              Non-inclusive
================================  =====================  ======================
Cells of the top after synthesis  1,464,459              1,963,316
Flops of the top                  313,340                423,117
``t_smoke`` (seed 1)              passed, 12 s           passed, 11 s
``t_hit_latency`` (seed 1)        passed, 26 s, 16       passed, 28 s, 16
                                  cycles                 cycles
``t_random_shared``               seed 21: passed, 64 s  seed 22: passed, 83 s
Commits checked by the model      1,573                  1,606
================================  =====================  ======================

The whole target took 18 minutes.

The target is outside CI, because its two builds take about 17 minutes on a
loaded machine, against the ten minutes that CI aims at in all.

Synthesis of the full design
----------------------------

``make synth`` synthesizes the whole eight-slice design in both builds at the
slow corner and the 2.5 ns clock, with the constraints of ``syn/hyl_llc.sdc``.
Each build is synthesized twice. The first run leaves wide nets to layout, as
the normal flow does, so its slack is taken before buffering. The second run
adds a maximum fan-out of 16 and the library's maximum transition of 320 ps
(``syn/hyl_llc_repair.sdc``), and synthesis then buffers those nets as layout
repair would. A path that is late in the first run and on time in the second
is limited by load, and one that is late in both by logic depth. Both runs
time with ideal clocks and with wire loads estimated from fan-out.

Reset is a false path in these runs. Before placement it is one net to every
flop of the design, and only layout builds its buffer tree, so its slack would
hide the real paths. The layout of one slice above times it as data.

For each build the report gives the worst and total negative slack of both
runs and, for each unit, its endpoints (register inputs, macro inputs and
output ports), the failing ones with their total negative slack, the worst
slack of both runs, and the logic depth and load-bound delay of the worst
path. It also counts the flops of each unit (design description, "Flop
budget") and fails if a slice reaches 8,000. A missing report, section or
line that it cannot read fails the target.

Measured by ``make synth`` on this RTL (both builds, two runs at a time, on a
machine shared with the random regression, so the run times are wall times
under load):

=================================  =================  =================
Figure                             Inclusive          Non-inclusive
=================================  =================  =================
Worst slack                        -376.3 ps          -384.6 ps
Total negative slack               -129,069 ps        -186,615 ps
Failing endpoints                  1,460              1,482
Worst slack after fan-out repair   -191.7 ps          -273.2 ps
Total negative slack after repair  -16,299 ps         -23,622 ps
Synthesis' estimate of the layout  +113.5 ps          +126.4 ps
Flops per slice                    7,542              7,887
Flops in the design                82,763             85,523
Run time, first and repair run     1,281 s, 1,076 s   1,402 s, 1,143 s
=================================  =================  =================

The clock is not met in either build. After repair the worst paths are
bound by logic depth. The following table gives the worst endpoint of each
unit with a failing endpoint in either run, as slack before and after
repair.

==================  =====================  =====================  ==================================
Unit                Inclusive              Non-inclusive          Worst path
==================  =====================  =====================  ==================================
Tag pipeline        -376.3, -191.7 ps      -384.6, -273.2 ps      the arbiter's candidate set and
                                                                  valid through the pre-select
                                                                  (set compares, bank rules, class
                                                                  priority, 40-way round-robin) into
                                                                  the candidate register
Tracker             -372.6, -168.4 ps      -276.8, -149.9 ps      the decide stage's id through the
                                                                  set waiters into the set count
                                                                  (inclusive), and the registered
                                                                  retirement pick into the entries'
                                                                  ``state_reg`` (non-inclusive)
Memory handler      -170.3, -148.1 ps      -346.7, -128.9 ps      tracker state through the
                                                                  round-robin send pick to the
                                                                  writeback lines
Replacement         +996.0, +1,028.6 ps    -143.6, -173.6 ps      ``u_lookup.d_cand_reg`` to the
                                                                  DRRIP selector
Maintenance walker  -72.3, +76.7 ps        +107.0, +256.3 ps      ``request_line_reg`` to
                                                                  ``request_valid_reg``
Snoop filter        none in this build     -30.9, +118.4 ps       S1's line to the enable of a filter
                                                                  macro, bound by load
==================  =====================  =====================  ==================================

The mends of the set waiters' age in this release add two flops to the
non-inclusive slice (the stages that carry the held-back filter ways from S1
to decide) and none to the inclusive one. The worst paths of the table were
not traced cell by cell for the new filter-lock term and the slot's front
state, and the other failing endpoints were not read one by one. On the previous RTL the
same target gave -383.3 and -498.9 ps before buffering and -331.4 and
-194.6 ps after repair, with 7,542 and 7,885 flops a slice. The coherence
engine, the data array, the data buffer, the fabric, the memory ports, the
I/O bridge and the register block have no failing endpoint. Synthesis' own
estimate of the layout, which counts the buffers left to layout and the
clock tree, puts the worst path at +113.5 ps (inclusive) and +126.4 ps
(non-inclusive).

Synthesis moves by more than 100 ps between runs on equal logic. The RTL
that ``make -C formal equiv-rev`` proved equal to the one before it (the
shared decode unit of the action tables and the tidying that followed)
gave -497.9 and -645.0 ps before buffering and -420.1 and -486.8 ps after
repair, where the one before it had given -1,005.9, -995.3, -427.1 and
-322.4 ps. Differences between runs of a few tens of picoseconds therefore
say little about a change.

What was not run
----------------

* The snoop filter's columns are flops at ``SET_W = 5``, so no layout run
  places the filter's macros of the full size.
* Only slice 0 is laid out. The other slices differ in ``SLICE_ID`` alone.
* The fast corner's XOR2 and XNOR2 cells carry a non-unate timing group from
  A to Y that the slow library lacks, and the timer passes it by. Those arcs
  are timed at both corners with their unate groups.
* No sign-off DRC or LVS deck beyond the router's own check exists for ASAP7.
