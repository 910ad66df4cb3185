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

Release 1.0 implements the transactions, ordering rules, registers and ports
of the Hauyne LLC interface specification in two builds of one RTL. The
builds have the same ports and parameters and differ in where a slice keeps
the presence of private copies.

| Build | Presence kept in | Metadata | Behaviour |
|---|---|---|---|
| Inclusive (`INCLUSIVE = 1`) | Every LLC tag: core-valid vector, exclusive bit and forwarder ID | 45 bits per LLC line | Every line a core holds is also in the LLC. An LLC victim that a core holds is back-invalidated with SnpInv while the miss reads memory. |
| Non-inclusive (`INCLUSIVE = 0`) | A snoop filter of 1,024 sets of 12 ways per slice | 42 bits per filter entry, 33 per LLC line | The LLC is filled from L2 writebacks as well as from misses and may drop lines the cores still hold. A miss whose line cores hold snoops them first and reads memory only when no snoop brings data. A filter victim is back-invalidated while the miss reads memory, except in the one case under Known issues. |

Every figure in the results table names the make target that measured it.
`make lint`, `make test`, `make elab`, `make mutants`, `make formal-quick`,
`make formal`, `make pnr-all`, `make synth`, `make regress` and
`make gate-test` were run on this RTL. `make coverage` was not, and `make
model` was last run on the RTL before this release's mends of the set
waiters' age, which its models do not contain, so the coverage and model
rows give the figures of earlier RTL, as each row says. The full
design does not meet the 2.5 ns clock in synthesis. This and the other open
points are listed with their reasons under Known issues.

## Features

- Eight slices selected by an XOR fold of PA[47:6], 1,024 sets of 16 ways
  each, 64-byte lines, four data banks per slice with SECDED per 64 bits and
  correction in line.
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
  24-entry pending-write list with read-after-write checks. A miss reads
  memory while its victim's holders are snooped.
- Coherent I/O port: an AXI4 slave that splits bursts into line operations.
  Reads snoop an exclusive owner with SnpOnce and never allocate. Writes
  invalidate every private copy before they become visible, keep per-ID
  order, merge partial lines with the newest data, and allocate into at most
  two ways per set given by the I/O mask.
- Maintenance: clean and flush by set and way or by physical address range,
  walked by every slice with up to four transactions in flight while core and
  I/O traffic go on, and reported done only after every memory write it
  caused has its response. A range smaller than a slice's 16,384 line places
  is walked by address, so a one-line flush takes about 75 cycles. A
  waiting scan gets a pipeline pass within 16 cycles and a maintenance
  transaction takes the next free tracker entry, so a walk finishes within a
  stated bound under full traffic.
- APB registers for class and I/O masks, insertion mode, maintenance,
  interrupt, ECC logs and event counters, with a C header in
  `sw/hyl_llc_regs.h`.

## Parameters and ports

The top level is `hyl_llc_top`. Both builds have the same ports.

| Parameter | Default | Meaning |
|---|---|---|
| `INCLUSIVE` | 1 | 1 builds the inclusive LLC and 0 the non-inclusive LLC with a snoop filter per slice |
| `SET_W` | 10 | Set index bits per slice (1,024 sets). The layout run and the netlist test use 5. |

| Ports | Kind | Width | Use |
|---|---|---|---|
| `clk`, `rst` | input | 1 | One clock near 400 MHz, synchronous reset, active high |
| `s_core_req_*`, `s_core_ursp_*`, `s_core_srsp_*`, `s_core_udat_*` | valid and flit in, credit out, per core | flits of 53, 52, 13 and 267 bits | Requests, WriteBack and other upstream responses, snoop responses and CompAck, and data from the eight cores |
| `m_core_snp_*`, `m_core_drsp_*`, `m_core_ddat_*` | valid and flit out, credit in, per core | flits of 52, 17 and 274 bits | Snoops, completions and read data to the eight cores |
| `m_mem_*` | two AXI4 masters | 512-bit data, 48-bit address, 7-bit ID | Memory, port p serving slices 4p to 4p+3 |
| `s_io_*` | AXI4 slave | 256-bit data, 48-bit address, 8-bit ID | Coherent I/O |
| `s_apb_*` | APB3 slave | 12-bit address, 32-bit data | Registers (`sw/hyl_llc_regs.h`) |
| `irq` | output | 1 | Level interrupt |

The flit layouts, credits, transactions, registers and ordering rules are
given in the Hauyne LLC interface specification.

## Layout of the repository

