# Surabaya-HN

Surabaya-HN is the home node of a 128-core socket built from 64 two-core
clusters. Every coherent miss, writeback, I/O write and atomic is ordered at
one home slice, chosen by a hash of the line address. A slice keeps an
inclusive snoop filter of every line held by any cluster, resolves each
request against it, snoops the clusters that must act, reads or writes
memory over AXI4 and answers the requester. One RTL serves two chips.

| Build | Caching agents | Trackers per slice | Filter per slice | Sharer format |
|---|---|---|---|---|
| large (`rtl/shn_large.f`) | 64 | 128 | 8,192 sets x 16 ways | owner, two pointers, 16-bit coarse vector |
| small (`rtl/shn_small.f`) | 8 | 48 | 1,024 sets x 16 ways | owner, precise 8-bit vector |

The top (`shn_top`) holds one to eight slices, an APB splitter and one
interrupt. Two more file lists exist: `rtl/shn_formal.f` (2 agents, 4
trackers, for proofs) and `rtl/shn_layout.f` (the large build with its
filter cut to 1,024 sets, for placement).

## Block diagram

```
            REQ                  RSP/DAT in
             |                       |
       +-----v-----+  alloc   +------v------+
       |  ingress  +--+------>+   rsp_rx    +----------------------+
       +-----+-----+  |       +--+-------+--+                      | slot writes
             |        v          |       | snoop responses         v
             |  +-----+------+ +-v-------+--------+ jobs  +-----------+
             |  |  hazard    | |  tracker table   +------>+   snoop   +--> SNP
             |  |  + streams | |  (FSM per entry) |<------+-----+-----+
             |  +-----+------+ +--+---+--------+--+ done        ^
             |        |   replay  |   ^        | rd/wr          | back-invalidation
             +-->+----v-----------v---+-+      +-------->+------+-----+
                 |  sf_pipe S0..S5      +--------------->+ axi_master +--> AXI4
                 |  4 banks, SECDED     | first AR, job  |  (WBB)     |
                 +----+-----------^-----+                +------+-----+
                      | victim    | flush, sweep                |
                 +----v-----+ +---+------+ +----------+  +------v-----+
                 | sf_evict | |  maint   | |  atomic  +<>+  databuf   |
                 +----------+ +----+-----+ +----------+  +------+-----+
                                   |                            |
                                  APB      RSP/DAT out <-- egress
```

## Features

- Four-channel credited fabric interface (REQ, SNP, RSP, 512-bit DAT),
  with two agent-to-home RSP lanes of their own credits.
- Request ingress with a registered REQ input, link credits, four QoS
  classes with one reserved tracker each, RetryAck and CreditGrant in FIFO order per class.
- Line CAM over every tracker and eviction entry with FIFO chains per busy
  line, so same-line requests are served in arrival order and never refused.
- One tracker FSM per transaction (128 or 48), completing only when
  everything owed has arrived, with up to two releases a cycle through a
  release register that ingress, the hazard unit and maintenance act on in
  the cycle it is shown.
- Snoop-filter pipeline (S0 to S5) on four single-port banks per slice, true
  LRU over 16 ways, SECDED on every entry and on the LRU state, and an
  initialization sweep after reset. The banks register their request at
  every macro column, and the write queue keeps its set images in a
  register file, drains its oldest write and the oldest write of another
  bank in one cycle, each only when S0 does not read that bank. A lookup
  of a set with one queued image reads it from the queue, and only a set
  with two queued images is held at S0.
- Filter eviction engine: the LRU victim of a full set moves to an eviction
  buffer (32 entries large, 16 small), is back-invalidated in its line's
  chain, and its dirty data is written to memory.
- Directory repair: an owner that answers a forwarding snoop without the
  line is removed from the entry by a second filter pass, so
  `ErrFwdMissing` means a real loss. A line sent to the home instead of
  being forwarded answers the requester and is written to memory.
