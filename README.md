# Hauyne LLC

Hauyne is the shared last-level cache and MESIF coherence home of an
eight-core tile. It holds 8 MiB in eight 1 MiB slices of 16-way sets with
64-byte lines and 48-bit physical addresses, keeps 32 transactions in flight
per slice, and reaches memory through two 512-bit AXI4 ports. The cores talk
to it over a credit-based link of our own, devices over a coherent 256-bit
AXI4 slave, and software over APB. One clock near 400 MHz runs everything.

```
      core 0 .. core 7                          AXI4 I/O master     APB
   req ursp srsp udat | ^ snp drsp ddat               |              |
                      v |                       +-----v------+       |
  +-------------------------------------------+ | I/O bridge |  +----v------+
  |                 hyl_fabric                |<+ (agent 8)  |  | APB regs  +--> irq
  | per-class ingress FIFOs and credits,      | +------------+  +-----------+
  | XOR-fold slice hash, round-robin per      |        masks, mode, ECC logs,
  | slice and class, iSLIP read-data match    |        event counters
  +--+----+----+----+----+----+----+----+-----+
     |    |    |    |    |    |    |    |
  +--v----v----v----v----v----v----v----v-----+
  | hyl_slice x 8                             |
  |  tracker (32 entries, line lists)         |
  |  tag pipeline, replacement (DRRIP)        |
  |  coherence engine, presence or filter     |
  |  data array (4 SECDED banks), buffer      |
  |  memory handler, writeback buffer         |
  +------+---------------------------+--------+
         | slices 0-3                | slices 4-7
  +------v-----------+        +------v-----------+
  | hyl_axi_mem_port |        | hyl_axi_mem_port |
  +------------------+        +------------------+
     AXI4 memory port 0          AXI4 memory port 1
```

## Release 1.0

This is release 1.0 of the block. Both builds implement the transactions,
ordering rules, registers and ports of the specification
(`doc/interface.rst`). The inclusive build keeps presence in the LLC tags,
and the non-inclusive build keeps it in a snoop filter of 1,024 sets of 12
ways per slice, so that the LLC may drop lines the cores still hold. The
ports and parameters are the same in both and are listed below. Every
figure in the results table names the make target that measured it.
Since the last full set of figures, pass arbitration takes two cycles (a
pre-select from registered state and the grant of a held candidate), the
tracker retires I/O writes and maintenance entries through a registered
round-robin pick, its senders toward the fabric and the memory handler pick
round-robin, the memory read completion is registered at the slice input,
the replacement candidates are registered as one mask, a pass that the
write stage holds back writes nothing, and a fill's first beat no longer
leaves the slice before its commit. `make lint`, `make test`, `make elab`,
`make mutants`, `make formal-quick`, `make formal`, `make model`,
`make synth` and `make gate-test` were run on this RTL. `make pnr`,
`make coverage` and `make regress` were not, and their rows give the
figures of an earlier RTL. What does not work, what misses its target and
what was not run on this RTL is listed under Known issues. The clock at
2.5 ns is missed in synthesis by 342 ps (inclusive) and 334 ps
(non-inclusive) after fan-out repair, while one slice at reduced capacity
met it after layout on an earlier RTL.

## Features

- Eight slices selected by an XOR fold of PA[47:6], 1,024 sets of 16 ways
  each, 64-byte lines, four data banks per slice with SECDED per 64 bits and
  correction in line.
- Two builds from one RTL with identical ports: inclusive, with the
  core-valid vector, exclusive bit and forwarder ID in every LLC tag (45 bits
  per line), and non-inclusive, with a 1,024 x 12 snoop filter per slice
  (42 bits per entry).
- MESIF home with F forwarding, silent eviction of S, F and E lines and
  fallback to the LLC or memory, dirty writebacks and clean-evict notices.
- 32 tracker entries and eight writeback slots per slice, per-line ordered
  lists, no NACK, parking with wake-up matched against passes in flight, and
  age order on contended ways and buffers. Read data, completions and
  writebacks leave in round-robin order among the entries.
- Tag pipeline over four tag banks with pass arbitration in two cycles (a
  pre-select and a grant) and four further stages, RRIP replacement (SRRIP,
  BRRIP, DRRIP with 32 leader sets per policy and a 10-bit selector), four
  class-of-service way masks that can change under traffic.