| Folder | Contents |
|---|---|
| rtl/ | Verilog-2005 RTL, `rtl/hyl_llc.f` (synthesis) and `rtl/hyl_llc_sim.f` (simulation) |
| rtl/include/ | Shared widths, encodings, flit layouts and the SRAM macro table |
| dv/ | Testbench, C reference model, bound checkers, unit tests, mutant scripts |
| doc/ | Specification (`interface.rst`), design, review table, models, proofs, coverage, layout |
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

On this RTL the test command, run as the CI script runs it on a clean clone
with an empty home folder, passed in 39.4 minutes on eight cores: lint, the
285 tests (all passed), elab, the 100 mutant rows (95 killed, the five
proved rows survived) and formal-quick (28 of 28). That is over the half
hour that CI aims at. `make gate-test` ran beside it for its first 12
minutes. The tests took 15,044 s of simulation in all (the longest,
t_stream_dirty_stride non-inclusive seed 9, 422.9 s) against 11,859 s in
the run of the previous RTL, and the four tests this release adds took
149 s of it. How much of the rest the shared machine cost was not measured,
and the run was not repeated.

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
| Unloaded read hit that the LLC answers without a snoop, request to first data beat | 18 cycles | 16 cycles, both builds | `make test` (t_hit_latency) |
| Uniform random read hits, eight cores, share of port bandwidth | 80% | 92.2%, both builds | `make test` (t_uniform_hits) |
| Uniform hits while a whole-cache clean runs | 80% | 91.9% inclusive, 92.0% non-inclusive | `make test` (t_maint_uniform_hits) |
| Streaming misses, clean victims, share of both memory ports, with every class mask at its reset value | 85% | 94.0%, both builds | `make test` (t_stream_clean) |
| Streaming misses, dirty victims, with every class mask at its reset value | 85% | 89.9% inclusive, 85.1% non-inclusive | `make test` (t_stream_dirty) |
| Streaming misses, dirty victims, every line of a set and slice with the same PA[21:16], five draws with eight ways or all 16 | 85% | 89.3% to 91.0% inclusive, 87.8% to 90.3% non-inclusive | `make test` (t_stream_dirty_stride) |
| Uniform hits with every clean eviction noisy | 80% | 82.7%, both builds | `make test` (t_compack_class) |
| One slice sending hits to all eight cores, lines per cycle | none set (the test fails below 0.45) | 0.500, both builds | `make test` (t_ddat_fanout) |
| Hits at about half of the ports' bandwidth, first-beat latency | none set | mean 17.9 cycles inclusive and 18.0 non-inclusive, worst 42 and 44 | `make test` (t_ddat_latency) |
| One core fed by every slice, worst first-beat wait of a line | none set | 158 cycles inclusive, 172 non-inclusive | `make test` (t_ddat_hotspot) |
| I/O reads, stream of full-line bursts, bytes per cycle | none set | 7.84 (24.5% of the port), both builds | `make test` (t_io_bandwidth) |
| I/O writes, stream of full-line bursts, bytes per cycle | none set | 11.70 (36.6% of the port), both builds | `make test` (t_io_bandwidth) |
| Flush under CompAcks in 43 to 47% of a slice's cycles, worst retirement | the specification's retirement bound (16,640 cycles in the test) | 384 cycles inclusive, 457 non-inclusive | `make test` (t_maint_flush_ackstorm) |
| All traffic in one tag bank, WriteBacks and fills among reads, worst retirement | the specification's retirement bound (26,560 cycles in the test) | 728 cycles inclusive, 967 non-inclusive | `make test` (t_one_tag_bank) |
| Whole-cache flush under saturating core and I/O traffic, cycles | the specification's walk bound (17.3 M inclusive, 30.8 M non-inclusive in the test) | 68,568 inclusive, 120,438 non-inclusive | `make test` (t_maint_flush_saturated) |
| One-line range flush under traffic, from the start write to the interrupt, memory latency fixed at 40 cycles | none set | 73 inclusive, 74 non-inclusive | `make test` (t_maint_range_addr) |
| Random regression, three tests, 50 seeds of 100,000 cycles in each build | every run passes | 300 of 300 runs pass (seeds 1001 to 1050), 117 minutes on four jobs beside the layout, the full synthesis and the proofs | `make regress` |
| Proofs | every task decides and passes | 37 of 37 pass, the longest in 226.8 s (hyl_io_read@order) on a machine shared with the regression | `make formal` |
| Protocol, credit and pipeline models | every run passes | 11 of 11 runs pass, before this release's mends of the set waiters' age, which the models do not contain | `make model` |
| Line and branch coverage of each RTL file | 90% | not measured on this RTL, which the run did not reach (see known issues); on an earlier RTL, run in parts, every file with points at 90% or more, 99.6% of lines and 99.8% of branches in all | `make coverage` (Coverage, "Results") |
| Cover points of the test plan | every point hit | not measured on this RTL (see known issues); 46 of 46 on an earlier RTL | `make coverage` (Coverage, "Results") |
| Metadata per LLC line, inclusive | 56 bits | 45 bits | by construction (Hauyne LLC design, "Metadata and SRAM budget") |
| Metadata per filter entry, non-inclusive | 44 bits | 42 bits | by construction (Hauyne LLC design, "Metadata and SRAM budget") |
| Flops per slice | under 8,000 | 7,542 inclusive, 7,887 non-inclusive | `make synth` |
| Full design at 2.5 ns, slow corner, before buffering | no negative slack | worst slack -376.3 ps inclusive, -384.6 ps non-inclusive (missed) | `make synth` |
| Full design at 2.5 ns, slow corner, after fan-out repair | no negative slack | worst slack -191.7 ps inclusive, -273.2 ps non-inclusive (missed) | `make synth` |
| One slice at `SET_W = 5`, 2.5 ns, WC and BC corners, port delays counted from a leaf of the clock tree | no negative slack | inclusive (45% core utilization): setup +519.7 ps WC, hold +13.2 ps BC worst, 2,360 hold buffers; non-inclusive (36%): setup +495.1 ps WC, hold +19.1 ps BC worst, 3,123 hold buffers; both routed with no DRC violation, proved equal to the RTL and leaving reset with every control output known | `make pnr-all` (Hauyne LLC layout, "Results") |
| Top-level tests on a synthesized netlist of the top at `SET_W = 5` | pass | t_smoke, t_hit_latency (16 cycles) and one t_random_shared seed pass in both builds | `make gate-test` (Hauyne LLC layout, "Gate-level test of the top") |