- Inbound responses matched to the tracker or eviction entry they name,
  and CompAck and WriteData also to the tracker's requester, with both RSP
  lanes and DAT taken every cycle. Any other flit, and any snoop response
  beyond what its entry still owes, is dropped and logged as
  `ErrRspUnexpected`.
- Snoop fan-out of one flit a cycle with exact-once response counting and
  forwarding snoops for direct cache-to-cache transfer, including dirty
  sharing with an owner.
- AXI4 master with 512-bit data, out-of-order read IDs, a writeback buffer
  with full-line forwarding (partial entries never forward), and memory
  data sent straight to the requester once its grant condition holds.
- Data buffer with one slot per tracker and eviction entry, a byte-valid
  mask and byte-masked merge.
- WriteFull and WritePartial: every holder invalidated, the owner's line
  recalled for a partial write and merged under the requester's bytes, and
  strobed writes to memory otherwise.
- Ordered commit of 16 I/O write streams per slice, with the post, Comp and
  release of consecutive writes overlapped.
- Far atomics at the home (add, swap, compare-and-swap, signed and unsigned
  minimum and maximum on 32- and 64-bit operands) with an operand buffer of
  eight entries per slice and a pipelined arithmetic unit.
- APB registers for identification, status, the active-agent mask, error
  logs, counters and the interrupt (`sw/shn_regs.h`), and the commands for
  set/way flush and agent offboarding, with a sequencer that sweeps the
  filter at the lowest pipeline priority while traffic runs.

The specification is in `doc/` (start at `doc/index.rst`).

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large, small, layout and formal builds |
| `make elab` | Yosys elaboration of both product builds; fails on a latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test in `dv/tests/tests.list`, ending with an `N passed, N failed` line; with `REUSE_COVERAGE=1` it takes a top-level test's verdict from the last `make coverage` run when that run's binary is up to date, and with `REUSE_MUTANTS=1` it runs a unit test on the unmutated binary of the last `make mutants` when that run copied the same sources; `JOBS` also bounds the testbench builds, each list keeps its logs and verdicts in `build/logs/<list>/` and `build/results/<list>/`, and a second run of the same list in one build folder is refused |
| `make test-build` | the testbenches that `make test` with the same options needs, without running a test |
| `make formal` | the SymbiYosys proofs and their concurrent forms in Verilator; fails on any failed or undecided task not listed in `formal/known_failures.list` |
| `make mutants` | every row of `dv/mutants/mutants.tsv`, each on a copy: its unit test, then its top-level tests and `dv/mutants/smoke.list` if the row names them; fails on a survivor that is not proved equivalent, and on any build error, time-out or test that fails unmutated |
| `make mutants-all` | `make mutants` with no unit filter (`MUTANT_UNITS` picks units) |
| `make mutants-equiv` | the eqy proofs of the mutants listed in `dv/mutants/equivalent.list`, `EQUIV_JOBS` at a time, each with all bits of a matched net in one partition; fails on a proof that does not end in equivalence or runs past `EQUIV_TIMEOUT` (3,600 s) |
| `make coverage` | line, branch and toggle coverage of the top-level tests of both builds by module, each build alone and both merged, failing below 90% line or branch in any of them, and the test plan's cover points from the same runs, failing on any bin without a hit that is not excluded in `dv/coverage/cover_exclusions.list` (`COVERAGE_BUILDS` picks the builds) |
| `make model` | the rumur protocol and filter-pipeline models (outside CI) |
| `make synth` | synthesis and timing of the full-size builds, with a table by unit; `SYNTH_TOP` synthesizes one unit alone (outside CI) |
| `make pnr` | the OpenROAD flow, whole slice or unit by unit (outside CI) |