- Up to 28 memory reads per slice, an eight-entry writeback buffer and a
  24-entry pending-write list with read-after-write checks. In the
  non-inclusive build a miss reads memory while its filter victim is
  back-invalidated, unless the victim is outside the LLC, held exclusive,
  beside a dirty fill way.
- Coherent I/O port: an AXI4 slave that splits bursts into line operations.
  Reads snoop an exclusive owner with SnpOnce and never allocate. Writes
  invalidate every private copy before they become visible, keep per-ID
  order, merge partial lines with the newest data, and allocate into at most
  two ways per set given by the I/O mask.
- Maintenance: clean and flush by set and way or by physical address range,
  walked by every slice with up to four transactions in flight while core and
  I/O traffic go on, and reported done only after every memory write it
  caused has its response. A range smaller than a slice's 16,384 line places
  is walked by address, so a one-line flush takes about a hundred cycles. A
  waiting scan gets a pipeline pass within 16 cycles and a maintenance
  transaction takes the next free tracker entry, so a walk finishes within a
  stated bound under full traffic.
- APB registers for class and I/O masks, insertion mode, maintenance,
  interrupt, ECC logs and event counters, with a C header in
  `sw/hyl_llc_regs.h`.

## Builds, parameters and ports

The top level is `hyl_llc_top`. Both builds have the same ports.

| Parameter | Default | Meaning |
|---|---|---|
| `INCLUSIVE` | 1 | 1 builds the inclusive LLC, whose tags hold the core-valid vector; 0 builds the non-inclusive LLC with a snoop filter per slice |
| `SET_W` | 10 | Sets per slice as a power of two; the layout run uses 5 |

| Ports | Kind | Width | Use |
|---|---|---|---|
| `clk`, `rst` | input | 1 | One clock near 400 MHz, synchronous reset, active high |
| `s_core_req_*`, `s_core_ursp_*`, `s_core_srsp_*`, `s_core_udat_*` | valid and flit in, credit out, per core | flits of 53, 52, 13 and 267 bits | Requests, CompAck and other responses, snoop responses and data from the eight cores |
| `m_core_snp_*`, `m_core_drsp_*`, `m_core_ddat_*` | valid and flit out, credit in, per core | flits of 52, 17 and 274 bits | Snoops, completions and read data to the eight cores |
| `m_mem_*` | two AXI4 masters | 512-bit data, 48-bit address, 7-bit ID | Memory, port p serving slices 4p to 4p+3 |
| `s_io_*` | AXI4 slave | 256-bit data, 48-bit address, 8-bit ID | Coherent I/O |
| `s_apb_*` | APB slave | 12-bit address, 32-bit data | Registers (`sw/hyl_llc_regs.h`) |
| `irq` | output | 1 | Interrupt |

The flit layouts, credits, transactions, registers and every ordering rule
are in `doc/interface.rst`.

## Layout of the repository

| Folder | Contents |
|---|---|
| rtl/ | Verilog-2005 RTL, `rtl/hyl_llc.f` (synthesis) and `rtl/hyl_llc_sim.f` (simulation) |
| rtl/include/ | Shared widths, encodings and flit layouts |
| dv/ | Testbench, C reference model, bound checkers, unit tests, mutant scripts |
| doc/ | Specification (`interface.rst`), design, review table, models, layout |
| model/ | Murphi models of the protocol and the tag pipeline |
| formal/ | SymbiYosys proofs of the smaller units |
| syn/ | Timing constraints and the layout configuration |
| sw/ | Register header |
| tools/ | Commands of the simulator, synthesis, the router and the equivalence checker |

## Running

The test command is:

```
make lint test elab mutants formal-quick
```

