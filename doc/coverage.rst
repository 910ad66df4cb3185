Coverage
========

Line and branch coverage of the RTL is measured in Verilator, because the
simulator used by ``make test`` counts none. ``make coverage`` runs
``dv/coverage.py``, which builds every unit testbench and ``tb_top`` in both
builds with ``--coverage-line`` (which counts ``if``, ``else``, ``case`` and
``?:`` arms as branch points) and ``--coverage-user`` (the cover statements
of ``dv/tb/hyl_cover.sv``). It then runs every unit test and every test of
``dv/tests/tests.list`` that the release notes do not list under Known issues,
exactly as listed, merges the data with ``verilator_coverage`` and writes
annotated sources to ``build/cov/annotated``.

A line or branch is counted once per source point, merged over instances,
parameter sets and both builds, so a branch taken in any slice counts. Every
RTL file with points must reach 90% of its lines and 90% of its branches on
its own. Files whose logic is only continuous assignments and instances
(``hyl_slice``, ``hyl_llc_top``) have no points and are listed as such.

Running it
----------

The benches are compiled at ``-O1`` in 48 output groups, except the
testbench module's own C++ class of ``tb_top`` and every bench's set-up
files (the ones Verilator names ``__Slow``), which are compiled at ``-O0``
because they take most of the build time at ``-O1`` and little of the run
time. In a unit bench the set-up holds every coverage point in one file,
which took over half an hour at ``-O1`` and about a minute at ``-O0``. The C
reference model is compiled as C++ here. Only the RTL and the cover module
are measured, so the testbench, the checkers and the unit benches are built
with line coverage off (a Verilator control file written into the build
folder). This leaves every RTL and cover point in place and takes the
testbench's counters out of ``tb_top``. Verilator writes the C++ and exits
before ``make`` compiles it, because a build that Verilator runs itself
keeps the front end's 2 GB of ``tb_top`` resident to the end. That split is
how the ``tb_top`` builds of the last run were compiled (see Results).

The two ``tb_top`` builds start first and share the jobs, once 6.5 GiB per
build is available, because each peaks at about 5 GB. The unit benches are
built and run beside them, one job each. The script waits for that
memory for up to the build time-out and prints what is available every
minute. The top-level tests then use all the jobs. ``make coverage`` gives
the script every core (``COVERAGE_JOBS``), and it needs the machine to
itself: on eight cores shared with a layout run and the regression, with
four jobs, neither ``tb_top`` build finished within 90 minutes.

The run fails, with one ``FAIL`` line per reason, when:

- a build fails or times out (150 minutes), or a test fails or times out
  (40 minutes), because its data is then lost;
- the memory for the ``tb_top`` builds never comes free within the build
  time-out;
- an RTL file is below 90% of its lines or of its branches, or the total is;
- an RTL file has no data, because no build that read it finished a test;
- a cover point is never hit, or missing from the data;
- an exclusion is stale or matches no coverage point;
- only some tests were chosen (``--tests``) or only the report was made
  (``--report-only``).

It prints the wall time and the peak resident memory of all its processes
together, sampled every five seconds. Run times of each test are kept in
``build/cov/durations.txt``, so the next run starts the longest tests first.

Exclusions
----------

``dv/coverage_exclusions.txt`` names a line or range, the text of its first
line and the reason. An entry that drifts with an edit fails the run rather
than excluding the wrong code. Two kinds of code are excluded: constant
functions, which run during elaboration and never in a test, and the
``default`` arms of case statements whose selector can only hold the named
values. Each line of such an arm is its own entry.

=================================  =========  ===============================================
File                               Lines      Code
=================================  =========  ===============================================
``include/hyl_sram_macros.vh``     10-127     Macro choice and tiling of the RAM wrappers
``common/hyl_secded_enc.v``        14-39      Hsiao check matrix
``common/hyl_secded_dec.v``        18-43      Check matrix of the decoder
``slice/hyl_presence.v``           51         ``default`` of the mode, which both users
                                              drive only with the six ``HYL_PMODE_`` values
``slice/hyl_maint_walker.v``       276, 277   ``default`` of the two-bit walker state,
                                              which has four named states
``io/hyl_io_write.v``              491, 492   ``default`` of a slot state, which is only
                                              ever one of the seven named states
=================================  =========  ===============================================

The macro table lives in ``hyl_sram_macros.vh``, which both RAM wrappers
include, so it is counted and excluded there.

Results
-------

