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
Since the last full set of figures, both action tables take the rows they
shared from one decode unit, which a proof shows changes no logic
(`make -C formal equiv-rev`, doc/formal.rst), and three fixes of the
waiting order changed the tracker, the non-inclusive action table and the
victim writer, so that every waiting-order test now passes. `make test`,
`make synth`, `make formal` and `make model` were run on this RTL.
`make pnr`, `make gate-test`, `make coverage` and `make regress` were
not, and their rows give the figures of the earlier RTL. What does not
work, what misses its target and what was not run on this RTL is listed
under Known issues. The clock at 2.5 ns is missed in synthesis by
362 ps (inclusive) and 357 ps (non-inclusive) after fan-out repair,
while one slice at reduced capacity met it after layout on the earlier RTL.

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
  age order on contended ways and buffers.
- Five-stage tag pipeline over four tag banks, RRIP replacement (SRRIP,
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
| Unloaded read hit, request to first data beat | 18 cycles | 15 cycles, both builds | `make test` (t_hit_latency) |
| Uniform random read hits, eight cores, share of port bandwidth | 80% | 92.2%, both builds | `make test` (t_uniform_hits) |
| Uniform hits while a whole-cache clean runs | 80% | 91.8% inclusive, 92.3% non-inclusive | `make test` (t_maint_uniform_hits) |
| Streaming misses, clean victims, share of both memory ports | 85% | 95.7%, both builds | `make test` (t_stream_clean) |
| Streaming misses, dirty victims | 85% | 91.2% inclusive, 86.1% non-inclusive | `make test` (t_stream_dirty) |
| Uniform hits with every clean eviction noisy | 80% | 84.1%, both builds | `make test` (t_compack_class) |
| One slice sending hits to all eight cores, lines per cycle | none set (the test fails below 0.45) | 0.499, both builds | `make test` (t_ddat_fanout) |
| Hits at about half of the ports' bandwidth, first-beat latency | none set | mean 17.0 cycles, worst 43 inclusive and 38 non-inclusive | `make test` (t_ddat_latency) |
| One core fed by every slice, worst first-beat wait of a line | none set | 1,008 cycles inclusive, 952 non-inclusive (see known issues) | `make test` (t_ddat_hotspot) |
| I/O reads, stream of full-line bursts, bytes per cycle | none set | 8.00 (25.0% of the port), both builds | `make test` (t_io_bandwidth) |
| I/O writes, stream of full-line bursts, bytes per cycle | none set | 13.07 (40.8% of the port), both builds | `make test` (t_io_bandwidth) |
| Whole-cache flush under saturating core and I/O traffic, cycles | the specification's walk bound (17.1 M inclusive, 31.2 M non-inclusive in the test) | 63,563 inclusive, 111,443 non-inclusive | `make test` (t_maint_flush_saturated) |
| One-line range flush, cycles | none set | 73, both builds | `make test` (t_maint_range_addr) |
| Random regression, three tests, 50 seeds of 100,000 cycles in each build | every run passes | not run on this RTL; on the earlier RTL 96 of the 300 runs were made, seeds 1001 to 1016, and all passed (see known issues) | `make regress` |
| Proofs | every task decides and passes | 37 of 37 pass | `make formal` |
| Protocol, credit and pipeline models | every run passes | 10 of 10 runs pass | `make model` |
| Line and branch coverage of each RTL file | 90% | not run on this RTL; on the earlier RTL every file with points at 90% or more, 99.6% of lines and 99.8% of branches in all, lowest hyl_filter_actions with 97.6% and 97.5% (run in parts, see known issues) | `make coverage` (doc/coverage.rst) |
| Cover points of the test plan | every point hit | not run on this RTL; 46 of 46 on the earlier RTL | `make coverage` (doc/coverage.rst) |
| Metadata per LLC line, inclusive | 56 bits | 45 bits | by construction (doc/design.rst) |
| Metadata per filter entry, non-inclusive | 44 bits | 42 bits | by construction (doc/design.rst) |
| Flops per slice | under 8,000 | 7,548 inclusive, 7,892 non-inclusive | `make synth` |
| Full design at 2.5 ns, slow corner, before buffering | no negative slack | worst slack -571.3 ps inclusive, -964.9 ps non-inclusive (missed) | `make synth` |
| Full design at 2.5 ns, slow corner, after fan-out repair | no negative slack | worst slack -362.2 ps inclusive, -357.1 ps non-inclusive (missed) | `make synth` |
| One slice at `SET_W = 5`, 2.5 ns, WC and BC corners | no negative slack | not run on this RTL; on the earlier RTL, inclusive: setup +88.6 ps WC, hold +2.9 ps BC worst; non-inclusive: setup +79.0 ps WC, hold +15.0 ps BC worst; both routed with no DRC violation, proved equal to the RTL and leaving reset with every control output known | `make pnr-all` (doc/layout.rst) |
| Top-level tests on a synthesized netlist of the top at `SET_W = 5` | pass | not run on this RTL; on the earlier RTL t_smoke, t_hit_latency (15 cycles) and one t_random_shared seed pass in both builds | `make gate-test` (doc/layout.rst) |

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
  of -362.2 ps inclusive and -357.1 ps non-inclusive after fan-out repair,
  and -571.3 and -964.9 ps before buffering (the release RTL gave -310.7 and
  -265.7 ps after repair). After repair the worst paths by unit (inclusive,
  non-inclusive) are: the tracker, from an entry's agent through the pick
  of the I/O or maintenance retirement and the retirement vector into the
  other entries' state (-362.2, -356.5 ps); the pass arbiter, from the S1
  line through the same-set check, the eligibility, the class split and the
  40-way round-robin into the granted pass's registers (-345.7, -357.1 ps);
  and the replacement selector from the decide stage's RRPV row (-243.1 ps
  non-inclusive). Before buffering the worst non-inclusive path is the
  memory port's read ID register, one flop driving the tracker's entry
  decode and the buffer's poison flags in four slices. Synthesis moves by
  more than 100 ps between runs on equal logic: the RTL that
  `make -C formal equiv-rev` proved equal to the one before it gave -420.1
  and -486.8 ps after repair where that one had given -427.1 and -322.4 ps.
  Two rounds of restructuring were made for timing: one-hot retirement and
  list checks, queue sizes in counters, the set count and the write stage's
  wait state looked up in decide, same-set blocked bits registered a cycle
  ahead, the grant fields as OR trees, the walker's scan grant registered,
  and the read-data match's grant registered (the fabric meets timing).
  Copies of the S1 set for the arbiter's compares were tried and made it
  worse. The next steps would be to split pass arbitration into a
  pre-select and a grant cycle, to register the retirement pick, and to
  register the read response at the slice input, as the plan's timing
  section describes.
