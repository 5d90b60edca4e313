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
- Request ingress with link credits, four QoS classes with one reserved
  tracker each, RetryAck and CreditGrant in FIFO order per class.
- Line CAM over every tracker and eviction entry with FIFO chains per busy
  line, so same-line requests are served in arrival order and never refused.
- One tracker FSM per transaction (128 or 48), completing only when
  everything owed has arrived.
- Snoop-filter pipeline (S0 to S5) on four single-port banks per slice, true
  LRU over 16 ways, SECDED on every entry and on the LRU state, and an
  initialization sweep after reset. The banks register their request at
  every macro column, and the write queue keeps its set images in a
  register file, drains the oldest write whose bank is not being read, and
  holds a set at S0 until its write has drained.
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
| `make test` | every unit and top-level test in `dv/tests/tests.list`, ending with an `N passed, N failed` line; with `REUSE_COVERAGE=1` it takes a top-level test's verdict from the last `make coverage` run when that run's binary is up to date |
| `make formal` | the SymbiYosys proofs and their concurrent forms in Verilator; fails on any failed or undecided task not listed in `formal/known_failures.list` |
| `make mutants` | every row of `dv/mutants/mutants.tsv`, each on a copy: its unit test, then its top-level tests and `dv/mutants/smoke.list` if the row names them; fails on a survivor that is not proved equivalent, and on any build error, time-out or test that fails unmutated |
| `make mutants-all` | `make mutants` with no unit filter (`MUTANT_UNITS` picks units) |
| `make mutants-equiv` | the eqy proofs of the mutants listed in `dv/mutants/equivalent.list` |
| `make coverage` | line, branch and toggle coverage of the top-level tests of both builds by module, each build alone and both merged, failing below 90% line or branch in any of them, and the test plan's cover points from the same runs, failing on any bin without a hit that is not excluded in `dv/coverage/cover_exclusions.list` (`COVERAGE_BUILDS` picks the builds) |
| `make model` | the rumur protocol and filter-pipeline models (outside CI) |
| `make synth` | synthesis and timing of the full-size builds, with a table by unit; `SYNTH_TOP` synthesizes one unit alone (outside CI) |
| `make pnr` | the OpenROAD flow, whole slice or unit by unit (outside CI) |

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make mutants`,
`make coverage` and `make test REUSE_COVERAGE=1`, with `make formal` and
`make mutants-equiv` running beside them, and then waits for the proofs;
the test command is `make test`. `make test` builds each testbench once and
runs the tests in parallel on every core (`JOBS=N` sets the count). In CI
each top-level test runs once, on the coverage binary of its build, and
`make test` builds and runs only the unit tests and takes the top-level
verdicts over. On 8 cores shared with a layout run, the earlier `.ci/run`
took 33.2 minutes on a clean clone: `make lint` 47 s, `make elab` 29 s,
`make mutants` 3.6 minutes and `make coverage` of the small build 11.4
minutes while `make formal` and `make mutants-equiv` ran beside them for 22
minutes each, then, after waiting for the proofs, `make test` (189 tests,
one of them a listed known failure) about 10 minutes. The present `.ci/run`
has not been timed as a whole (see the test plan, CI time). A
machine with 2 cores takes about four times as long.
The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, ccache, rumur (Debian package) and the OpenROAD flow with the ASAP7
platform.

## Measured results

Every figure below was printed by the make target named beside it. The
latency and throughput figures come from the top-level testbench (fabric hop
of 4 cycles, 80-cycle memory for the streaming tests). The synthesis figures
are before placement, at the slow corner, with an ideal clock; the commit of
each is given in `syn/README.rst`.

| Figure | Target | Small build | Large build | Measured by |
|---|---|---|---|---|
| Request to AXI AR on a filter miss | at most 8 cycles | 8 | 8 | `make test` (`top lat_ar`) |
| Request to forwarding snoop | at most 9 cycles | 9 | 9 | `make test` (`top lat_snp`) |
| R-channel use, 8 agents streaming read misses, empty filter | 45% small, 85% large | 45.0% | 100.0% | `make test` (`top perf_stream`) |
| R-channel use as above, every filter way valid at the start | 45% small, 85% large | 45.0% | 100.0% | `make test` (`top perf_stream_full`) |
| R-channel use, 8 agents reading random sets, empty filter | 45% small, 85% large | **44.96%** | 99.9% | `make test` (`top perf_stream_random`) |
| R-channel use on random sets, every filter way valid at the start | 45% small, 85% large | **44.98%** | 99.8% | `make test` (`top perf_stream_random_full`) |
| One line hammered with ReadUnique for 20,000 cycles, completions per agent max minus min | at most 1, no request retried twice | 1 | 1 | `make test` (`top perf_hammer`) |
| The same with the trackers exhausted by background reads, completions per agent max minus min | at most 1, no request retried twice | 1 (82 to 83, 647 requests of the line retried) | 1 (10 to 11, 671 retried) | `make test` (`top hammer_retry`) |
| Writes of one I/O stream in flight at once (150-cycle snoop answers) | at least 8 (test plan) | 14 | 14 | `make test` (`top io_stream_rate`) |
| Write rate of one I/O stream, 150-cycle snoop answers | none | 54.8 per 1,000 cycles | 54.8 per 1,000 cycles | `make test` (`top io_stream_rate`) |
| Worst setup slack at 600 MHz, before placement | 0 or more | +7.7 ps | **-286.1 ps** (commit 2874e85) | `make synth` |
| Cells, flops, RAM macros, one slice, flat | about 60,000 cells to route whole | **133,580**, 19,965, 110 | **333,003**, 51,022, 195 (commit 2874e85) | `make synth` |
| Coverage of the design, small build | 90% line and branch | 99.6% line, 97.4% branch, 94.5% toggle (Verilator's statement blocks, 80 tests) | | `make coverage` |
| Cover points of the test plan | every bin hit, or excluded with its reason | 115 of 115 bins hit (108 in the small build, 7 large-only from three large tests), none excluded | | `make coverage` |
| Mutants of the table | every one killed, proved equivalent or one of at most two waived | 37 of 37 rows: 33 killed, 4 proved equivalent (M18, M19, M21, M25), none waived, 3.6 minutes. The later rows M39 to M44 ran only with the other rows of their two units: 4 killed, M39 proved equivalent | | `make mutants`, `make mutants-equiv` |
| Protocol model, four cut-down variants | each within 5 minutes | 33,947 to 516,823 states, no error, 15 s to 266 s each | | `make model` |
| Filter pipeline model, write queues of two and one | passes | 409,868 and 393,374 states, no error, 66 s and 65 s | | `make model` |
| Formal, 2 agents, 2 colliding lines in a one-way filter, 4 trackers | proofs | link credits proved by k-induction; tracker, retry and grant credits (with the reserved tracker of each class), filter agreement and conformance pass BMC to depth 16; snoop passes BMC to depth 12 from five start states recorded in simulation, each reaching a snoop; every property with atomics and APB accesses passes BMC to depth 14; completion undecided | | `make formal` |

## Known issues

- The small build reaches 44.96% R-channel use on random sets and 44.98%
  with a full filter on random sets, against its 45% target (`make test`,
  `top perf_stream_random` and `top perf_stream_random_full`). Its 48
  trackers are all busy in these tests, so every read is retried once and
  the tracker hold includes the grant round trip of the resend. The REQ
  input register adds a cycle to that round trip. Both tests stay in the
  suite and are listed in `dv/tests/known_failures.list`. The sequential
  streams reach exactly 45.0%, with no margin.
- The filter write queue drains a second write beside its oldest one, so
  each filter bank selects its own write data. No synthesis has run since
  that change, and the figures above predate its area.
- The large build missed 600 MHz by 286.1 ps before placement in the last
  flat synthesis that finished (`make synth` on commit 2874e85, which has
  the filter bank request registers but not the later area changes). The
  bank enable path that missed by 1,475 ps is gone, and the worst path now
  runs from the REQ flit input through a line compare to a flop. The REQ
  flit is now registered before any check, and the ingress alone then ends
  every REQ input at a flop (`SYNTH_TOP=shn_ingress make synth
  BUILD=large`, commit 2ac25a0). A flat
  large synthesis takes about two hours, and none of this release's large
  build has finished. The filter pipeline alone meets the clock in the
  large build with +87.4 ps (`SYNTH_TOP=shn_sf_pipe make synth
  BUILD=large`), and this release's small build meets it with +7.7 ps
  (`make synth`).
- The small slice has 133,580 cells flat and 142,856 by unit (`make
  synth`, down from 197,216 by unit), more than twice the routable size of
  about 60,000. `make pnr` on the small slice of commit 0e4196a (before
  this release's response-receiver and tracker changes) placed it whole,
  with its 110 macros at 36% utilization, in 2 hours 22 minutes on two
  cores and under 3 GB. After detailed placement the worst setup slack at
  600 MHz is -733.8 ps (+7.7 ps before placement). The worst path runs from
  the head of the inbound RSP buffer through the CompAck match and the
  tracker release into the free-tracker state of ingress, so releasing a
  tracker in the cycle its CompAck leaves the buffer does not survive
  placement. Clock tree synthesis was still running at the stop, and the
  slice was not routed. The release now goes through a register before it
  reaches ingress, the hazard unit and maintenance, which cuts this path.
  Neither `make synth` nor `make pnr` has been run since.
  The hazard unit (30,350 cells, about half in its line CAM), the filter
  pipeline (27,694) and the tracker table (25,212) are the largest parts.
  Unit by unit, the large layout build's hazard unit of commit 5b01e6a
  synthesized to 76,883 cells and passed global routing with +2.1 ps of
  setup and +4.2 ps of hold slack in 2.4 GB (`UNITS=shn_hazard make pnr` on `slice_layout`, with the flow's memory limit raised to 8,192 bits for the line CAM that this commit still wrote as an array). The egress unit of
  commit e943615 routed with no DRC error, +243.2 ps of setup slack at WC
  and -69.8 ps of hold slack at its ports (`UNITS=shn_egress make pnr` on
  `slice_layout`, described in Implementation flow, Layout). The other
  units were not placed.
- The protocol model (`make model`) passes only as four cut-down variants,
  which the specification's design review (Model variants) describes. No
  variant combines three caching agents with filter evictions, and three
  further cuts of that case did not finish in 300 s, so it is covered only
  by simulation (`evict_coarse`, `random_evict`).
- Write queue mutants M40 and M42 survive their unit test and are listed in
  `dv/mutants/known_survivors.list`. Each extends a loop one past the last
  slot, whose extra iteration only writes out of range, but `make
  mutants-equiv` did not finish for them (23,544 partitions, about 1,200
  proved in ten minutes).
- Of the formal proofs (`make formal`) only link credit conservation is
  unbounded (k-induction). Tracker, retry and grant credits (with the
  reserved tracker of each class), filter agreement and conformance pass
  BMC to depth 16. The first snoop leaves the slice in cycle 28 at the
  earliest, so the snoop property is checked by BMC to depth 12 from five
  start states taken a few cycles before or after a snoop of recorded
  Verilator runs. That is a bounded check from named states, not a proof,
  and a state more than 12 cycles from all five is not checked. The
  completion bound of 128 cycles is undecided and listed in
  `formal/known_failures.list`, which lets `make formal` pass. `abc pdr` of
  the tracker, grant and completion properties stopped at its limit of
  2,700 to 3,000 s without a result (run by hand, `TASKS=pdr`), and
  k-induction of the tracker property with added invariants failed its
  induction step. The extended harness with atomics and APB accesses
  reaches BMC depth 14, which covers an Atomic's lookup and memory read but
  not its DataReq or CompData, nor the end of an offboarding; those are
  checked only by its Verilator runs.
- `make mutants-equiv` proves M18, M19, M21 and M25 (loop bounds one past
  the last element) equivalent on the small build's parameters only. It
  takes about 22 minutes beside the other CI steps.
- `make coverage` now measures the top-level tests of both builds, but
  the line and branch coverage of the large build has not been measured
  yet, so its coarse sharer logic is checked only by the sharer format
  cover points. The bins
  of an owner recorded in O requesting its line need an agent that breaks
  agent rule 5, which `owner_rerequest` does on purpose.
- `perf_hammer` never exhausts the trackers (8 or 64 agents against 48 or
  128 trackers), so it shows no retries. `hammer_retry` repeats the hammer
  with background reads that keep the trackers taken, so that the line's
  requests are retried and granted.
- `.ci/run` took 33.2 minutes in its earlier form, against the aim of half
  an hour. It now runs `make test` before waiting for the proofs and runs
  each top-level test once, but it has not been timed in this form, and
  the proofs alone keep it above about 23 minutes.
- The response receiver now checks the source of a CompAck and a WriteData
  against the tracker's requester, which it keeps in flops (128 by 7 bits
  in the large build). Alone in the large build it meets 600 MHz with
  +207.7 ps (`SYNTH_TOP=shn_rsp_rx make synth BUILD=large`), but the
  CompAck release path through it into the tracker table was not timed
  flat, because no flat synthesis of this release was run.
- The home never lowers AXI `b_ready` or `r_ready`, so `backpressure_links`
  holds R and B back on the memory side instead.
- In `retry_qos` every class is granted while all four saturate both
  slices, but in the large build a class 0 retry waited 2,726 cycles on
  average and 7,430 at most (`make test`, `large top retry_qos`). The specification sets no bound on that wait.
- `atomic_rows` takes its expected values from the same function of the
  reference model that computes atomic results. Only `atomic_corner` and
  `dr1_atomic_operand` check values worked out by hand.
- In the data buffer, fabric data always wins its write port, so a long
  run of inbound data can hold off the atomic unit's and the memory side's
  slot writes.
- Offboarding waits for every tracker active when it starts, and at its
  end for every snoop response still owed to a transaction or eviction that
  owes any, not only the departing agent's. A flush waits only for its own
  eviction.
- A line granted with an RRESP error holds the data that R returned, and
  the home ignores `err` on SnpRespData. When such a line is later recalled
  from its owner by an Atomic or a WritePartial, R's data is taken as the
  current line and written to memory without the error flag.
  `random_all` therefore has its agents drop a line granted with the error
  flag, because the reference model does not follow R's data. In the large
  build the test passes with seeds 1 to 4 (`Vtb +TEST=random_all
  +SEED=<n>`).
- When a forwarding read finds that its owner dropped the line, a filter
  eviction can take the entry before the read's second pass removes that
  owner. The eviction then sends SnpCleanInv to the owner, which answers
  SnpResp I. This costs one snoop and is accepted by the reference model.
- The testbench dates the end of an offboarding by the rise of `irq_o`,
  with only the offboarding interrupt enabled. When both slices show
  `OFFB_DONE` after one rise, the later end is known only from polling over
  APB, so a snoop to the departing agent in the few cycles before that poll
  would not be caught.
- The top-level testbench reads the filter through hierarchical paths, so it
  cannot run on the flat synthesized netlist. The gate-level check
  (`scripts/run_gls.sh`) runs its own ReadShared miss and forwarding read
  instead.