CI runs `.ci/run`, and the test command is `make test`. `make test` builds
each testbench once and runs the tests in parallel on every core (`JOBS=N`
sets the count) and prints the run time of each. `.ci/run` starts `make
coverage` first, because the two instrumented builds and the large build's
longest tests take the longest. The top-level testbench is compiled at
`-O1`, except for the file of its test coroutine, which stays at `-O0`,
and the unit testbenches at `-O0`. Both instrumented tops are compiled at
once, each with half of the cores,
and the tests of a build start as soon as its binary is ready, those listed
in `dv/coverage/long_tests.list` first. `make formal`, with a slot for every core but
two, and `make mutants-equiv`, three proofs at a time, start with it, and
`make lint` and `make elab` run beside the builds. Once the instrumented builds
are done, `make mutants` runs, and `make test-build` compiles the large
build's unit testbenches beside it, because `make mutants` builds only the
small build's ones unmutated. The proofs run at
the priority of the simulations (`NICE=0`), because their limits are
wall-clock times. `make test` runs in two parts. The unit tests
(`REUSE_MUTANTS=1`) start as soon as their testbenches are built, and run
the small build's unit tests on the unmutated binaries of `make mutants`,
which are compiled with `--output-groups 0 -fno-dfg`. The top-level tests
(`REUSE_COVERAGE=1`) follow the coverage run and take its verdicts, so
every top-level test runs once. The run adds both summaries into one
line. Nothing is kept from one run to the next. The run ends with the
CPU time of every step it waited for, from which you can estimate its
length on fewer cores.

`make formal` keeps one queue of jobs and starts the first job whose
preparation is done, so a proof never waits for a shorter one. The queue
holds the reads of both harnesses, the Verilator harness builds and the two
unit testbench runs first. The slice and unit proofs follow in one order,
by their limits from the longest down, where a task listed in
`formal/known_failures.list` counts twice its limit because it runs to the
end of it. Each start state's preparation comes just ahead of its tasks,
and the short Verilator runs of the harnesses come last. A task whose
preparation failed is reported as failed.

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, ccache, rumur (Debian package) and the OpenROAD flow with the ASAP7
platform.

## Measured results

Every figure below was printed by the make target named beside it. The
latency and throughput figures come from the top-level testbench, whose
fabric hop of 4 cycles lies inside every credit loop in both directions
(interface specification, Link credits), with 12 credits returned on each
outbound link and an 80-cycle memory for the streaming tests. The synthesis figures
are before placement, at the slow corner, with an ideal clock; the commit of
each is given in `syn/README.rst`.