On the RTL of this release, ``make coverage`` ran once, with four jobs on a
machine shared with ``make pnr`` and ``make regress``, and failed: both
``tb_top`` builds reached the 90-minute build time-out of that run while
their C++ was still being compiled. Its 13 unit benches built and passed.
Three earlier starts on the same RTL were stopped when a unit bench failed
in Verilator only, and the testbench was fixed each time: the tag arbiter
checker's class grant, a wire inside a generate loop, is sampled by
Verilator's ``$past`` from its first copy only; the tracker bench's reach
check of a cancel meeting a give-back depends on the random streams; and
the alignment bench waited on an automatic counter of forked lanes. The
figures below are those of the earlier RTL.

``make coverage`` was last run on the RTL before the action tables' shared
decode unit and the two waiting-order fixes, in parts, because its two
``tb_top`` builds take most of an hour each on a shared machine. The unit
benches were built and run by the script itself (13.6 minutes on two jobs).
Each ``tb_top`` build was made with the script's Verilator command plus
``--inline-mult 1``, which did not change how much Verilator inlines (every
module still lands in the testbench's class, 412 MB of C++ for the inclusive
build), and then compiled by ``make`` with the script's ``-O0`` rule for
that class. The front ends took 13 and 36 minutes and the C++ 32 and 37
minutes, on a machine shared with synthesis and the test runs. The script
then ran the inclusive tests (3 jobs, about 25 minutes) and the
non-inclusive tests (5 jobs, 28.6 minutes) on those builds with
``--no-build``, and merged all the data with ``--report-only``. Each part
reports the options it was given as a failure, and the merged report has no
other failure.

The testbench in those builds is that of the test suite before
``t_order_set_wb_leave`` and ``t_order_noninc_wb_fill`` were added, so
``t_order_set_wb_leave/noninc``, the one run of the two that passes, was
not run. The three runs listed as known issues were not run either. All
other 203 runs passed in Verilator: the ten unit tests and 97 inclusive and
96 non-inclusive top-level runs.

Every RTL file with points reaches 90% of its lines and of its branches,
and all 46 cover points are hit. The only file under 100% is
``hyl_filter_actions``, which misses three pieces of code, all of the
non-inclusive build:

- a maintenance pass that is not the head of its line's list, which would
  do nothing;
- an Upgrade that the filter answers with Comp and grant E, on the path
  where the requester's filter entry is read as owned;
- an entry that must park while it holds an LLC way, which first gives the
  way back with a SNOOP action of no snoops and comes back to decide.

``t_cover_noninc`` was written for the first two after the previous
release's run and does not reach them. No test has been written for them
since.