`make lint` runs Verilator and slang on both builds, `make test` runs the unit
and top-level tests in the simulator (`TESTS="t_smoke tb_tracker"` picks
some), `make elab` checks both builds for latches, loops and undriven or
multiply driven nets in synthesis and that the netlist holds no
simulation-only code, `make mutants` applies every row of
`dv/mutants/mutants.tsv` to a copy of the RTL and runs the test named for
it, and `make formal-quick` runs the 28 proofs that decide in seconds.
The tests start longest first, in the order of the run times in
`dv/tests/durations.txt`, which `dv/run_tests.py` writes into its build
folder after every run. Each build and run has a wall-clock limit of
30 minutes, far above the longest test, and a hang is caught first by the
testbench's cycle watchdog.
Outside CI, `make regress` runs every random test on 50 seeds of 100,000
cycles in both builds, `make model` runs the Murphi models (it needs the
Debian package rumur), `make formal` all 37 proofs, five of them the
equivalence proofs of mutant rows, `make coverage` the line, branch and
cover-point run, `make synth` synthesizes the full design and reports slack
and flops by unit (about 14 GB, so never beside the test suite),
`make pnr PNR_BUILD=inc` or `noninc` lays out one slice at reduced capacity
(`make pnr-all` both), and `make gate-test` runs three top-level tests on a
synthesized netlist of the top at 32 sets. tools/README.rst says which tool
runs each step.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Unloaded read hit, request to first data beat | 18 cycles | 16 cycles, both builds | `make test` (t_hit_latency) |
| Uniform random read hits, eight cores, share of port bandwidth | 80% | 92.2%, both builds | `make test` (t_uniform_hits) |
| Uniform hits while a whole-cache clean runs | 80% | 91.9% inclusive, 92.0% non-inclusive | `make test` (t_maint_uniform_hits) |
| Streaming misses, clean victims, share of both memory ports | 85% | 94.0%, both builds | `make test` (t_stream_clean) |
| Streaming misses, dirty victims | 85% | 89.9% inclusive, 85.6% non-inclusive | `make test` (t_stream_dirty) |
| Uniform hits with every clean eviction noisy | 80% | 82.7%, both builds | `make test` (t_compack_class) |
| One slice sending hits to all eight cores, lines per cycle | none set (the test fails below 0.45) | 0.500, both builds | `make test` (t_ddat_fanout) |
| Hits at about half of the ports' bandwidth, first-beat latency | none set | mean 17.9 cycles inclusive and 18.0 non-inclusive, worst 42 and 44 | `make test` (t_ddat_latency) |
| One core fed by every slice, worst first-beat wait of a line | none set | 158 cycles inclusive, 172 non-inclusive | `make test` (t_ddat_hotspot) |
| I/O reads, stream of full-line bursts, bytes per cycle | none set | 7.84 (24.5% of the port), both builds | `make test` (t_io_bandwidth) |
| I/O writes, stream of full-line bursts, bytes per cycle | none set | 11.70 (36.6% of the port), both builds | `make test` (t_io_bandwidth) |
| Flush under CompAcks in 43 to 47% of a slice's cycles, worst retirement | the specification's retirement bound (16,640 cycles in the test) | 384 cycles inclusive, 457 non-inclusive | `make test` (t_maint_flush_ackstorm) |
| All traffic in one tag bank, WriteBacks and fills among reads, worst retirement | the specification's retirement bound (26,560 cycles in the test) | 814 cycles inclusive, 1,272 non-inclusive | `make test` (t_one_tag_bank) |
| Whole-cache flush under saturating core and I/O traffic, cycles | the specification's walk bound (17.3 M inclusive, 30.8 M non-inclusive in the test) | 68,638 inclusive, 120,438 non-inclusive | `make test` (t_maint_flush_saturated) |
| One-line range flush, cycles | none set | 143 inclusive, 73 non-inclusive | `make test` (t_maint_range_addr) |
| Random regression, three tests, 50 seeds of 100,000 cycles in each build | every run passes | not run on this RTL; on the earlier RTL 96 of the 300 runs were made, seeds 1001 to 1016, and all passed (see known issues) | `make regress` |
| Proofs | every task decides and passes | 37 of 37 pass | `make formal` |
| Protocol, credit and pipeline models | every run passes | 10 of 10 runs pass | `make model` |
| Line and branch coverage of each RTL file | 90% | not run on this RTL; on the earlier RTL every file with points at 90% or more, 99.6% of lines and 99.8% of branches in all, lowest hyl_filter_actions with 97.6% and 97.5% (run in parts, see known issues) | `make coverage` (doc/coverage.rst) |
| Cover points of the test plan | every point hit | not run on this RTL; 46 of 46 on the earlier RTL | `make coverage` (doc/coverage.rst) |
| Metadata per LLC line, inclusive | 56 bits | 45 bits | by construction (doc/design.rst) |
| Metadata per filter entry, non-inclusive | 44 bits | 42 bits | by construction (doc/design.rst) |
| Flops per slice | under 8,000 | 7,545 inclusive, 7,889 non-inclusive | `make synth` |
| Full design at 2.5 ns, slow corner, before buffering | no negative slack | worst slack -568.8 ps inclusive, -573.1 ps non-inclusive (missed) | `make synth` |
| Full design at 2.5 ns, slow corner, after fan-out repair | no negative slack | worst slack -342.4 ps inclusive, -334.3 ps non-inclusive (missed) | `make synth` |
| One slice at `SET_W = 5`, 2.5 ns, WC and BC corners | no negative slack | not run on this RTL; on the earlier RTL, inclusive: setup +88.6 ps WC, hold +2.9 ps BC worst; non-inclusive: setup +79.0 ps WC, hold +15.0 ps BC worst; both routed with no DRC violation, proved equal to the RTL and leaving reset with every control output known | `make pnr-all` (doc/layout.rst) |
| Top-level tests on a synthesized netlist of the top at `SET_W = 5` | pass | t_smoke, t_hit_latency (16 cycles) and one t_random_shared seed pass in both builds | `make gate-test` (doc/layout.rst) |

