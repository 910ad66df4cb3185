Coverage
========

Line and branch coverage of the RTL is measured in Verilator, because the
simulator used by ``make test`` counts none. ``make coverage`` runs
``dv/coverage.py``, which builds every unit testbench and ``tb_top`` in both
builds with ``--coverage-line`` (which counts ``if``, ``else``, ``case`` and
``?:`` arms as branch points) and ``--coverage-user`` (the cover statements
of ``dv/tb/hyl_cover.sv``). It then runs every unit test and every test of
``dv/tests/tests.list`` that the README does not list under Known issues,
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
testbench module's own C++ class of ``tb_top``, which is compiled at ``-O0``
because it takes most of the build time at ``-O1`` and little of the run
time. The C reference model is compiled as C++ here. Only the RTL and the
cover module are measured, so the testbench, the checkers and the unit
benches are built with line coverage off (a Verilator control file written
into the build folder). This leaves every RTL and cover point in place and
takes the testbench's counters out of ``tb_top``. Verilator writes the C++
and exits before ``make`` compiles it, because a build that Verilator runs
itself keeps the front end's 2 GB of ``tb_top`` resident to the end. That
split was tried on ``tb_repl`` alone. The run on the current RTL built
``tb_top`` the older way, with Verilator running the compile.

The unit benches are built and run first, one job each. The two ``tb_top``
builds then share the jobs, and they start only when 6.5 GiB per build is
available, because each peaks at about 5 GB. The script waits for that
memory for up to the build time-out and prints what is available every
minute. The top-level tests then use all the jobs. Use ``--jobs 3`` or
``--jobs 4`` on a shared machine.

The run fails, with one ``FAIL`` line per reason, when:

- a build fails or times out (90 minutes), or a test fails or times out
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
``slice/hyl_presence.v``           58         ``default`` of the mode, which both users
                                              drive only with the six ``MODE_`` values
``slice/hyl_maint_walker.v``       276, 277   ``default`` of the two-bit walker state,
                                              which has four named states
``io/hyl_io_write.v``              491, 492   ``default`` of a slot state, which is only
                                              ever one of the seven named states
=================================  =========  ===============================================

The macro table lives in ``hyl_sram_macros.vh``, which both RAM wrappers
include, so it is counted and excluded there.

Results
-------

A full ``make coverage`` (``COVERAGE_JOBS=4``) was started on the RTL of
commit ``92d7683`` with the script of commit ``886a662``. It chose all 194
tests: the ten unit tests and the 184 runs of ``dv/tests/tests.list`` (75
tests in both builds), since the README lists no test under Known issues.
The machine was shared with a layout run and a regression, at a load average
between 35 and 80. It ended while the two ``tb_top`` builds were still
compiling, about 80 minutes after it started, because its process was
stopped, and it was not started again for lack of time. This RTL therefore
has no line, branch or cover point figures. What the run measured before it
ended is this.

- The unit builds took 1.9 to 5.6 minutes each, and 11.6 for ``tb_fabric``.
- Seven of the ten unit tests passed. ``tb_fabric`` stopped at its checker's
  ``a_no_stale_grant`` (slice 7 granted to agent 6 on the request its go
  took, at 2965 ns), ``tb_tracker`` at its beat check (entry 32 noted beat 0
  that the slice did not take, cycle 124), and ``tb_io_bridge`` found 14
  read bursts waiting at most where it expects 16. All three pass in the
  simulator with seed 1. The fabric failure came from Verilator, which
  evaluated the ``|=>`` of that assertion with the first generate copy of
  its antecedent for every destination, so the checker now keeps its own
  flop of each destination's previous go. The tracker failure was a race in
  the bench, whose upstream ports followed its queues in the same edge, and
  the bench now drives them one time unit later. Both pass in Verilator and
  in the simulator with seed 1. The I/O bench's held-R phase now sends one aligned
  line per burst, because longer bursts fill the read ring before the burst
  limit. With that change it passes in Verilator with seeds 1 to 4 and gives
  every ``io/`` file with points 100% of its lines and branches on its own.
- The seven passing unit tests alone give ``hyl_repl``, ``hyl_data_array``,
  ``hyl_data_buffer``, ``hyl_maint_walker`` (with its two excluded lines),
  ``hyl_snoop_filter``, ``hyl_mem_handler`` and ``hyl_axi_mem_port`` 100%
  of their lines and branches, and ``hyl_apb_regs`` 163 of 184 lines (88.6%)
  and 83 of 100 branches (83.0%), before the top-level tests add theirs.
- The ``tb_top`` builds waited nine minutes for 13 GiB. Their front ends took
  25 minutes and 1.9 GB each, and wrote 406 MB (inclusive) and 473 MB
  (non-inclusive) of C++ in about 210 and 240 files. Verilator flattens the
  eight slices into the testbench's class, so all of it matches the ``-O0``
  rule. The largest file (53 MB) took 5.8 GB to compile, and the second
  build's copy of it was paused twice so that the two did not run the
  machine out of memory. After 35 minutes of C++, 109 of the 207 files of
  the inclusive build and 93 of the 235 of the other were compiled, at about
  40% of a core per compile.