| Figure | Target | Small build | Large build | Measured by |
|---|---|---|---|---|
| Request to AXI AR on a filter miss | at most 8 cycles | 8 | 8 | `make test` (`top lat_ar`) |
| Request to forwarding snoop | at most 9 cycles | 9 | 9 | `make test` (`top lat_snp`) |
| R-channel use, 8 agents streaming read misses, empty filter | 45% small, 85% large | 45.0% | 100.0% | `make test` (`top perf_stream`) |
| R-channel use as above, every filter way valid at the start | 45% small, 85% large | 45.0% | 100.0% | `make test` (`top perf_stream_full`) |
| R-channel use, 8 agents reading random sets, empty filter | 45% small, 85% large | **44.96%** | 99.71% | `make test` (`top perf_stream_random`) |
| R-channel use on random sets, every filter way valid at the start | 45% small, 85% large | **44.99%** | 99.85% | `make test` (`top perf_stream_random_full`) |
| R-channel use, 8 agents streaming into 64 full sets whose victims are still held in E, so every line read recalls one line as SnpRespData | 45% small, 85% large | 45.00% | 100.0% | `make test` (`top perf_stream_held`) |
| REQ flits a cycle at the port, I/O agent always ready | one a cycle (interface specification) | 1.000 | 1.000 | `make test` (`top link_req_rate`) |
| DAT flits a cycle, a burst of WriteData | one a cycle (interface specification) | 1.000 | 1.000 | `make test` (`top link_dat_burst`) |
| Inbound RSP lanes in use, full-filter stream | none | 1,200 cycles with none, 8,600 with one, 200 with two | 2 flits in every cycle | `make test` (`top perf_stream_full`) |
| One line hammered with ReadUnique for 20,000 cycles, completions per agent max minus min | at most 1, no request retried twice | 1 | 1 | `make test` (`top perf_hammer`) |
| The same with the trackers exhausted by background reads | at most 1, no request retried twice | 1, with 3,405 RetryAck and CreditGrant | 1, with 5,238 RetryAck and CreditGrant | `make test` (`top hammer_retry`) |
| Writes of one I/O stream in flight at once (150-cycle snoop answers) | at least 8 (test plan) | 13 | 13 | `make test` (`top io_stream_rate`) |
| Worst setup slack at 600 MHz, before placement | 0 or more | +33.4 ps (commit 9b641fc) | +52.0 ps (commit 17f604a) | `make synth` (`SYNTH_BY_UNIT=0`) |
| Cells, flops, RAM macros, one slice, flat | about 60,000 cells to route whole | **172,166**, 29,474, 74 (commit 9b641fc) | **332,271** cells, 47,397 flops, 234 macros (commit 17f604a) | `make synth` (`SYNTH_BY_UNIT=0`) |
| Gate-level run of the synthesized netlist from X | passes | passes on the flat netlist of commit 8bb2c9f (153,076 cells), every control output known after reset | | `scripts/run_gls.sh` |
| Layout | every net routed, no DRC error, no negative slack at WC and BC | **not finished**: the whole slice of commit ae3c6ba ran alone on the machine and was stopped in global routing after 1 h 43 min; after clock tree synthesis and repair -694.4 ps setup and -1,042.4 ps hold at WC, mostly port paths carrying the clock tree's insertion delay (-411.9 ps between registers); the write queue, the port reference and the clock pin that follow were not placed | unit by unit: **3 of 12 pass** (`shn_rsp_rx`, `shn_maint`, `shn_egress`, commit 07cb23b); `shn_snoop` and `shn_databuf` were stopped in routing, seven units were not placed | `make pnr` (`DESIGNS=slice_layout UNITS=...`) |
| Coverage of the design | 90% line and branch | 99.5% line, 98.3% branch, 95.7% toggle (110 top-level tests) | 99.5% line, 98.2% branch, 96.2% toggle (106 top-level tests) | `make coverage` (Verilator's statement blocks, commit 8bb2c9f) |
| Cover points of the test plan | every bin hit, or excluded with its reason | 119 of 119 bins hit in both builds together, none excluded (commit 8bb2c9f) | | `make coverage` |
| Mutants of the table | every one killed, proved equivalent or one of at most two waived | 79 rows: 69 killed, 9 proved equivalent (M18, M19, M21, M25, M39, M46, M48, M67, M68), 1 waived (M71); M56 is killed by an assertion of the ingress unit test and has left the list of `make mutants-equiv`, whose eqy proof no longer closes on the rewritten resend grant match (partition `wait_head_q`); 12.3 minutes in CI (commit 8bb2c9f) | | `make mutants`, `make mutants-equiv` |
| Protocol model, four cut-down variants | each within 5 minutes | 33,947 to 516,823 states, no error, 3 s to 46 s each (commit a4ceacd) | | `make model` |
| Filter pipeline model, write queues of two and one | passes | 485,853 and 393,374 states, no error, 22 s and 19 s (commit a4ceacd) | | `make model` |
| Grant model, four variants, and the bound grants of the architecture | each within 5 minutes, the bound grants deadlock | 75,663 to 205,830 states, no error, 7 s to 48 s each; the bound grants, and a never-retried request that waits for an available tracker, deadlock at 3 agents and 2 trackers (commit a4ceacd) | | `make model` |
| Formal, 2 agents, 2 colliding lines in a one-way filter, 4 trackers | proofs | link credits per lane proved by k-induction on the slice; exact-once snoop responses, one snoop job per eviction entry, the FIFO queue view, the tracker arbiter bound and tracker completion within `RemainMax` proved by k-induction in unit harnesses; filter agreement proved by k-induction at depth 3 in a unit harness cut down to one set (smtbmc yices, 83 s in CI), with BMC to depth 18 there (142 s) and in the two-set unit harness, where induction stays undecided; one active tracker per line split in two unit harnesses, the hazard unit's chain properties (one head, one link and one tail per line, with the port rules the tracker table relies on) proved by k-induction at depth 1 (528 s in CI) and the tracker table's chain head property undecided by abc pdr (six of its eight properties proved by frame 11, two open at frame 15 after 600 s), the combined harness of ingress, hazard unit and tracker table undecided by induction and by BMC to depth 18; on the slice, tracker, grant, filter and conformance BMC to depths 22, 16, 18 and 16 from reset; snoop BMC 12 from five recorded states; atomic and offboarding ends BMC 10 from recorded states; completion within 160 cycles on the slice undecided | | `make formal` |

## Known issues

- `make pnr` does not pass, so this is not a release. The whole small
  slice of commit ae3c6ba ran through the full flow alone on the machine
  (`make pnr DESIGNS=slice_small`, 7 threads, a 45% floorplan), beside one
  single-threaded job at a time. It was stopped after 1 hour 43 minutes in
  global routing, which was still removing overflow (iteration 8 of 30,
  mostly on nets of the filter pipeline), so that the machine could place
  units of the layout build. After detailed placement the worst setup
  slack at WC was -457.7 ps, from the filter pipeline's per-bank write
  select register through about 18 buffers of wire into a bank's write
  data. After clock tree synthesis and timing repair it was -694.4 ps
  setup and -1,042.4 ps hold, with 2,183 failing setup endpoints and
  10,302 hold violations. Most of these are port paths: the clock tree
  took about 1,020 ps from `clk_i`, whose pin sat at a corner of the die,
  while the port delays of `syn/constraint.sdc` counted from the edge at
  `clk_i`, so every output carried the tree's insertion delay and every
  input failed hold by it. The worst path between registers was -411.9 ps
  (the same write select). Three changes follow on this RTL, none of them
  placed yet. The write queue holds its images in one flop array, and
  each bank takes its write data from a write word register of its own,
  so neither a register file macro nor the write select register drives
  the bank write data. After clock tree synthesis the port delays count
  from the clock at the flop of median latency, and `clk_i` is placed in
  the middle of an edge (synthesis and layout guide, Port timing after
  clock tree synthesis). On the same placement, clock tree runs without
  repair gave -9.1 ps setup from inputs, +72.7 ps to outputs and
  -112.2 ps hold from inputs at WC, and 226 ps less insertion delay. The
  layout synthesis now passes the 1,667 ps period to ABC, which it did not
  find in the constraints before. Other families named after placement
  of earlier RTL stay open: the active mask of the maintenance block
  through the head decision of ingress (-71.5 ps, kept there because a
  buffered read of the departing agent must be refused at the head), the
  eviction engine's valid into the writeback buffer compare (-65.7 ps) and
  the bank read data into S3 (-35.9 ps).
- Synthesis copies that carry `keep` are merged when their inputs are the
  same, because the slang front end of Yosys drops the attribute. The
  per-column request registers of the filter banks therefore end up as one
  copy per bank in the layout netlist. Copies that must stay apart differ
  in their cells instead (the AXI master's compare address has a reset for
  this reason).
- The small build reaches 44.96% R-channel use on random sets and 44.99%
  with a full filter on random sets, against its 45% target (`make test`,
  `small top perf_stream_random` and `perf_stream_random_full`), and the
  sequential streams reach exactly 45.0%. This is the best figure after
  two attempts. All trackers are busy in these tests, so every read is
  retried once, and a tracker is held for 100 cycles, set by the CompAck
  round trip. With one QoS class in use 45 trackers can be held, so 45%
  is the bound of that hold. The counted grants send the CreditGrant in
  the same cycle as before, one cycle after the R beat, so they gave no
  cycle back to the hold. A tracker released at its last data, with
  acknowledgment entries holding the line until CompAck, was built and
  measured outside the main line and did not shorten the hold in the
  retry regime of these tests. Both tests are listed in
  `dv/tests/known_failures.list`.
- The progress of a request waiting at the head of the REQ buffer rests on
  three agent rules of the interface specification (Agent rules, rules 10
  to 12): CompAck, snoop responses and WriteData are never held back for a
  REQ credit or for a request of the agent's own, every CreditGrant is
  answered by exactly one resend, and an offboarded agent powers down only
  after it has sent every CompAck it owes. The home does not detect an
  agent that breaks them, and the slice can then hang (design review,
  DR-20, DR-21 and DR-23).
- A request that is never retried takes a free tracker even when a grant
  counts on it, so the resends of that pool then wait at the head of the
  REQ buffer until a tracker of the pool completes, and every request
  behind them waits too. A long run of such requests, for example the
  WriteBacks of a departing cluster, stops the grants of its pool for its
  length. No grant of any class is made in a cycle in which such a request
  takes a tracker, so a source that keeps sending never-retried requests
  at one a cycle (an undefined node, an inactive agent, or requests with
  `allow_retry` clear and no grant) stops every CreditGrant of the slice
  for as long as it sends, even while reserved trackers are free (design
  review, DR-33). No test covers this yet.
- A line granted with an RRESP error holds the data that R returned, and
  the home ignores `err` on SnpRespData. When such a line is later recalled
  from its owner by an Atomic or a WritePartial, R's data is taken as the
  current line and written to memory without the error flag, as the
  specification allows. `random_all` and `random_axi_err` have their
  agents drop a line granted with the error flag, because the reference
  model does not follow R's data. An agent that kept such a line could
  upgrade it with CleanUnique and write R's data back as good, which the
  reference model would then report as a stale read.
- When a forwarding read finds that its owner dropped the line, a filter
  eviction can take the entry before the read's second pass removes that
  owner. The eviction then sends SnpCleanInv to the owner, which answers
  SnpResp I. This costs one snoop and logs nothing. The reference model
  applies the active-agent mask when a transaction starts rather than at
  its lookup. For a request sent before an agent's return it therefore
  takes a coarse group's SnpInv to the returning agent as optional, because
  that lookup can fall on either side of the active writes (large
  `random_all` seed 1 reaches this window on this release).
- Of the five properties, link credit conservation (per RSP lane) is
  proved unbounded on the whole slice by k-induction, and exact-once snoop
  responses by k-induction on the snoop unit with the response receiver in
  a unit harness (`make formal`). Tracker completion is proved by
  k-induction at depth 5 on the tracker table in a unit harness: every
  tracker is released within `RemainMax` (347) cycles of its allocation
  under the environment bounds the formal guide states. Unit harnesses also
  prove one snoop job per eviction entry, the FIFO behind the snoop
  harness's queue view and the service bound of the tracker arbiters.
  Those unit proofs rest on assumptions at the unit inputs, and the formal
  guide's table of compositional proofs lists which of them no neighbour's
  proof discharges, among them the decision, memory and wake bounds of the
  completion proof. Filter agreement is proved by k-induction at depth 3
  in a unit harness of the filter pipeline and the eviction engine cut
  down to one set, one way and bank 0 (`COMP=sfset make formal`), with
  invariants on every pipeline stage, the write queue, the bank and the
  eviction entries, under the agreement harness's rules at its inputs.
  One active tracker per line is bounded after two attempts at an
  induction proof. Its unit harness (ingress, hazard unit and tracker
  table) has a passing base case, but its induction step at depth 2 did
  not finish within 2,400 s. Its cover task `again` reaches a second
  complete transaction on one line by step 16, but BMC of the same harness to depth 18
  (`COMP=line COMP_TASKS=bmc make formal`, smtbmc yices) had checked
  steps 0 to 12 after 5 minutes and was still in step 13 after 20
  minutes, so the requirement's fallback depth is missed for this
  property. The property is also split in two smaller unit harnesses.
  On the hazard unit alone, at most one settled entry of a line does not
  wait, every waiting entry names a settled entry of its own line and
  every line has one tail. This is proved by k-induction at depth 1 with
  its chain invariants (`shn_comp_hazard`, smtbmc bitwuzla, 90 s), under
  the rules of ingress, the filter pipeline and the eviction engine that
  the formal guide names. The proof holds at every depth, including the
  two complete transactions on one line that its cover task reaches in
  step 6. On the tracker table, with the hazard unit's outputs held to the
  port rules that the hazard proof establishes, the check that a tracker
  starts a lookup, a snoop job or a memory access only at the head of its
  chain (`shn_comp_head`) is undecided. Two invariants were added
  after the first induction attempt, each passing BMC from reset: a busy
  tracker with an error has no lookup and no head flag, and a tracker is
  posted only after its write was sent. With them, k-induction at depth 6
  (smtbmc yices) still fails its induction step, now on a start state in
  which the write arbiter's output register holds a tracker that owes no
  write, and abc pdr proves five of the eight properties within 110 s
  (the write, arbiter and record properties were still open in frames 13
  to 15 when it stopped at 300 s). These were the two attempts at closing
  it. In every failed induction run yices stopped with an internal error
  after writing the trace, so sby reports ERROR instead of FAIL.
  Both sets of checks also run as concurrent assertions bound into the
  hazard unit and tracker table testbenches, which pass.
  Both filter agreement harnesses pass BMC to depth 18 from reset, and
  their cover points show two complete transactions on one line by step
  16. The induction step of the two-set harness, whose second line may lie
  in another set and bank, still fails at depth 4, because the invariants are
  stated for set 0 only. On the slice, one active
  tracker per line, retry and grant credits, filter agreement and
  conformance pass BMC from reset on the formal configuration to depths
  22, 16, 18 and 16, and completion within 160 cycles passes BMC to depth
  20 and is undecided. That slice bound is stated, not derived, because
  the unit proofs bound no eviction entry ahead of a tracker and no wait
  before allocation. Two complete transactions on one line of the slice
  from reset, the second forwarded, need a depth of about 41, which BMC
  does not reach on the slice. The snoop property is also checked by BMC to
  depth 12 from five start states recorded in Verilator runs, and every
  property through the end of an Atomic and of an offboarding to depth 10
  from recorded states. These are bounded checks from named states, not
  proofs. The undecided tasks are listed in `formal/known_failures.list`.
- One part of the tracker arbiter harness's invariant compares the
  arbiter's in-pipeline vector with the group and output registers it is
  decoded from, so that part cannot fail. It is kept as a strengthening
  term of the k-induction, and the service bound, the stall bound and the
  check that no request sits in both registers can fail.
- Write queue mutant M71 survives its unit test and is the one waiver in
  `dv/mutants/known_survivors.list`. It sets the S1 queue-read flag at
  reset, so S2 selects a queue word in the second cycle after reset
  although it holds no lookup. That word reaches only payloads whose valid
  is low and one free queue slot, so the mutant is equivalent only with
  each payload masked by its valid, and a whole-pipeline eqy proof of that
  did not finish in two minutes. M32 left the table, because its line
  moved into the shared round-robin function, where M59 plants the same
  fault. `make mutants-equiv` proves M18, M19, M21, M25 and M39
  equivalent on the small build's parameters and M46, M48, M67 and M68 on
  the formal build's, each with the RAM wrappers read as black boxes whose
  ports are compared, and every bit of a matched net in one partition. M67 changes only the input of an assertion, which
  synthesis removes, so its proof does not show that the queue never holds
  three images of one set.
- The protocol model (`make model`) passes only as four cut-down variants,
  which the specification's design review (Model variants) describes. No
  variant combines three caching agents with filter evictions, so that
  case is covered only by simulation (`evict_coarse`, `random_evict`).
- The grant model (`make model`, four variants) has at most two classes and
  three trackers, no cycle timing, no space check of the RSP queue, no
  error answers and no offboarding steps, and it assumes that a busy
  tracker completes without a REQ flit. Its liveness check shows that
  every request can be served from every state, not that it is served
  under every schedule.
- The cover point bins of an owner recorded in O requesting its line need
  an agent that breaks agent rule 5, which `owner_rerequest` does on
  purpose.
- `.ci/run` misses the aim of half an hour. Its last run, on a clean clone
  of commit 8a62246 with an empty HOME on 8 cores, had run 36 minutes and
  was still in `make mutants` (75 of 79 rows done, every one killed) and
  the large build's coverage tests when main was last updated. Up to then
  lint
  and elaboration passed, every coverage test passed but the two listed
  known failures, every formal task that had ended passed or is listed,
  and `make mutants-equiv` proved 9 of 10 rows. It failed on M56, which
  the ingress unit test kills and which commit 4451de3 takes off the list
  of proofs. The whole run was not repeated on 4451de3.
- The RAM wrappers' assertions are not disabled during reset, so a unit
  testbench that holds reset low from time 0 without a clock edge sees
  `raddr_in_range_a` fire on random initial values. The testbenches drive
  reset with an edge.
- In the formal harness the Yosys replay of an offboarding run ends it in
  cycle 38, while the same choices in Verilator end it in cycle 29. The
  cause was not found, and the offboarding start state of the end checks
  is placed by the Yosys timing.
- The home lowers AXI `r_ready` only while a read beat waits in the AXI
  master (for the data buffer's write port or for a read error to be
  logged) and `b_ready` only while a write error waits to be logged, so
  `backpressure_links` holds R and B back on the memory side instead.
- In `retry_qos` every class is granted while all four saturate both
  slices, but in the large build a class 0 retry waited 2,726 cycles on
  average and 7,430 at most (`make test`, `large top retry_qos`). The
  specification sets no bound on that wait.
- `atomic_rows` takes its expected values from the same function of the
  reference model that computes atomic results. Only `atomic_corner` and
  `dr1_atomic_operand` check values worked out by hand.
- In the data buffer, fabric data always wins its write port. A memory or
  atomic write that waits makes the home hold back its DAT credits, so it
  is taken within 13 cycles (`make test`, `unit rsp_rx` and
  `unit databuf`), and R stops behind a waiting memory beat meanwhile.
  A clean SnpRespData of an eviction is written to its slot although it is
  then dropped, so in a full-filter stream whose victims are still held the
  write port is busy in every cycle, and an Atomic or a read whose data
  must go through its slot stops R for up to those 13 cycles (design
  review, DR-30).
- Offboarding waits for every tracker active when it starts, and at its
  end for every snoop response still owed to a transaction or eviction that
  owes any, not only the departing agent's. A flush waits only for its own
  eviction.
- The testbench dates the end of an offboarding by the rise of `irq_o`,
  with only the offboarding interrupt enabled. When both slices show
  `OFFB_DONE` after one rise, the later end is known only from polling over
  APB, so a snoop to the departing agent in the few cycles before that poll
  would not be caught.
- The top-level testbench reads the filter through hierarchical paths, so it
  cannot run on the flat synthesized netlist. The gate-level check
  (`scripts/run_gls.sh`) runs its own ReadShared miss and forwarding read
  instead, and passes on the small netlist of commit 79f2a74.