## Known issues

A test named below in code font would be run by `make test` and expected
to fail, so that it does not fail the run. No test is so listed at
present. Every other gap is listed with its reason.

- In the non-inclusive build the memory read of a miss still waits for its
  filter victim's SnpInv answers in one case: the victim is outside the LLC,
  held exclusive by a core, and the fill way is dirty, because both lines
  would need the entry's one writeback buffer entry. In the dirty stream test
  this is about 7% of filter victims.
- Timing at 2.5 ns is not met. `make synth` on this RTL gives a worst slack
  of -342.4 ps inclusive and -334.3 ps non-inclusive after fan-out repair,
  and -568.8 and -573.1 ps before buffering (the RTL before the two-cycle
  arbitration gave -362.2 and -357.1 ps after repair). After repair the
  worst paths by unit (inclusive, non-inclusive) are: the pass arbiter's
  pre-select, from the candidate's set and valid bit through the set
  compares, the bank rules, the class priority and the 40-way round-robin
  into the candidate register (-342.4, -334.3 ps); the tracker, from a snoop
  response or an entry's agent into other entries' state (-198.7,
  -310.7 ps); the replacement selector (-287.9 ps non-inclusive); the
  memory handler's writeback lines and fence marks behind the tracker's
  round-robin send pick (-209.3, -190.0 ps); the fabric's completion credit
  counters behind the round-robin completion pick (-7.7, -33.9 ps); and the
  walker (-6.3 ps inclusive). This is the third structure tried for the
  arbiter and the retirement pick, after two rounds of local restructuring
  (one-hot retirement and list checks, queue sizes in counters, same-set
  blocked bits a cycle ahead, the grant fields as OR trees, the walker's
  scan grant and the read-data match's grant registered). The two-cycle
  arbitration, the registered retirement pick, the registered read
  completion and the single candidate mask were each taken as the
  architecture describes them, and the figures above are the best of this
  RTL. The next steps would be to move the candidate's set mux and the
  class choice out of the pre-select's serial path, and to register the
  senders' picks as the retirement pick is. Synthesis moves by more than
  100 ps between runs on equal logic (doc/layout.rst, "Synthesis of the
  full design").
- At 32 sets the snoop filter is built from flops, so `make pnr` places no
  filter macro of the full size. The layout passes at 2.5 ns while the full
  design does not, because the slice's ports are timed against fixed
  external delays.
- `make gate-test` runs without the bound checkers, whose modules are gone
  from the netlist.
- Five mutant rows survive because they are proved equivalent, and one is
  waived. M021, M035 and M038 write the value their line already writes
  (the drawing script no longer offers such a fault), M027 changes a reset
  value that is rewritten before any read, and M048 reaches only a tie-off
  of the inclusive build. Each proof is a task of `make -C formal equiv`.
  Drawn rows stay in the table, so real faults on the lines next to the
  first three were added as new rows (M093, M099 and M103), and tests kill
  them. M039 (the non-inclusive action table's lock of the way that a dirty
  ReadShared answer is written into) is waived: with the fault the way is
  unlocked only between the home pass and its VICT pass, which locks it
  again, and no test was found that makes another pass write or victimize
  the way in that window. It is not proved equivalent, and a test for that
  window is missing.
- `make formal` as a whole is not in CI. `make formal-quick` in CI runs the
  28 tasks that decide in seconds, three mutant proofs among them. On this
  RTL all 37 tasks passed in one run beside the test command, the longest
  in 161 s (the fabric's upstream data). At a load near 60 five of them
  have hit the 600 s limit before.
- `make pnr`, `make coverage` and `make regress` were not run on this
  RTL. Their rows give the figures of the RTL before the shared
  decode unit of the action tables, the waiting-order fixes and the timing
  changes, which change the tag pipeline, the tracker, the memory handler,
  the data buffer and the read-data match on purpose, so these three targets
  must run again before their figures can stand for this RTL. The tests
  added since then (t_corner_*, t_crossed_evictions, t_io_ecc_uncorr,
  t_maint_ecc_uncorr, t_maint_events, t_order_snpq_set_leave,
  t_order_set_rejoin, t_one_tag_bank, t_mask_lock_align, t_retire_reuse,
  t_maint_flush_ackstorm, t_held_writes, t_filter_io_read_dropped,
  t_reach_held_way, tb_tracker_align and tb_tracker_send) are in no
  coverage or regression figure, and they have not been built in Verilator,
  which the coverage run uses.
- `make coverage` was run on the earlier RTL in parts rather than as one
  command, because each of its two top-level Verilator builds takes most of
  an hour. The two builds were made with the script's own Verilator
  command, with one added option that changed nothing in its output's
  layout, and its compile rule, the script ran the unit tests and then the
  tests of each build on them, and its report merged the data
  (doc/coverage.rst, Results). Those builds held the testbench from before
  the last two rounds of tests, and 203 runs passed in Verilator. Three
  pieces of hyl_filter_actions (non-inclusive build) were never reached: a
  maintenance pass that is not its line's head, an Upgrade that the filter
  answers with Comp on the owned-entry path, and a park of an entry that
  holds an LLC way. t_corner_maint_wait, t_corner_upgrade_wait and
  t_corner_filter_wait were written from the specification for these
  meetings and pass, but a probe in a copy of the RTL showed that none of
  the three pieces is reached by them or by t_cover_noninc. On this RTL
  t_reach_held_way reaches the third piece (eight times a run, an I/O write
  whose I/O mask moved while it held its way), as a probe in a copy of the
  RTL showed. The other two cannot be reached, by reading the RTL: every
  request and maintenance entry joins its line's list when it is allocated,
  so a request pass is always its line's head, and an Upgrade that is
  answered with Comp never comes back to decide or to a fill pass with a
  filter state. Both pieces are still in the RTL, where they should be
  removed, and the design description does not yet say why they are dead.
- `make regress` made 96 of its 300 runs on the earlier RTL, seeds 1001 to
  1016 of every test and build, and all 96 passed. It was run in parts,
  each stopped for time. At about two minutes of one core for each run,
  the 300 runs need some ten hours of one core. On the first release RTL
  all 300 runs passed.
- Models: the message model runs the I/O bridge and maintenance only with
  two cores, each in a run of its own, and checks one clean or flush
  transaction on the line rather than the walk. The credit model has two
  lines and two cores. The pipeline model is cut to one tag bank, at most
  two data banks, no replacement policy and a one-way filter. Its two-cycle
  arbitration leaves out the writebacks' share and yield and the scan's
  patience rule, and its retirement pick competes with CompAck only
  ("Protocol and pipeline models", "What the models leave out"). The credit
  model's counterexample is replayed at the ports by t_crossed_evictions,
  which an L2 model under the old rule deadlocks.
- A walk by address issues a maintenance transaction for every line of the
  range that maps to the slice, cached or not, each taking a tracker entry,
  rather than a scan pass that skips lines no cache holds.
- A buffer slot filled from memory and then overwritten by one beat alone
  would read a stale other beat, because the fill flag covers the whole
  slot. No tracker path writes one beat alone, and the buffer's checker
  fires on any read of the stale copy in every test. The data array's unit
  test writes single beats on purpose and switches those checks off.
- Known performance weaknesses: in the non-inclusive build an I/O write to a
  line with filter holders takes one more pass than it needs, and I/O fill
  and commit passes sometimes reserve a data bank they do not use.
- The whole-cache flush and threshold tests run one to five minutes each,
  because a walk by sets makes 16,384 or 28,672 visits a slice. The test
  command (the CI script on a clean clone of this tree, before its last
  documentation commit) passed in 27.2 minutes on a free machine with all
  eight cores: lint, the 248 tests (none expected to fail), elab, the 102 mutant rows (96 killed, the five proved rows and the
  waived M039 survived) and formal-quick (28 of 28). The bound checkers take
  40 to 50% of a top-level test's simulation time (see below).
- After the split, hyl_tracker.v (about 1,000 lines), hyl_tag_pipe.v
  (850), hyl_slice.v (720) and hyl_slice_pipe.v (630) are still over
  600 lines, mostly port lists, wire declarations and instance connections.
  The tracker's logic is about 500 lines.
- Every t_order_* test passes in both builds, and no test shows a
  retirement past the bound. Non-inclusive WriteBacks whose dirty victims
  wait for the victim writer while it serves another WriteBack park on
  their sets and are all woken when it hands its write to the memory port,
  so among themselves they are not served strictly by age. No test has seen
  one of them starve. Reading the tracker suggested two more cases: a set's
  head that parks for a snoop queue place and is woken later might park
  behind younger waiters of its set, and an entry that holds a writeback
  buffer entry but finds its way taken might join its set's queue again at
  the tail. t_order_snpq_set_leave and t_order_set_rejoin were written for
  them and pass in both builds. Whether they reach the suspected paths was
  not checked.
- Twelve mutant rows were removed because their lines are gone: the drawn
  response id of the tracker's response sender, and, with the timing
  changes, M028, M055, M058 and M065 (the tracker's hand-written picks),
  M070 to M072 and M074 (the one-cycle arbiter's blocked bits and grant
  fields), M076 (the front's line mux over the grant), M079 (the candidate
  mask, which moved to S1) and M087 (the match's credit update). The faults
  tried earlier and left out of the table (the decide stage's set-wait
  flag, a wrong bank bit of the arbiter) are now rows M119 and M120, and
  tests kill them.
- The memory handler and the data buffer each register the same seven bits
  of the memory read completion, because the handler's register is not
  wired to the buffer. Merging them would save seven flops a slice.
- t_maint_flush_ackstorm gives each slice a CompAck in 43 to 47% of its
  cycles, not in every cycle, because read hits give a slice at most one
  CompAck every two cycles. The registered retirement pick's patience rule
  under a CompAck in every cycle is checked by the tracker checker's bound
  assertion (65 cycles) in every test but reached by no test.
- tb_tracker_align copies its slice harness from tb_tracker and runs
  the inclusive build only. A Comp or WbAck waits for its entry's commit by
  the RTL's own rule, and only read data is checked against the commit by a
  test.
- The non-inclusive dirty stream figure (85.6%) is 0.6 points above its
  target, and it was 86.1% before the two-cycle arbitration.
- The bound checkers take 40 to 50% of the simulator's user time and up to
  about 0.6 GB of its memory in a top-level run (t_stream_dirty inclusive,
  22 s without them and 37 s with them; t_maint_flush_saturated
  non-inclusive, 103 s and 204 s). Added one group at a time to
  t_stream_dirty, the fabric's and the slice's checkers cost about 7 s
  each, the FIFO and ingress checkers 5 s, the arbiters' 4 s and the rest
  2 s. The arbiter checker's bounded-wait assertion, which the round-robin
  proof checker's implies, was removed and the fabric proof checker's
  reference queues now move only when a queue moves, with no measurable
  gain. Where the rest of the time goes was not found. For arbiters whose
  pointer moves a cycle after the grant, such as the read-data match's, the
  round-robin wait bound never counts and so checks nothing.
- The tracker's unit test prints its pass line even when a bound checker's
  assertion fired. The test still fails through the simulator's exit
  status, which is what `make test` reads.
- Killing the shell of a `make synth` run leaves its synthesis process
  running. A run killed for memory or time fails the target.
- The simulator sometimes restarts a run after an internal fault when the
  machine is heavily loaded, and the run then takes several times longer.
  The results were correct in every case seen.
