Coverage
========

Line and branch coverage of the RTL is measured in Verilator, because the
simulator used by ``make test`` counts none. ``make coverage`` runs
``dv/coverage.py``, which builds every unit testbench and ``tb_top`` in both
builds with ``--coverage-line`` (which counts ``if``, ``else``, ``case`` and
``?:`` arms as branch points) and ``--coverage-user`` (the cover statements).
It then runs every unit test and every test of ``dv/tests/tests.list`` that
the README does not list under Known issues, merges the data with
``verilator_coverage`` and writes annotated sources to
``build/cov/annotated``. The run fails when a build or test fails, when the
total line or branch coverage is below 90%, when a cover point is never hit,
or when an exclusion no longer matches its line.

A line or branch is counted once per source point, merged over instances,
parameter sets and both builds, so a branch taken in any slice counts. Files
whose logic is only continuous assignments and instances (``hyl_slice``,
``hyl_llc_top``) have no points. Exclusions are listed with their reasons in
``dv/coverage_exclusions.txt``. Each entry names a line or range and the text
of its first line, so an entry that drifts with an edit fails the run rather
than excluding the wrong code. At present only constant functions are
excluded, since they run during elaboration and never in a test.

Results
-------

The table below was measured by ``dv/coverage.py`` (the script behind
``make coverage``) on the working tree as it stood when the builds started.
That tree was still changing: the four new filter and victim files of the
slice (``hyl_filter_actions``, ``hyl_filter_ctl``, ``hyl_filter_pipe`` and
``hyl_victim_writer``) were added to the file list after the builds, so they
were not measured, and the run now reports them as missing from the builds.

Of 79 tests, 38 passed (all 7 unit tests and 31 top-level runs) and 41
failed. A failing run stops at ``$stop`` before Verilator writes its data, so
the coverage of those runs is lost and the figures below come from the
passing runs only. Most failures are in the non-inclusive build (a WriteBack
from the owner leaves the LLC dirty bit clear), in the I/O tests (IoRead is
answered with SnpUnique and grant E) and in ``t_apb_regs``. The failures by
themselves make the run fail.

===============================  =================  ================  ========
Unit                             Lines              Branches          Excluded
===============================  =================  ================  ========
``common/hyl_fifo.v``            24/24 (100.0%)     14/14 (100.0%)    0
``common/hyl_rr_arb.v``          10/10 (100.0%)     6/6 (100.0%)      0
``fabric/hyl_fabric_ingress.v``  13/13 (100.0%)     8/8 (100.0%)      0
``fabric/hyl_fabric_up.v``       21/21 (100.0%)     8/8 (100.0%)      0
``fabric/hyl_fabric_down.v``     22/22 (100.0%)     12/12 (100.0%)    0
``fabric/hyl_fabric_match.v``    28/28 (100.0%)     6/6 (100.0%)      0
``fabric/hyl_fabric_ddat.v``     39/39 (100.0%)     8/8 (100.0%)      0
``fabric/hyl_fabric.v``          20/20 (100.0%)     4/4 (100.0%)      0
``common/hyl_sram_sp.v``         20/23 (87.0%)      8/8 (100.0%)      75
``common/hyl_sram_1r1w.v``       3/15 (20.0%)       2/4 (50.0%)       39
``common/hyl_secded_enc.v``      none               none              18
``common/hyl_secded_dec.v``      none               none              18
``slice/hyl_repl.v``             44/46 (95.7%)      34/34 (100.0%)    0
``slice/hyl_data_array.v``       72/72 (100.0%)     20/20 (100.0%)    0
``slice/hyl_data_buffer.v``      35/35 (100.0%)     30/30 (100.0%)    0
``slice/hyl_presence.v``         21/22 (95.5%)      2/2 (100.0%)      0
``slice/hyl_coh_engine.v``       203/203 (100.0%)   52/52 (100.0%)    0
``slice/hyl_tag_arb.v``          61/61 (100.0%)     26/26 (100.0%)    0
``slice/hyl_snoop_filter.v``     69/69 (100.0%)     28/28 (100.0%)    0
``slice/hyl_tag_pipe.v``         180/180 (100.0%)   48/48 (100.0%)    0
``slice/hyl_tracker_entry.v``    304/304 (100.0%)   96/96 (100.0%)    0
``slice/hyl_tracker.v``          202/202 (100.0%)   120/120 (100.0%)  0
``slice/hyl_slice.v``            none               none              0
``mem/hyl_mem_handler.v``        96/96 (100.0%)     38/38 (100.0%)    0
``mem/hyl_axi_mem_port.v``       18/18 (100.0%)     6/6 (100.0%)      0
``cfg/hyl_apb_regs.v``           107/111 (96.4%)    54/58 (93.1%)     0
``io/hyl_io_burst_decode.v``     1/1 (100.0%)       2/2 (100.0%)      0
``io/hyl_io_addr_next.v``        none               none              0
``io/hyl_io_credit.v``           11/11 (100.0%)     4/4 (100.0%)      0
``io/hyl_io_order.v``            33/33 (100.0%)     12/12 (100.0%)    0
``io/hyl_io_bursts.v``           54/54 (100.0%)     28/28 (100.0%)    0
``io/hyl_io_wfill.v``            48/48 (100.0%)     20/20 (100.0%)    0
``io/hyl_io_write.v``            109/111 (98.2%)    56/56 (100.0%)    0
``io/hyl_io_read.v``             97/97 (100.0%)     40/40 (100.0%)    0
``io/hyl_io_bridge.v``           28/28 (100.0%)     14/14 (100.0%)    0
``top/hyl_llc_top.v``            none               none              0
total                            1993/2017 (98.8%)  806/812 (99.3%)   150
===============================  =================  ================  ========