- At 32 sets the snoop filter is built from flops, so `make pnr` places no
  filter macro of the full size. The layout passes at 2.5 ns while the full
  design does not, because the slice's ports are timed against fixed
  external delays.
- `make gate-test` runs without the bound checkers, whose modules are gone
  from the netlist.
- Five mutant rows survive because they are proved equivalent, and none is
  waived. M021, M035 and M038 write the value their line already writes
  (the drawing script no longer offers such a fault), M027 changes a reset
  value that is rewritten before any read, and M048 reaches only a tie-off
  of the inclusive build. Each proof is a task of `make -C formal equiv`.
  Drawn rows stay in the table, so real faults on the lines next to the
  first three were added as new rows (M093, M099 and M103), and tests kill
  them.
- `make formal` as a whole is not in CI. `make formal-quick` in CI runs the
  28 tasks that decide in seconds, three mutant proofs among them. On this
  RTL all 37 tasks passed in one run at a load average near 13, the longest
  in 262 s (the I/O read order). At a load near 60 five of them have hit
  the 600 s limit before.
- `make pnr`, `make gate-test`, `make coverage` and `make regress` were not
  run on this RTL. Their rows give the figures of the RTL before the shared
  decode unit of the action tables and the two waiting-order fixes. The
  decode unit and the tidying that came with it are proved to change no
  logic of either build's slice (`make -C formal equiv-rev`), but the two
  fixes change the tracker and the non-inclusive action table on purpose,
  so these four targets must run again before their figures can stand for
  this RTL. The new tests of this RTL (t_corner_*, t_crossed_evictions,
  t_io_ecc_uncorr, t_maint_ecc_uncorr, t_maint_events,
  t_order_snpq_set_leave and t_order_set_rejoin) are in no coverage or
  regression figure.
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
  the three pieces is reached by them or by t_cover_noninc.