The table below is the last complete run, made on the RTL of the previous
release with that release's tests, before the non-inclusive home pass, the
held completion pass, the I/O read limit and the split of the tracker, the
tag pipeline and the slice pipe. ``tb_apb_regs`` failed in Verilator in that
run, so the register block is measured there by the top-level tests alone.
The data of ``tb_data_array`` comes from a rebuild after its RAM flip case
was added.

===============================  =================  =================  ========
Unit                             Lines              Branches           Excluded
===============================  =================  =================  ========
``common/hyl_fifo.v``            24/24 (100.0%)     14/14 (100.0%)     0
``common/hyl_rr_arb.v``          22/22 (100.0%)     12/12 (100.0%)     0
``fabric/hyl_fabric_ingress.v``  13/13 (100.0%)     8/8 (100.0%)       0
``fabric/hyl_fabric_up.v``       21/21 (100.0%)     8/8 (100.0%)       0
``fabric/hyl_fabric_down.v``     22/22 (100.0%)     12/12 (100.0%)     0
``fabric/hyl_fabric_match.v``    40/40 (100.0%)     10/10 (100.0%)     0
``fabric/hyl_fabric_ddat.v``     39/39 (100.0%)     8/8 (100.0%)       0
``fabric/hyl_fabric.v``          20/20 (100.0%)     4/4 (100.0%)       0
``common/hyl_sram_sp.v``         23/23 (100.0%)     8/8 (100.0%)       0
``common/hyl_sram_1r1w.v``       15/15 (100.0%)     4/4 (100.0%)       0
``common/hyl_secded_enc.v``      none               none               18
``common/hyl_secded_dec.v``      none               none               18
``slice/hyl_repl.v``             48/48 (100.0%)     40/40 (100.0%)     0
``slice/hyl_data_array.v``       79/79 (100.0%)     22/22 (100.0%)     0
``slice/hyl_data_buffer.v``      50/50 (100.0%)     42/42 (100.0%)     0
``slice/hyl_presence.v``         24/25 (96.0%)      2/2 (100.0%)       0
``slice/hyl_filter_actions.v``   475/485 (97.9%)    114/118 (96.6%)    0
``slice/hyl_coh_engine.v``       325/325 (100.0%)   70/70 (100.0%)     0
``slice/hyl_tag_arb.v``          70/70 (100.0%)     28/28 (100.0%)     0
``slice/hyl_filter_ctl.v``       21/21 (100.0%)     10/10 (100.0%)     0
``slice/hyl_victim_writer.v``    28/28 (100.0%)     13/14 (92.9%)      0
``slice/hyl_maint_walker.v``     111/113 (98.2%)    38/38 (100.0%)     0
``slice/hyl_filter_pipe.v``      57/57 (100.0%)     18/18 (100.0%)     0
``slice/hyl_snoop_filter.v``     69/69 (100.0%)     28/28 (100.0%)     0
``slice/hyl_tag_pipe.v``         214/214 (100.0%)   64/64 (100.0%)     0
``slice/hyl_tracker_entry.v``    325/325 (100.0%)   108/108 (100.0%)   0
``slice/hyl_tracker.v``          237/237 (100.0%)   162/162 (100.0%)   0
``slice/hyl_slice.v``            none               none               0
``mem/hyl_mem_handler.v``        120/120 (100.0%)   48/48 (100.0%)     0
``mem/hyl_axi_mem_port.v``       40/40 (100.0%)     20/20 (100.0%)     0
``cfg/hyl_apb_regs.v``           184/184 (100.0%)   100/100 (100.0%)   0
``io/hyl_io_burst_decode.v``     1/1 (100.0%)       2/2 (100.0%)       0
``io/hyl_io_addr_next.v``        none               none               0
``io/hyl_io_credit.v``           11/11 (100.0%)     4/4 (100.0%)       0
``io/hyl_io_order.v``            33/33 (100.0%)     12/12 (100.0%)     0
``io/hyl_io_bursts.v``           54/54 (100.0%)     28/28 (100.0%)     0
``io/hyl_io_wfill.v``            48/48 (100.0%)     20/20 (100.0%)     0
``io/hyl_io_write.v``            109/111 (98.2%)    56/56 (100.0%)     0
``io/hyl_io_read.v``             97/97 (100.0%)     40/40 (100.0%)     0
``io/hyl_io_bridge.v``           28/28 (100.0%)     14/14 (100.0%)     0
``top/hyl_llc_top.v``            none               none               0
``include/hyl_sram_macros.vh``   none               none               93
total                            3097/3112 (99.5%)  1191/1196 (99.6%)  129
===============================  =================  =================  ========

