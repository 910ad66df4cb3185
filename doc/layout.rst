Hauyne LLC layout
=================

``make pnr`` lays out one slice (``hyl_slice``, slice 0 of the inclusive
build) at reduced capacity on ASAP7 and signs it off at the 2.5 ns clock. The
full eight-slice design is only synthesized and timed (``make synth``). The
tools behind each step are listed under ``tools/``.

Reduced capacity
----------------

The layout run uses ``SET_W = 5``, which gives 32 sets of 16 ways (32 KiB)
in place of the 1,024 sets of a full slice. Everything else in the slice keeps
its full size: 32 tracker entries, eight writeback slots, the 48-slot line
buffer, the pipeline and the memory handler.

The size was picked by what the RAM wrappers build. Arrays of up to 4,096 bits
become flops, and larger ones become fakeram macros. At the full size a slice
needs over 200 macros, which no run of tens of minutes can place. With 32
sets, each tag column (8 x 48 bits) and each replacement row array fall under
the limit and become flops, while the data and check banks and the line buffer
still map to macros:

=====================  =====  ==============================================
Macro                  Count  Use
=====================  =====  ==============================================
``fakeram7_256x256``   4      Data banks, 256 rows of 256 bits
``fakeram7_256x32``    4      SECDED check bits of the data banks
``fakeregfile_64x64``  8      Line buffer, two halves of four 64-bit columns
=====================  =====  ==============================================

With 16 sets the check banks (128 x 32 bits) fall under the limit too, and
the slice grows to about 160,000 cells against 147,000 with 32 sets. Larger
sizes add flops until the tags move into macros at 512 sets, where the slice
already needs about 140 macros.

The slice has about 36,000 flops at this size. Roughly 25,000 of them hold
the tag columns, which are macros at the full size, so the flop count here
says nothing about the specification's limit of 8,000 flops a slice.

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

The reset is synchronous and is timed as data. There are no timing
exceptions. The slow corner is the platform's WC (SS cells, 0.63 V, 100 C)
and the fast corner is BC (FF cells, 0.77 V, 25 C). The macros have a single
Liberty view, which is used at both corners.

Flow
----

``make pnr`` runs these steps in order, and all output goes to
``build/pnr``:

1. Synthesis of the slice at the slow corner, flat, into ``synth/hyl_slice.v``.
2. The stock OpenROAD-flow-scripts from that netlist to a routed and filled
   design, with ``syn/config.mk`` (45% core utilization, placement density
   0.55, a 2 um macro halo).
3. ``syn/pnr_signoff.tcl`` on the final database with its extracted
   parasitics. It writes setup and hold slack at each corner, the count of
   signal nets without wires and the router's design rule check to
   ``signoff.txt``.
4. An equivalence check of the routed netlist (``6_final.v``) against the RTL.
5. ``tb_slice_reset`` on the synthesized and on the routed netlist, four-state
   from X, with the kit's cell models and the macro models. Reset is held for
   300 cycles with every valid input low, and every control output (valids,
   readies, ``m_ddat_req``, ``init_done``, ``evt`` and the error pulses) must
   be known on each of the 200 cycles that follow.

The target fails on any negative slack, unrouted net, rule violation,
failed proof or unknown control output, and on any figure that is missing
from ``signoff.txt``.

Results
-------

Measured by ``make pnr`` on two cores:

======================================  ======================================
Figure                                  Result
======================================  ======================================
Cells after synthesis                   147,377 (36,042 flops)
Cells after layout (no fill or taps)    173,934
Macros                                  16
Cell area                               38,608 um\ :sup:`2` (14,449 in macros)
Die                                     286.3 x 286.3 um, 48.5% utilized
Setup at WC: WNS, TNS, worst slack      0, 0, +133.7 ps
Hold at WC: WNS, TNS, worst slack       0, 0, +34.1 ps
Setup at BC: WNS, TNS, worst slack      0, 0, +870.5 ps
Hold at BC: WNS, TNS, worst slack       0, 0, +19.9 ps
Signal nets, unrouted                   176,633, 0
Design rule violations                  0
Equivalence, routed netlist and RTL     Equivalent
Reset from X, synthesized netlist       Every control output known
Reset from X, routed netlist            Every control output known
Run time of ``make pnr``                10 minutes (6.5 in the flow)
======================================  ======================================

The closest setup path at WC runs from the input ``s_udat_flit[5]`` to
``u_data_buffer.poison_reg[43]``, and the next is the output ``s_req_ready``
(161 ps). Hold was the larger repair, with about 14,300 hold buffers in all,
nearly all of them on input paths. The port delays count from the clock at
the pin, while the registers see it after the clock tree, about 465 ps later
at WC, so an input path with a 50 ps minimum delay needs padding to meet hold.
That padding is also why the worst setup path starts at an input. In the full
design the fabric's registers sit on the same tree, so these figures are
pessimistic for the inputs and optimistic for the outputs.