Both totals are above the 90% target. The least covered files are the RAM
wrappers. In ``hyl_sram_1r1w`` only the ``tb_flip`` hook is missed, because no
test flips a bit of a two-port RAM. In ``hyl_sram_sp`` the flop-array branch
of ``tb_flip`` is missed, because the ECC tests flip bits in the data array,
which is built from macros. A test that flips a bit of a flop-based RAM would
reach both. The other misses are the defaults of case statements in
``hyl_repl``, ``hyl_presence`` and ``hyl_io_write``, and the I/O mask and
replacement mode registers of ``hyl_apb_regs``, which ``t_apb_regs`` would
reach once it passes. The defaults were not excluded, because nobody has yet
checked that every one of those cases is full.

Cover points
------------

``dv/tb/hyl_cover.sv`` is bound into every ``hyl_slice``. It reads only the
slice's ports and the verification hooks of the Hauyne LLC interface
specification (Verification hooks), and classifies every transaction when its
entry retires. The presence before a transaction is taken from the previous
commit of its line, with holders removed when they answer a
back-invalidation. The counts below are summed over the eight slices and the
passing runs of each build.

=============================  ========================================================  =======  ======
Cover point                    Meaning                                                   inc      noninc
=============================  ========================================================  =======  ======
``c_rs_none_e``                ReadShared, no other holder, grant E                      60755    40979
``c_rs_owner_f``               ReadShared, exclusive owner keeps a copy, grant F         1356     0
``c_rs_owner_e``               ReadShared, exclusive owner ends in I, grant E            889      0
``c_rs_forwarder_f``           ReadShared, sharers with the forwarder, grant F           1273     0
``c_rs_no_forwarder_f``        ReadShared, sharers without a forwarder, grant F          82       0
``c_ru_none_e``                ReadUnique, no other holder, grant E                      10888    0
``c_ru_owner_m``               ReadUnique, dirty owner, grant M                          709      0
``c_ru_owner_e``               ReadUnique, clean owner, grant E                          102      0
``c_ru_sharers_e``             ReadUnique, sharers, grant E                              823      0
``c_upgrade_set_comp``         Upgrade with the requester's bit set, Comp                353      0
``c_upgrade_clear_e``          Upgrade with the bit clear, data with E                   65       0
``c_upgrade_clear_m``          Upgrade with the bit clear, data with M                   123      0
``c_wb_owner``                 WriteBack by the exclusive owner                          21382    0
``c_wb_not_owner``             WriteBack by a core that is not the owner                 233      0
``c_evict_clean``              EvictClean                                                28466    24673
``c_rs_err``                   ReadShared answered with err                              40       16
``c_ru_err``                   ReadUnique answered with err                              24       0
``c_snp_shared_dirty_s``       SnpShared, dirty data, final S                            1057     0
``c_snp_shared_clean_s``       SnpShared, clean data, final S                            1282     0
``c_snp_shared_none_s``        SnpShared, no data, final S                               3        0
``c_snp_shared_none_i``        SnpShared, no data, final I                               1042     0
``c_snp_shared_dirty_i``       SnpShared, dirty data, final I (writeback buffer)         142      0
``c_snp_unique_dirty_i``       SnpUnique, dirty data, final I                            831      0
``c_snp_unique_clean_i``       SnpUnique, clean data, final I                            745      0
``c_snp_unique_none_i``        SnpUnique, no data, final I                               194      0
``c_snp_inv_dirty_i``          SnpInv, dirty data, final I                               142      0
``c_snp_inv_none_i``           SnpInv, no data, final I                                  2569     0
``c_snp_once_dirty_keep``      SnpOnce, dirty data, unchanged                            4        0
``c_snp_once_none_keep``       SnpOnce, no data, unchanged                               3        0
``c_snp_once_none_i``          SnpOnce, no data, final I                                 5        0
``c_park``                     An entry parked (any reason)                              873      383
``c_wake_race_read_slot``      Park within 8 cycles of freeing the 28th read slot0        1
``c_wake_race_mask_write``     Park within 8 cycles of a class mask write                87       0
``c_backinv_dirty``            Back-invalidation answered with dirty data                141      0
``c_read_err_with_victim``     Memory read error on a miss whose victim had holders      10       0
``c_ecc_single``               Single-bit ECC error corrected                            32       32
``c_ecc_double``               Uncorrectable ECC error logged                            16       16
``c_mask_write_while_parked``  Class mask write while a request is parked                127      0
``c_tracker_full``             All 32 tracker entries in use                             17818    8229
``c_read_slots_full``          All 28 memory read slots in use                           5739     15
``c_pending_writes_full``      All 24 pending writes in use                              0        0
``c_read_after_write_wait``    Read of a line issued after its pending write's response  53       0
=============================  ========================================================  =======  ======

41 of the 42 cover points were hit. ``c_pending_writes_full`` was missed,
because no passing run keeps 24 memory writes open in one slice. A stream of
dirty victims against a memory that holds back its write responses would
reach it. ``t_stream_dirty`` comes closest, but it failed its bandwidth target
in this run, so its data is lost. The non-inclusive build hit few points, because most of its
runs failed.

Three points of the test plan cannot be told apart from the hooks and are not
measured. The park reasons (set, writeback buffer, snoop queue) show only as
the PARK event, and a full writeback buffer has no sign at the slice's ports,
because its entries are reserved inside the slice. A reason field on the
park event and the writeback buffer's occupancy would let ``hyl_cover``
count them. The two wake races and the mask write with all ways locked are
measured by proxies (a park close to a freed read slot or a mask write, and
a mask write while some request is parked), since the hooks do not show
which entry parked or why.