Every file with points was above 90% in lines and in branches. Of the
misses of that run, the ``default`` arms of ``hyl_presence``,
``hyl_maint_walker`` and ``hyl_io_write`` are now excluded. The others were
``hyl_filter_actions`` code of the non-inclusive build (a maintenance pass
that is not its line's head or meets a locked way, an Upgrade answered with
Comp, and an I/O write to a line with other filter holders that finds
neither a hit nor a victim way) and one branch of ``hyl_victim_writer``.
``t_cover_noninc`` was written for the ``hyl_filter_actions`` cases and for
``c_park_snpq`` after that run.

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

The counts below are from the last complete run (previous release RTL),
summed over the eight slices and the passing runs of each build.

===========================  ===========================================================  ======  ======
Cover point                  Meaning                                                      inc     noninc
===========================  ===========================================================  ======  ======
``c_rs_none_e``              ReadShared, no other holder, grant E                         201853  288516
``c_rs_owner_f``             ReadShared, exclusive owner keeps a copy, grant F            14698   17969
``c_rs_owner_e``             ReadShared, exclusive owner ends in I, grant E               4995    5086
``c_rs_forwarder_f``         ReadShared, sharers with the forwarder, grant F              16427   20116
``c_rs_no_forwarder_f``      ReadShared, sharers without a forwarder, grant F             640     764
``c_ru_none_e``              ReadUnique, no other holder, grant E                         78135   121293
``c_ru_owner_m``             ReadUnique, dirty owner, grant M                             8128    10099
``c_ru_owner_e``             ReadUnique, clean owner, grant E                             1369    1687
``c_ru_sharers_e``           ReadUnique, sharers, grant E                                 9728    12265
``c_upgrade_set_comp``       Upgrade with the requester's bit set, Comp                   2567    3104
``c_upgrade_clear_e``        Upgrade with the bit clear, data with E                      321     398
``c_upgrade_clear_m``        Upgrade with the bit clear, data with M                      854     1011
``c_wb_owner``               WriteBack by the exclusive owner                             87177   127276
``c_wb_not_owner``           WriteBack by a core that is not the owner                    2520    3343
``c_evict_clean``            EvictClean                                                   34251   35500
``c_rs_err``                 ReadShared answered with err                                 63      39
``c_ru_err``                 ReadUnique answered with err                                 30      27
``c_snp_shared_dirty_s``     SnpShared, dirty data, final S                               12533   15672
``c_snp_shared_clean_s``     SnpShared, clean data, final S                               14772   17319
``c_snp_shared_none_s``      SnpShared, no data, final S                                  3       4
``c_snp_shared_none_i``      SnpShared, no data, final I                                  7435    8507
``c_snp_shared_dirty_i``     SnpShared, dirty data, final I (writeback buffer)            1394    1688
``c_snp_unique_dirty_i``     SnpUnique, dirty data, final I                               8986    11114
``c_snp_unique_clean_i``     SnpUnique, clean data, final I                               8736    10544
``c_snp_unique_none_i``      SnpUnique, no data, final I                                  2288    3288
``c_snp_inv_dirty_i``        SnpInv, dirty data, final I                                  2521    5911
``c_snp_inv_none_i``         SnpInv, no data, final I                                     28714   36201
``c_snp_once_dirty_keep``    SnpOnce, dirty data, unchanged                               2788    3551
``c_snp_once_none_keep``     SnpOnce, no data, unchanged                                  403     537
``c_snp_once_none_i``        SnpOnce, no data, final I                                    582     1113
``c_park``                   An entry parked (the PARK event)                             1421    3157
``c_park_set``               An entry parks on its set                                    1240    2775
``c_park_wb``                An entry parks for a writeback buffer entry                  1       130
``c_park_snpq``              An entry parks for room in the snoop queue                   0       0
``c_wake_race_release``      A pass about to park retries after a way holder retired      162     211
``c_wake_race_mask_write``   A pass about to park retries after a class mask write        18      13
``c_wb_buffer_full``         All 8 writeback buffer entries in use                        1316    4562
``c_backinv_dirty``          Back-invalidation answered with dirty data                   822     3695
``c_read_err_with_victim``   Memory read error on a miss whose victim had holders         28      12
``c_ecc_single``             Single-bit ECC error corrected                               32      32
``c_ecc_double``             Uncorrectable ECC error logged                               16      16
``c_mask_write_all_locked``  Class mask write while an entry waits with every way locked  115     103
``c_tracker_full``           All 32 tracker entries in use                                102126  131907
``c_read_slots_full``        All 28 memory read slots in use                              5812    5737
``c_pending_writes_full``    All 24 pending writes in use                                 8806    2776
``c_read_after_write_wait``  Read of a line issued after its pending write's response     295     402
===========================  ===========================================================  ======  ======

45 of the 46 cover points were hit in that run. ``c_park_snpq`` was missed,
because no run filled the snoop job queue while a further pass needed it.
``t_cover_noninc`` now holds the snoops of cores 0 to 3 while cores 4 to 7
send ReadUnique requests to 64 lines of one slice that those cores share, so
the next pass that needs a snoop job must park until room frees.