## Known issues

A test named below in code font would be run by `make test` and expected
to fail, so that it does not fail the run. At present there is none. Every
other gap is listed with its reason.

- In the non-inclusive build the memory read of a miss still waits for its
  filter victim's SnpInv answers in one case: the victim is outside the LLC,
  held exclusive by a core, and the fill way is dirty, because both lines
  would need the entry's one writeback buffer entry. In the dirty stream test
  this is about 7% of filter victims, and the non-inclusive dirty stream
  figure (85.1%) is only 0.1 points above its target. It was 85.6% before
  the filter ways were held back for a waiting request and a WriteBack slot
  kept its front state until it takes its way.
- The full design misses the 2.5 ns clock in synthesis in both builds, before
  buffering and after fan-out repair. After repair the worst paths are bound
  by logic depth. They run through the pass arbiter's pre-select (from the
  candidate's set and valid bit through the set compares, the bank rules, the
  class priority and the 40-way round-robin into the candidate register), the
  tracker (from the decide stage's id into the set count, and from the
  registered retirement pick into the entries' state), the replacement
  selector of the non-inclusive build and the memory handler's writeback
  lines behind the tracker's round-robin send pick. Before repair the
  inclusive walker and the non-inclusive filter's macro enables fail too.
  The figure of each unit is in
  the Hauyne LLC layout description ("Synthesis of the full design"). Two
  rounds of local restructuring and then the two-cycle arbitration, the
  registered retirement pick, the registered read completion and the single
  candidate mask, each as the architecture describes it, did not close the
  clock. The next steps would be to move the candidate's set mux and the
  class choice out of the pre-select's serial path, and to register the
  senders' picks as the retirement pick is. Synthesis moves by more than
  100 ps between runs on equal logic.
- At 32 sets the snoop filter is built from flops, so `make pnr` places no
  filter macro of the full size. The layout passes at 2.5 ns while the full
  design does not, because the slice's ports are timed against fixed
  external delays rather than the paths of the fabric and the memory ports
  behind them.
- `make gate-test` runs without the bound checkers, whose modules are gone
  from the netlist.
- Five mutant rows survive because they are proved equivalent. M021, M035
  and M038 write the value their line already writes (the drawing script no
  longer offers such a fault), M027 changes a reset value that is rewritten
  before any read, and M048 reaches only a tie-off of the inclusive build.
  Each proof is a task of `make -C formal equiv`. Drawn rows stay in the
  table, so real faults on the lines next to the first three were added as
  new rows (M093, M099 and M103), and tests kill them.
- `make formal` as a whole is not in CI. `make formal-quick` in CI runs the
  28 tasks that decide in seconds, three mutant proofs among them. The
  600 s limit of a task is wall time, so a loaded machine can fail a proof
  that decides in a few minutes: on an earlier RTL hyl_io_read@order used
  about 160 s of processor time in each of two runs at load averages of 15
  to 19 and hit the limit both times. On this RTL it took 226.8 s beside the
  regression, and 61.8 s on an earlier RTL on a free machine.
- `make coverage` was not run on this RTL, because the layout, the full
  synthesis and the regression held the machine's cores and memory for the
  time this release had. Its last run, on an earlier RTL, failed because
  both top-level Verilator builds hit the script's 90-minute build time-out
  on a machine shared with the layout run and the regression, after three
  earlier starts had been stopped for testbench code that the coverage
  simulator handled differently (fixed: the arbiter checker's class grants,
  the tracker bench's cancel meeting, the alignment bench's fork, and two
  stale exclusions). In that run the 13 unit benches built and passed in the
  coverage simulator. The script now takes every core by default, and its
  build time-out is 150 minutes. The coverage rows give the figures of an
  earlier RTL, which were taken in parts.
- Of the three pieces of the non-inclusive action table that the earlier
  coverage run never reached, the maintenance pass that is not its line's
  head was dead, because request and maintenance entries join their line's
  list when they are allocated and pass only at its head, and the head test
  is gone from both action tables (design description, "Tracker"). The park
  of an entry that holds an LLC way is reached by t_reach_held_way. For the
  third, a probe in a copy of the RTL counted every branch of the table's
  decision block over the whole non-inclusive test list: the Upgrade
  answered with Comp and grant E after its own snoops is reached by many
  tests (t_backinv_upgrade, t_io_read and t_random_shared among them), and
  the only branch that no test reached, a maintenance pass whose line is
  locked as a victim, is now reached by t_maint_victim_lock (32 times a
  run). These are the probe's counts, not line coverage.
- Models: the message model runs the I/O bridge and maintenance only with
  two cores, each in a run of its own, and checks one clean or flush
  transaction on the line rather than the walk, and it takes the passes of
  a non-inclusive miss that snoops first (the way taken, the snoops sent,
  dirty data sent to memory through the writeback buffer) as single steps,
  without the way's old line. The credit model has two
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
- In the non-inclusive build an I/O write to a line with filter holders
  takes one more pass than it needs, and I/O fill and commit passes
  sometimes reserve a data bank they do not use.
- hyl_tracker.v (about 1,030 lines), hyl_tag_pipe.v (860), hyl_slice.v
  (740) and hyl_slice_pipe.v (640) are over 600 lines, mostly port lists,
  wire declarations and instance connections. The tracker's logic is about
  500 lines.
- In the non-inclusive build a front entry that is a core's request holds
  back the filter ways of its set while it waits, even when its line hits
  the filter and it needs no filter way (an Upgrade, or a read of a line
  that another core holds). Younger misses of the set then wait longer than
  the specification's rule asks. The tracker's bit does not say whether the
  line hits.
- In the non-inclusive build a younger miss can choose the line of a
  waiting WriteBack as its filter victim, because a writeback slot holds no
  filter state. The WriteBack's pass then parks on the locked filter hit and
  is woken only when that miss retires, so its WbAck and the set's other
  waiters wait for the miss's CompAck, not only for its back-invalidation.
  The specification's wake events allow this. A probe test with the miss's
  CompAck held for 1,500 cycles showed it.
- The tracker checker's assertion on a slot that keeps its front state
  restates the tracker's own expression, so it cannot find a wrong rule.
  The order tests check the rule at the ports.
- A WriteBack that misses the LLC and fills a way without the victim writer
  updates the replacement state of the way its lookup selected (way 0 on a
  miss) rather than the way it fills, so the new line keeps the victim's
  replacement value and the other way gets the insertion value. Reading the
  tag pipeline found this, and no test checks the replacement state after a
  WriteBack. It is older than the mends of the set waiters' age and was
  left as it is.
- In the non-inclusive build a miss that snoops its line's holders first
  sends the snoops from its FILL pass, one pass after the decision, because
  a request pass held for a snoop queue place would leave its set's queue.
  The snoop then leaves about 16 cycles after the request, and 28 when the
  fill way holds a dirty line, which goes to memory first. On that path the
  table also reserves a data bank twice without using it, when the snoops
  go out and when no snoop brought data.
- Strided dirty streams reach the target in the draws of
  t_stream_dirty_stride, but probes with changed copies of that test found
  slower cases that no committed test holds. Two cores whose bases lie a
  few lines apart walk the same sets together and reached 69 to 77% in
  both builds (for example class masks 0x00FF, seed 2: 72.1% inclusive and
  72.0% non-inclusive), and a stream of consecutive lines reached 79.8% in
  the non-inclusive build with class masks 0x00FF on seed 2, where the
  inclusive build reached 89.0%. Another probe with the stream's line
  pattern, 62 data credits and 31 requests a core measured 80.6% and 80.8%
  on two inclusive draws with no read held by the pending-write list. The
  causes were not found.
- The specification does not say at which point a memory write leaves the
  writeback buffer while AWREADY is low, or whether a write that waits for
  AWREADY holds a place of the pending-write list. With AWREADY held low,
  two victim writes of a slice still left its writeback buffer in every run
  of t_order_wb_rejoin_age.
- The t_order_* tests pass in both builds, and no test shows a
  retirement past the bound. Non-inclusive WriteBacks whose dirty victims
  wait for the victim writer while it serves another WriteBack park on
  their sets and are all woken when it hands its write to the memory port,
  so among themselves they are not served strictly by age. No test has seen
  one of them starve. Reading the tracker suggested two more cases: a set's
  head that parks for a snoop queue place and is woken later might park
  behind younger waiters of its set, and an entry that holds a writeback
  buffer entry but finds its way taken might join its set's queue again at
  the tail. t_order_snpq_set_leave and t_order_set_rejoin were written for
  them and pass in both builds. A probe in a copy of the RTL showed that the
  first never has a set head that parks for a snoop queue place come back
  to park on its set behind waiters, and that the second has entries with a
  writeback buffer entry rejoin their set's queue only at its head or behind
  older waiters. Other rounds of the order tests reach both paths, as the
  same probe showed, and pass now that such an entry keeps its age in its
  set.
- At the ports, t_maint_flush_ackstorm gives each slice a CompAck in 43 to
  47% of its cycles, because read hits give a slice at most one CompAck
  every two cycles. The tracker bench tb_tracker_align gives the tracker a
  CompAck in every cycle for stretches of 30 to 34 cycles while I/O and
  maintenance retirements wait, in both builds. Every such retirement went
  through the patience rule and retired within 11 cycles (the checker's
  bound is 65). A stretch is limited to about 34 CompAcks by the 32 entries
  that the bench can hold ungranted, so no test keeps CompAcks coming for
  as long as the bound.
- In the non-inclusive build a miss whose filter victim's line sits in an
  LLC way that another entry holds parks on its set until a way holder of
  the set retires, even when that holder's fill has already moved the
  victim's line out of the LLC, because a fill is not a wake event. The wait
  ends with the holder's CompAck. tb_tracker_align_noninc, whose bench holds
  CompAcks back on purpose, showed it once (a ReadUnique that waited for
  the release of the held entries).
- The whole-cache flush and threshold tests run one to five minutes each,
  because a walk by sets makes 16,384 or 28,672 visits a slice. The bound
  checkers take 40 to 50% of the simulator's user time and up to about
  0.6 GB of its memory in a top-level run (t_stream_dirty inclusive, 22 s
  without them and 37 s with them, and t_maint_flush_saturated
  non-inclusive, 103 s and 204 s). Added one group at a time to
  t_stream_dirty, the fabric's and the slice's checkers cost about 7 s
  each, the FIFO and ingress checkers 5 s, the arbiters' 4 s and the rest
  2 s. Where the rest of the time goes was not found.
- The read-data match's arbiters move their pointers a cycle after the
  grant. Their wait is checked in simulation only, where a requester that
  stays up must not be passed over twice by the same requester
  (a_deferred_passed_once), because the arbiter's proof covers the
  immediate pointer alone. A top-diagonal grant is its arbiter's only
  request and so ends every wait. In tb_fabric the longest wait was four
  taken grants at a grant arbiter (bound 7) and six at an accept arbiter
  (bound 8).
- The tracker's unit test prints its pass line even when a bound checker's
  assertion fired. The test still fails through the simulator's exit
  status, which is what `make test` reads.
- Killing the shell of a `make synth` run leaves its synthesis process
  running. A run killed for memory or time fails the target.
- The simulator sometimes restarts a run after an internal fault when the
  machine is heavily loaded, and the run then takes several times longer.
  The results were correct in every case seen.