===============================  =================  =================  ========
Unit                             Lines              Branches           Excluded
===============================  =================  =================  ========
``common/hyl_fifo.v``            24/24 (100.0%)     14/14 (100.0%)     0
``common/hyl_rr_arb.v``          22/22 (100.0%)     12/12 (100.0%)     0
``fabric/hyl_fabric_ingress.v``  13/13 (100.0%)     8/8 (100.0%)       0
``fabric/hyl_fabric_up.v``       21/21 (100.0%)     8/8 (100.0%)       0
``fabric/hyl_fabric_down.v``     22/22 (100.0%)     12/12 (100.0%)     0
``fabric/hyl_fabric_match.v``    44/44 (100.0%)     12/12 (100.0%)     0
``fabric/hyl_fabric_ddat.v``     39/39 (100.0%)     8/8 (100.0%)       0
``fabric/hyl_fabric.v``          20/20 (100.0%)     4/4 (100.0%)       0
``common/hyl_sram_sp.v``         23/23 (100.0%)     8/8 (100.0%)       0
``common/hyl_sram_1r1w.v``       15/15 (100.0%)     4/4 (100.0%)       0
``common/hyl_secded_enc.v``      none               none               18
``common/hyl_secded_dec.v``      none               none               18
``slice/hyl_repl.v``             48/48 (100.0%)     40/40 (100.0%)     0
``slice/hyl_data_array.v``       79/79 (100.0%)     22/22 (100.0%)     0
``slice/hyl_data_buffer.v``      50/50 (100.0%)     42/42 (100.0%)     0
``slice/hyl_presence.v``         24/24 (100.0%)     2/2 (100.0%)       1
``slice/hyl_filter_actions.v``   492/504 (97.6%)    119/122 (97.5%)    0
``slice/hyl_coh_engine.v``       324/324 (100.0%)   70/70 (100.0%)     0
``slice/hyl_tag_arb.v``          63/63 (100.0%)     24/24 (100.0%)     0
``slice/hyl_filter_ctl.v``       21/21 (100.0%)     10/10 (100.0%)     0
``slice/hyl_victim_writer.v``    28/28 (100.0%)     14/14 (100.0%)     0
``slice/hyl_maint_walker.v``     131/131 (100.0%)   38/38 (100.0%)     2
``slice/hyl_filter_pipe.v``      57/57 (100.0%)     18/18 (100.0%)     0
``slice/hyl_snoop_filter.v``     69/69 (100.0%)     28/28 (100.0%)     0
``slice/hyl_tag_front.v``        20/20 (100.0%)     8/8 (100.0%)       0
``slice/hyl_tag_lookup.v``       73/73 (100.0%)     30/30 (100.0%)     0
``slice/hyl_tag_write.v``        86/86 (100.0%)     20/20 (100.0%)     0
``slice/hyl_tag_pipe.v``         none               none               0
``slice/hyl_tracker_entry.v``    338/338 (100.0%)   116/116 (100.0%)   0
``slice/hyl_tracker_lists.v``    36/36 (100.0%)     16/16 (100.0%)     0
``slice/hyl_tracker_send.v``     87/87 (100.0%)     48/48 (100.0%)     0
``slice/hyl_tracker.v``          148/148 (100.0%)   104/104 (100.0%)   0
``slice/hyl_slice_pipe.v``       none               none               0
``slice/hyl_slice.v``            1/1 (100.0%)       2/2 (100.0%)       0
``mem/hyl_mem_handler.v``        120/120 (100.0%)   48/48 (100.0%)     0
``mem/hyl_axi_mem_port.v``       40/40 (100.0%)     20/20 (100.0%)     0
``cfg/hyl_apb_regs.v``           184/184 (100.0%)   100/100 (100.0%)   0
``io/hyl_io_burst_decode.v``     1/1 (100.0%)       2/2 (100.0%)       0
``io/hyl_io_addr_next.v``        none               none               0
``io/hyl_io_credit.v``           11/11 (100.0%)     4/4 (100.0%)       0
``io/hyl_io_order.v``            33/33 (100.0%)     12/12 (100.0%)     0
``io/hyl_io_bursts.v``           54/54 (100.0%)     28/28 (100.0%)     0
``io/hyl_io_wfill.v``            48/48 (100.0%)     20/20 (100.0%)     0
``io/hyl_io_write.v``            109/109 (100.0%)   56/56 (100.0%)     2
``io/hyl_io_read.v``             97/97 (100.0%)     40/40 (100.0%)     0
``io/hyl_io_bridge.v``           28/28 (100.0%)     14/14 (100.0%)     0
``top/hyl_llc_top.v``            none               none               0
``include/hyl_onehot.vh``        13/13 (100.0%)     2/2 (100.0%)       0
``include/hyl_sram_macros.vh``   none               none               93
``include/hyl_tag_fields.vh``    30/30 (100.0%)     6/6 (100.0%)       0
total                            3186/3198 (99.6%)  1213/1216 (99.8%)  134
===============================  =================  =================  ========

Cover points
------------

``dv/tb/hyl_cover.sv`` is bound into every ``hyl_slice``. The transaction
and snoop rows read only the slice's ports and the verification hooks of the
Hauyne LLC interface specification (Verification hooks), and classify every
transaction when its entry retires. The presence before a transaction is
taken from the previous commit of its line, with holders removed when they
answer a back-invalidation.

The parking points are white-box, because the hooks show neither why an
entry parks nor how full the writeback buffer is. The bind connects them to
these signals of the slice:

=====================  ====================================  =================================
Cover input            Slice signal                          Use
=====================  ====================================  =================================
``pass_parked``        ``u_tracker.w_parked``                A pass ends in PARK
``pass_retry``         ``u_tracker.w_final_retry``           It goes back to arbitration
``pass_reason``        ``u_tracker.w_final_reason``          SET, WB or SNPQ
``pass_id``            ``u_tracker.w_id``                    Entry of the pass
``set_waiters``        ``u_tracker.req_set_member``          Entries waiting on a set
``decide_candidates``  ``u_pipe.u_tag_pipe.repl_cand``      Allowed and unlocked ways
``wake_update``        ``wake_update``                       Mask write or filter wake
``wb_free``            ``u_mem_handler.wb_free``             Free writeback buffer entries
=====================  ====================================  =================================

A pass sees wake events from S1 to its write stage, four cycles in all, so a
retried pass is called a mask-write race when a class mask write fell in
those cycles, and a release race when no wake update did (the retry then came
from a way holder of its set retiring). An entry counts as parked with every
allowed way locked when its pass found no candidate way at the decide stage
and parked on its set. It stays so until it leaves the set queue.

The three proxies of the earlier run are gone. ``c_wake_race_read_slot``
(a park near the freeing of the 28th read slot) has no counterpart, because
entries no longer park on the memory read limit: reads wait in the tracker's
read queue. ``c_wake_race_mask_write`` now counts real retries, and
``c_mask_write_while_parked`` is replaced by ``c_mask_write_all_locked``.