The equivalence check lets an unknown value of the RTL stand for any value
(``golden_x: dont_care``), and registers are matched by function, not by
name. The tracker reads its 40-entry arrays with indexes that can pass the
last entry (``hyl_tracker.v`` lines 278 to 332, 395 and 588), where the RTL
gives x and the netlist whatever its logic gives, and the check would
otherwise fail on those reads alone.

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

Measured by ``make synth`` on the RTL of commit 2019d4f, first run:

=================================  ===============  ===============
Figure                             Inclusive        Non-inclusive
=================================  ===============  ===============
Worst slack                        -1,470.3 ps      -1,491.2 ps
Worst slack after fan-out repair   -1,691.3 ps      -1,684.4 ps
Total negative slack               -14,121,447 ps   -11,299,416 ps
Failing endpoints                  35,999           16,262
Flops per slice                    7,407            7,798
Flops in the design                88,290           91,418
Run time on a loaded machine       42 minutes       38 minutes
=================================  ===============  ===============

The clock is not met in either build. Most of the negative slack is in the
data array, whose write command registers and SECDED encoder drive the data
and check macros of all four banks without buffers. The worst stage is one full
adder cell that drives the write data pin of 16 check macros (87 fF), which
takes 2.7 ns on its own, so these paths are bound by load. The tag pipeline's
line compares in S1 and S2 feed the bank reservations in the same cycle
through 51 to 56 cells, and the tracker's entry state and queue positions are
updated from the write stage's entry number or the fabric's snoop response
register through 35 to 41 cells. Those paths are bound by logic depth. The
following table gives the worst endpoint of each failing unit.

==================  ===========  ===============  =====================================
Unit                Inclusive    Non-inclusive    Worst path (start to end)
==================  ===========  ===============  =====================================
Data array          -1,470.3 ps  -1,491.2 ps      ``wr_a_beat_reg`` to the check macros'
                                                  write data
Tag pipeline        -474.1 ps    -430.5 ps        ``s1_line_reg`` or ``s2_line_reg`` to
                                                  ``u_arb.bank_res_reg``
Tracker             -291.1 ps    -503.2 ps        ``u_tag_pipe.w_id_reg`` to
                                                  ``u_entry.pos_reg`` (inclusive), the
                                                  fabric's ``u_srsp_up.flit_reg`` to
                                                  ``u_entry.state_reg`` (non-inclusive)
Memory handler      +34.3 ps     -300.7 ps        ``u_read_queue.rd_ptr_reg`` to
                                                  ``rd_count_reg``
Fabric              +4.7 ps      -42.3 ps         a tracker entry's ``commit_pend_reg``
                                                  to ``u_drsp_down.credit_reg``
Replacement         +416.2 ps    -16.4 ps         ``u_tag_pipe.d_cand_reg`` to
                                                  ``u_repl.selector_reg``
==================  ===========  ===============  =====================================

The inclusive build's second run, with fan-out repair, gives a worst slack
of -1,691.3 ps and a total negative slack of -15,965,580 ps. Buffering helps
the paths between registers, but the tag pipeline's reservation update
(-232.2 ps) and the tracker's queue positions (-189.6 ps after 43 cells) stay
late, which confirms that they are bound by logic depth. Every other unit
gains. The nets into macro pins get worse instead. The data array
ends at -1,691.3 ps, and the tag pipeline's worst becomes its initialization
counter, which drives the write data of all 64 tag macros (-323.0 ps, 21,901
failing endpoints). Synthesis leaves those nets over the transition limit, so
they need a register or a split driver in the RTL, or buffering in layout.
The non-inclusive build's repair run behaves the same way (-1,684.4 ps,
with the tag pipeline at -346.2 ps, the tracker at -240.9 ps, the memory
handler at -123.2 ps and the fabric at -14.6 ps still late).

The I/O bridge (+205.0 ps and +144.1 ps), the snoop filter, the coherence
engine, the data buffer, the memory ports and the register block have no
failing endpoint. Synthesis' own estimate of the layout, which counts the
buffers left to layout and the clock tree, puts the worst path at +101.7 ps
(inclusive) and +84.5 ps (non-inclusive), in the tag pipeline's reservation
update.

What was not run
----------------

* No top-level test runs on a synthesized netlist. The top-level testbench
  reads the slices' commit event and calls the data arrays' bit-flip task
  through the hierarchy, and neither survives synthesis. The reset check above
  covers the slice alone.
* The non-inclusive build is not laid out. Its tags are 12 bits narrower, and
  ``hyl_slice`` does not hold the snoop filter of that build yet.
* Only slice 0 is laid out. The other slices differ in ``SLICE_ID`` alone.
* The fast corner's XOR2 and XNOR2 cells carry a non-unate timing group from
  A to Y that the slow library lacks, and the timer passes it by. Those arcs
  are timed at both corners with their unate groups.
* No sign-off DRC or LVS deck beyond the router's own check exists for ASAP7.