- `make regress` made 96 of its 300 runs on the earlier RTL, seeds 1001 to
  1016 of every test and build, and all 96 passed. It was run in parts,
  each stopped for time. At about two minutes of one core for each run,
  the 300 runs need some ten hours of one core. On the first release RTL
  all 300 runs passed.
- Models: the message model runs the I/O bridge and maintenance only with
  two cores, each in a run of its own, and checks one clean or flush
  transaction on the line rather than the walk. The credit model has two
  lines and two cores. The pipeline model is cut to one bank, no replacement
  policy and a one-way filter. The credit model's counterexample is
  replayed at the ports by t_crossed_evictions, which an L2 model under
  the old rule deadlocks.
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
  command (the CI script on a clean clone of this tree, before the last
  documentation commits) passed in 31 minutes, with six test jobs
  (JOBS=6) while two synthesis runs shared the eight cores: lint and the
  229 tests (none expected to fail), elab, the 96 mutant rows (91 killed,
  and the five proved rows survived as equivalent) and formal-quick (28 of
  28). Its time with all eight cores on a free machine was not measured,
  and the CI run of the previous tree took 29.5 minutes, so the
  30-minute aim is at best just met. The bound checkers take 40 to 50% of
  a top-level test's simulation time (see below).
- After the split, hyl_tracker.v (about 1,000 lines), hyl_tag_pipe.v
  (850), hyl_slice.v (720) and hyl_slice_pipe.v (630) are still over
  600 lines, mostly port lists, wire declarations and instance connections.
  The tracker's logic is about 500 lines.
- Within one slice, complete lines for the same destination are sent lowest
  tracker entry first, so with one core fed by every slice a line can wait
  about a thousand cycles behind younger lines of lower entries
  (t_ddat_hotspot). The specification leaves that order free and bounds the
  wait only by the retirement bound.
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
- Left from the reading of the RTL before release: the write stage writes
  the tags and the data array even for a pass that it holds back for a
  writeback buffer entry or a snoop queue place. In the non-inclusive build
  the demand fill with own snoops and the dirty SnpShared home pass can be
  held so, and they write the same tag and data again when they come back.
  We believe this is harmless but have not proved it. The tag width, the
  slice number and the scan field positions are computed in four to six
  files each, the tracker writes one lowest-bit pick four times and keeps
  some alias wires, and the read-data match's credit count assumes two
  credits a line.
- One mutant row was removed because its line is gone (the drawn response
  id of the tracker's response sender).
- Faults tried while drawing rows that no test catches and that were left
  out of the table: clearing the decide stage's set-wait flag
  (hyl_tag_lookup) survives tb_tracker, t_same_set_arrivals,
  t_set_storm and t_order_set_ways in both builds, and a wrong bank bit
  in the arbiter's grant survives tb_tracker, t_smoke and
  t_uniform_hits. Whether either is equivalent is not known. Two faults of
  the read-data match were shown by argument, by the match's proofs run on
  the faulty copy and by a random run to change nothing at its ports.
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