The counts below are from that run, summed over the eight
slices and the runs of each build.

===========================  ===========================================================  ======  ======
Cover point                  Meaning                                                      inc     noninc
===========================  ===========================================================  ======  ======
``c_rs_none_e``              ReadShared, no other holder, grant E                         222466  302914
``c_rs_owner_f``             ReadShared, exclusive owner keeps a copy, grant F            15646   18962
``c_rs_owner_e``             ReadShared, exclusive owner ends in I, grant E               5847    6518
``c_rs_forwarder_f``         ReadShared, sharers with the forwarder, grant F              17304   21547
``c_rs_no_forwarder_f``      ReadShared, sharers without a forwarder, grant F             683     853
``c_ru_none_e``              ReadUnique, no other holder, grant E                         80061   121300
``c_ru_owner_m``             ReadUnique, dirty owner, grant M                             9144    10886
``c_ru_owner_e``             ReadUnique, clean owner, grant E                             1597    1875
``c_ru_sharers_e``           ReadUnique, sharers, grant E                                 10397   12870
``c_upgrade_set_comp``       Upgrade with the requester's bit set, Comp                   2607    3162
``c_upgrade_clear_e``        Upgrade with the bit clear, data with E                      378     429
``c_upgrade_clear_m``        Upgrade with the bit clear, data with M                      900     1095
``c_wb_owner``               WriteBack by the exclusive owner                             89813   128039
``c_wb_not_owner``           WriteBack by a core that is not the owner                    2917    3798
``c_evict_clean``            EvictClean                                                   36507   37648
``c_rs_err``                 ReadShared answered with err                                 61      66
``c_ru_err``                 ReadUnique answered with err                                 21      16
``c_snp_shared_dirty_s``     SnpShared, dirty data, final S                               13171   16216
``c_snp_shared_clean_s``     SnpShared, clean data, final S                               15485   18403
``c_snp_shared_none_s``      SnpShared, no data, final S                                  3       4
``c_snp_shared_none_i``      SnpShared, no data, final I                                  8582    10555
``c_snp_shared_dirty_i``     SnpShared, dirty data, final I (writeback buffer)            1578    1878
``c_snp_unique_dirty_i``     SnpUnique, dirty data, final I                               10050   11987
``c_snp_unique_clean_i``     SnpUnique, clean data, final I                               9169    10846
``c_snp_unique_none_i``      SnpUnique, no data, final I                                  2772    3763
``c_snp_inv_dirty_i``        SnpInv, dirty data, final I                                  2803    6088
``c_snp_inv_none_i``         SnpInv, no data, final I                                     31284   39068
``c_snp_once_dirty_keep``    SnpOnce, dirty data, unchanged                               2869    3643
``c_snp_once_none_keep``     SnpOnce, no data, unchanged                                  448     505
``c_snp_once_none_i``        SnpOnce, no data, final I                                    640     1251
``c_park``                   An entry parked (the PARK event)                             4255    7075
``c_park_set``               An entry parks on its set                                    3602    5817
``c_park_wb``                An entry parks for a writeback buffer entry                  157     601
``c_park_snpq``              An entry parks for room in the snoop queue                   106     115
``c_wake_race_release``      A pass about to park retries after a way holder retired      321     425
``c_wake_race_mask_write``   A pass about to park retries after a class mask write        69      79
``c_wb_buffer_full``         All 8 writeback buffer entries in use                        10970   23835
``c_backinv_dirty``          Back-invalidation answered with dirty data                   1033    3842
``c_read_err_with_victim``   Memory read error on a miss whose victim had holders         34      26
``c_ecc_single``             Single-bit ECC error corrected                               32      32
``c_ecc_double``             Uncorrectable ECC error logged                               16      16
``c_mask_write_all_locked``  Class mask write while an entry waits with every way locked  425     441
``c_tracker_full``           All 32 tracker entries in use                                135751  176139
``c_read_slots_full``        All 28 memory read slots in use                              5974    5910
``c_pending_writes_full``    All 24 pending writes in use                                 8602    2694
``c_read_after_write_wait``  Read of a line issued after its pending write's response     388     492
===========================  ===========================================================  ======  ======

All 46 cover points were hit. ``c_park_snpq``, the one point that the
previous release's run missed, is reached by ``t_cover_noninc``, which holds
the snoops of cores 0 to 3 while cores 4 to 7 send ReadUnique requests to 64
lines of one slice that those cores share, so the next pass that needs a
snoop job must park until room frees.
