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

- Four-channel credited fabric interface (REQ, SNP, RSP, 512-bit DAT).
- Request ingress with link credits, four QoS classes with one reserved
  tracker each, RetryAck and CreditGrant in FIFO order per class.
- Line CAM over every tracker and eviction entry with FIFO chains per busy
  line, so same-line requests are served in arrival order and never refused.
- One tracker FSM per transaction (128 or 48), completing only when
  everything owed has arrived.
- Snoop-filter pipeline (S0 to S5) on four single-port banks per slice, true
  LRU over 16 ways, SECDED on every entry and on the LRU state, a write
  queue with forwarding, and an initialization sweep after reset.
- Filter eviction engine: the LRU victim of a full set moves to an eviction
  buffer (32 entries large, 16 small), is back-invalidated in its line's
  chain, and its dirty data is written to memory.
- Directory repair: an owner that answers a forwarding snoop without the
  line is removed from the entry by a second filter pass, so
  `ErrFwdMissing` means a real loss. A line sent to the home instead of
  being forwarded answers the requester and is written to memory.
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
| `make test` | every unit and top-level test in `dv/tests/tests.list`, ending with an `N passed, N failed` line |
| `make mutants` | the drawn mutants of the units whose own unit tests pass, each on a copy (`dv/mutants/mutants.tsv`) |
| `make model` | the rumur protocol and filter-pipeline models (outside CI) |
| `make formal` | the SymbiYosys proofs (outside CI) |
| `make synth` | synthesis and timing of the full-size builds, with a table by unit (outside CI) |
| `make pnr` | the OpenROAD flow (outside CI) |

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make mutants` and
`make test`; the test command is `make test`. `make test` builds each
testbench once and runs the tests in parallel on every core (`JOBS=N` sets
the count). On 8 otherwise idle cores `.ci/run` took 12.2 minutes, of
which `make test` (133 tests, 6 of them listed known failures) took about
7.6 minutes, most of it in building the two top-level testbenches. A
machine with 2 cores takes about four times as long.
The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
rumur (Debian package) and the OpenROAD flow with the ASAP7 platform.

## Measured results

Every figure below was printed by the make target named beside it. The
latency and throughput figures come from the top-level testbench (fabric hop
of 4 cycles, 80-cycle memory for the streaming tests). The synthesis figures
are before placement, at the slow corner, with an ideal clock, and come from
earlier commits than this release (see `syn/README.rst`).

| Figure | Target | Small build | Large build | Measured by |
|---|---|---|---|---|
| Request to AXI AR on a filter miss | at most 8 cycles | 7 | 7 | `make test` (`top lat_ar`) |
| Request to forwarding snoop | at most 9 cycles | 8 | 8 | `make test` (`top lat_snp`) |
| R-channel use, 8 agents streaming read misses, empty filter | 45% small, 85% large | **44.5%** | 100.0% | `make test` (`top perf_stream`) |
| R-channel use as above, every filter way valid at the start | 45% small, 85% large | **44.1%** | **50.0%** | `make test` (`top perf_stream_full`) |
| One line hammered with ReadUnique for 20,000 cycles, completions per agent max minus min | at most 1, no request retried twice | 1 | 1 | `make test` (`top perf_hammer`) |
| Writes of one I/O stream in flight at once (150-cycle snoop answers) | at least 8 (test plan) | 13 | 13 | `make test` (`top io_stream_rate`) |
| Write rate of one I/O stream, 150-cycle snoop answers | none | 51.9 per 1,000 cycles | 51.9 per 1,000 cycles | `make test` (`top io_stream_rate`) |
| Worst setup slack at 600 MHz | 0 or more | +120 ps (before this release's units) | **-1,475 ps** | `make synth` |
| Cells, flops, RAM macros (one slice, flat) | 55,000 cells small | 238,672, 37,854, 38 (before this release's units) | 275,954, 42,205, 159 | `make synth` |
| Protocol model, four cut-down variants | each within 5 minutes | 33,947 to 516,823 states, no error, 11 s to 200 s each | | `make model` |
| Filter pipeline model | passes | 78,207 states, no error, 14 s | | `make model` |
| Formal, 2 agents, 2 lines, 4 trackers | proofs | tracker, credit, filter and conformance pass BMC to depth 20; snoop and completion undecided | | `make formal` |

## Known issues

- The small build streams at 44.5% R-channel use with an empty filter and
  44.1% with a full one, against its 45% target, and the large build
  reaches 50.0% with a full filter against 85% (`make test`, `top
  perf_stream` and `top perf_stream_full`). The register in front of S0
  added one cycle from request to AR, which costs the small build about
  half a point, and with a full filter every miss waits for its victim to
  enter the eviction buffer. The three tests stay in the suite and are
  listed in `dv/tests/known_failures.list`.
- `offboard_inflight` fails in both builds and `offboard` in the large
  build. In the large build a ReadUnique or CleanUnique that finds an O
  entry during offboarding gets its forwarding snoop sent before its
  invalidations are acknowledged, according to the reference model. That
  would be a unique grant ahead of an invalidation, which can corrupt data,
  and it is not yet known whether the filter entry left by the sweep or the
  model is at fault. In the small build, agents hold a line in I after
  offboarding where the model expects S and E. `flush`, `offboard` (small)
  and `offboard_reset` pass.
- The large build misses 600 MHz by 1,475 ps before placement (`make synth`
  on an intermediate commit with the S0 input register). The path runs from
  that register through the S0 choice to one gate that drives the enables of
  all 29 macros of a filter bank row. The RAM wrapper can now register the
  request once per macro column (`RequestReg`), but the pipeline does not
  use it yet, because that needs one more stage before S1. No synthesis of
  this release has finished, so the small build's figures are from before
  the eviction engine, writes, atomics and maintenance were added.
- The small slice is far above the routable size of about 60,000 cells: a
  synthesis by unit gave 176,521 cells, of which the filter pipeline holds
  57,831 (its write queue 32,563 and the set images carried from S2 to S5
  18,172). Tracker fields, byte masks and FIFOs above 512 bits now map to
  register files. `make pnr` was not run on this release.
- The protocol model (`make model`) passes only as four cut-down variants.
  No variant combines three caching agents with filter evictions, the
  message-level model never places an eviction ahead of a waiting
  transaction, and some deliveries are folded into the step that sends
  them (`formal/README.rst`). The whole model did not finish in 300 s.
- The formal proofs are bounded at depth 20 (`make formal`). PDR and
  k-induction did not close for the tracker and credit properties. The
  first snoop leaves the slice in cycle 30, so the snoop property and the
  completion bound are undecided. The harness has no evictions, writes,
  atomics or maintenance yet.
- Mutants M18 and M25 (a loop bound in the hazard unit and one in the
  filter's LRU victim logic moved one past the last element) survive
  `make mutants`. The extra iteration reads or writes out of range, which
  Verilator turns into a zero read or no write, so no two-state simulation
  can see them. They are not proved equivalent, because a four-state read
  gives X. Both are listed in `dv/mutants/known_survivors.list`.
- Only the mutants of units with their own unit tests run in CI. The rest
  need a top-level build each and run with `make mutants-all`, which has not
  been run. Coverage (`make coverage`) is not built yet.
- Not yet tests: DR-6 (`offboard_retry`), retry and credit grant with the
  trackers exhausted in every QoS class, and backpressure on `b_ready` and
  `r_ready` and the inbound channels.
- `atomic_rows` takes its expected values from the same function of the
  reference model that computes atomic results. Only `atomic_corner` and
  `dr1_atomic_operand` check values worked out by hand.
- In the data buffer, fabric data always wins its write port, so a long
  run of inbound data can hold off the atomic unit's and the memory side's
  slot writes.
- Offboarding waits for every tracker and eviction entry active when it
  starts, and for every outstanding snoop response of those transactions,
  not only those of the departing agent. A flush waits for every eviction
  entry in use when it starts.
- The top-level testbench reads the filter through hierarchical paths, so it
  cannot run on the flat synthesized netlist. The gate-level check
  (`scripts/run_gls.sh`) runs its own ReadShared miss test instead.
