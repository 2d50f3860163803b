# Intarsia-LLC

Intarsia-LLC is an 8 MiB, 16-way, four-slice inclusive last-level cache for a
400 GbE SmartNIC, written in SystemVerilog. It serves eight AXI4 client ports
with 256-bit data, keeps lines in four slices of 2048 sets, and talks to
memory through four AXI4 manager ports, one per slice. A host coherence port
and an APB4 configuration port complete the block.

```
 client AXI4 x8 (ports 0-3 packet engines, 0-1 stash; 4-7 core clusters)
        |
 +------v-----------------------------------------------------------+
 | ia_fe: 8 port engines (burst split, slice hash, partition,       |
 |        64-burst read queue in RAM, 64-line reorder buffers)      |
 |        + crossbars                                               |
 +---+--------------+--------------+--------------+-----------------+
     |              |              |              |
 +---v----+    +----v---+    +-----v--+    +------v-+    ia_host_port
 |slice 0 |    |slice 1 |    |slice 2 |    |slice 3 | <- host channels
 | pipe,  |    |        |    |        |    |        |    (credited, 8
 | dir    |    |        |    |        |    |        |    host agents)
 | engine,|    |        |    |        |    |        |
 | tags,  |    |        |    |        |    |        |    ia_cfg <- APB4
 | data,  |    |        |    |        |    |        |    tables, quotas,
 | MSHRs, |    |        |    |        |    |        |    counters, logs,
 | pool,  |    |        |    |        |    |        |    maintenance
 | walker |    |        |    |        |    |        |
 +---+----+    +----+---+    +----+---+    +----+---+    ia_quota: totals
     |              |             |             |        and flags to
  memory AXI4 x4 (one per slice)                          every slice
```

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the review table `doc/design_review.rst` and the test
plan `doc/verification.rst`. The C register header is `sw/ia_llc_regs.h`.

## Building and testing

```
make ci        # lint, elab, formal, mutants, coverage and test, as CI runs them (test last)
make lint      # Verilator -Wall and slang on the full and the reduced build
make elab      # structural check: no latch, loop, undriven or multiply driven net
make formal    # SymbiYosys proofs of small units (dv/formal)
make test      # unit and top-level tests; closes with "N passed, N failed"
make model     # Murphi model checks (outside CI; needs the rumur package)
make synth     # synthesis of the full build, flop counts and slack (outside CI)
make pnr       # place and route of one slice at 256 KiB with the front end (outside CI)
make coverage  # line and branch coverage of the reduced-build tests under Verilator
make coverage-full  # the same with the full-build tests added (outside CI)
make mutant-proofs  # equivalence proofs of the mutants that no test can catch (outside CI)
make victim-partition  # victim partition target on the full build (outside CI, about an hour)
make host-seeds     # seed sweep of the random host tests on one reduced build (outside CI)
make synth-gate-test  # one top-level test on the reduced build's synthesized netlist (outside CI)
```

The team's simulator, synthesis and structural-check commands are defined in
`tools/` (see `tools/README.rst`). CI runs `bash .ci/run`, which installs what
it needs and runs `make ci`.

Two builds are shipped: the full build (`SetsPerSlice=2048`, `PaWidth=40`,
8 MiB) and the reduced build (`SetsPerSlice=256`, `PaWidth=37`, 1 MiB) that
most tests use.

## Features that work

- Eight AXI4 client ports: INCR, WRAP and FIXED bursts, narrow and unaligned
  transfers, lengths up to 256 beats, exclusive accesses answered OKAY,
  same-ID ordering, no interleaving of read bursts, B only after every line
  of the burst is ordered in its slice, SLVERR on beats of poisoned halves.
  Each port serves its reads in AR order, keeps up to 65 read bursts (the
  burst queue sits in a RAM macro) and 16 write bursts awaiting B, and every
  line a burst reads or writes is read or written by one line access, WRAP
  returns included.
- Partition from AxUSER (direct, or through the 256-entry queue table) and
  stash writes on ports 0 and 1 carried to the slices.
- Four slices with the hashed line mapping, a one-operation-per-cycle request
  pipeline (arbitration, lookup, decision and row-write stages in modules of
  their own), an age-ordered 16-entry retry queue, 8-bank tag and data arrays
  in fakeram macros with SECDED and poison, patrol and demand tag scrub, the
  disabled bit and error-set table for uncorrectable tag errors.
- Miss path: 32 MSHRs per slice with read coalescing, a line buffer pool with
  SECDED in four banks, two write-data lanes per slice, dirty eviction with
  write-back, write-through and read bypass when no way is eligible,
  same-address ordering at memory, memory read and write errors.
- Host coherence: the host port with link-ready bring-up, credits both ways
  and per-slice routing, and in every slice the directory engine. RdShared
  and RdOwn get GO_S and GO_E with data and per-half poison, lines stay
  locked until GOAck, host requests never join client fills, and
  back-invalidates go out on host requests, client reads of owned lines,
  client writes and stashes of shared lines, evictions and maintenance.
  Evicted host-held lines are held with their data until every answer is
  in. Writebacks are absorbed by the transaction that holds their line,
  orphan writebacks go to memory with WbCmp and are logged, and unexpected
  messages are logged and dropped. Sixteen pool entries per slice hold host
  data. Each HDAT credit returns when its beat arrives, and the HWB or HRSP
  credit of a data-carrying message returns once its data is used. A host
  request that must snoop keeps its line locked from the snoop to its grant.
  Each slice can send a message on every outbound channel in every cycle
  (DBI and DRSP; a GO's two DDAT beats go out back to back), and a message
  that waits for a link credit goes out in the cycle after the credit
  arrives.
- Quotas: the quota unit adds the slice occupancy counters and broadcasts
  at-maximum and protected flags (guard band of 7 lines), victim choice
  follows the quota rules, and a host request that finds no eligible way
  overrides them (counted as QUOTA_OVERRIDE): below its maximum it may take
  a protected way, and at its maximum with none of its lines in the set it
  takes the best way that is not protected, so it never waits for quotas.
  A host request at its maximum whose only lines in the set are pending or
  locked claims those ways, so client accesses cannot keep them from it.
- Stash: the stash engine of each slice allocates without a fill, overwrites
  on a hit and writes through only for the two reasons the specification
  gives, which are counted. A stashed line carries a mark until its first
  client read, which sets it to the distant re-reference value and moves it
  to the reader's partition where the quotas allow.
- Maintenance: clean, invalidate and clean-and-invalidate by line address
  range or by partition, under traffic. The sequencer in the configuration
  unit checks and refuses requests with a stated reason, and a walker in
  every slice visits its sets at a guaranteed share of pipeline slots,
  writes dirty lines back, snoops host-held lines through the directory
  engine, and reports done only after every entry that was busy at the end
  of its walk has drained (DR8). A set that the walker must visit again is
  tracked way by way, so each way is snooped at most once and written back
  or dropped at most once. A way the walker still has work on is locked
  against new client accesses and host requests, so client writes or host
  agents that keep a line busy cannot hold an operation back past its
  stated bound. Done and refused are status bits with interrupt enables.
- APB4 configuration: queue-to-partition table, host-agent partition map,
  quota registers, patrol scrub control, maintenance registers,
  per-partition 48-bit counters (hits, misses, stash write-throughs by
  reason, quota overrides) held in RAM macros, which count each client line
  access and each host request once however often it is retried, occupancy
  registers, and error logs for the slices, the host port and the front end
  with exact counts (every dropped host message and credit is an event of
  its own), first-error capture and interrupt enables. Buffer errors (pools, data
  array write entries, reorder buffers) have kinds of their own. Each error
  gatherer reports a kind's whole backlog in turn, so a batch names its
  oldest event, and the front end logs a damaged reorder-buffer beat within
  six cycles on every port at once.
- Murphi models of the host protocol (with maintenance operations, the
  partition maximum and the host port's hold of HREQ) and of the slice
  pipeline (`make model`), SymbiYosys proofs of the FIFO, the round-robin
  arbiter, the host credit counters, the maintenance sequencer, the pool
  allocator, exclusive ownership in the directory engine's decisions and
  its back-invalidate sender, the retry queue's bound on replaying its
  oldest ready entry, and the order of a client port's read beats in its
  reorder buffer and read side (`make formal`), and line and branch
  coverage in CI (`make coverage`).

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| First read-data beat of a hit, cycles after the AR handshake, no contention | 10 | within 14 | `make test` (hit_latency) |
| All-hit random reads on all eight ports, lines per cycle | 3.13 sustained over 1,942 cycles, 3.08 over the whole run | at least 3.0 | `make test` (throughput) |
| All-hit random reads on all eight ports over a steady window of 20,000 cycles (cycles 2,283 to 22,283 of the run), lines per cycle | 3.087 (61,744 lines, 0 misses) | at least 3.0 | `make test` (perf_window) |
| Stash lines per cycle on ports 0 and 1, while the cache fills | 0.991 | at least 0.939 | `make test` (stash_rate) |
| Stash lines per cycle on ports 0 and 1, every stash evicting a dirty line | 0.968 | at least 0.939 | `make test` (stash_rate_steady) |
| Stash lines per cycle with cores on ports 4 to 7 reading each header within 2,000 packets, header partition maximum 2 MiB scaled to the reduced build; share of core reads that hit | 0.968; 100.0% of 21,313 | at least 0.939; at least 95% | `make test` (stash_rate_loaded) |
| Victim partition, share of its standalone hit rate kept under an aggressor | 100% (hit share 1.0000 alone over 40,063 reads and 1.0000 over 515,986 reads under 524,288 aggressor write misses in 473,337 cycles), measured on the design before the host override at the maximum and the other changes of the last merge | at least 98% | `make victim-partition` |
| Read misses per cycle per slice, 0.5 offered, 45-cycle memory, through the whole block | 0.482 to 0.483 | 0.5 offered, at least 95% taken | `make test` (pool_bandwidth) |
| Single-line full writes per port, each port alone; all eight ports together | 0.500; 1.871 in all (0.220 to 0.244 per port), 1,728 cycles against a bound of 1,711 from the busiest slice's 849 writes at 0.5 a cycle (seed 40) | 0.5 each; the busiest slice's bound (see Known issues) | `make test` (write_stream) |
| Maintenance operation on an idle reduced build with nothing to write back, cycles | 259 to 265 | at most 2 x SetsPerSlice + 64 = 576 | `make test` (maint_idle_bound) |
| CLEAN_INV over 16 host-held lines, 12 of them asked for again after every BISnpInv, reduced build, cycles | 325 to 328 | at most 1,386 (the bound of Maintenance operations with the test's measured host round trip of 12 cycles) | `make test` (maint_rerequest_bound) |
| CLEAN_INV of 16 lines while all eight ports write one of them, cycles | 406 to 409 | at most 838 (the bound of Maintenance operations with the measured write spacing of 14 cycles) | `make test` (maint_write_stream_bound) |
| CLEAN_INV of 8 lines while two agents take one of them from each other with RdOwn, cycles | 340 to 343 | at most 846 (host round trip 12 cycles) | `make test` (maint_agents_bound) |
| Grant of a host request whose partition is at its maximum, no other traffic, cycles | 74 | no later than a host miss below its maximum in the same kind of set (74) | `make test` (host_at_max_bound) |
| Grant of a host request at its maximum whose one line in the set eight ports keep writing, cycles | 84 | at most 111 | `make test` (host_at_max_wait_bound) |
| Occupancy of a partition with a maximum of zero after a host request into every set, two rounds | 1,024 and 1,024 | exactly 4 x SetsPerSlice, at most 1,031 | `make test` (host_at_max_excess) |
| GO spacing of one slice; of four slices together, cycles | 5.00; 2.00 | 5; 2 (one DDAT beat a cycle) | `make test` (host_go_stream) |
| Grant spacing with one credit per outbound channel returned the cycle after delivery, cycles | 4.00 | 4 | `make test` (host_stall_one_credit) |
| Reorder buffer errors of all eight ports in the same cycles, cycles from a damaged beat to its count in ERR_COUNT | at most 4 (336 beats in 6 rounds) | at most 6 | `make test` (fe_err_all_ports) |
| Eight BISnpInv from one slice, cycles from the first to the last on the DBI channel | 8 in each of four rounds | one message per cycle | `make test` (host_dbi_stream) |
| Flops outside macros per slice, full build | 19,892 to 19,893 | at most 20,000 | `make synth` |
| Flops of front end, host port and configuration unit, full build | 19,906 | at most 20,000 | `make synth` |
| Worst setup slack at 360 MHz, full build, slow corner, synthesis estimate of the placed design | +84.3 ps (a slice's look stage into its retry queue's ready bits) | 0 or more | `make synth` |
| Top-level test on the synthesized netlist of the reduced build | smoke seed 1 passes (1,477 cycles, 863,216 cells) | passes | `make synth SYNTH_SIZE=reduced`, `make synth-gate-test` |
| Equivalence of the trial block's synthesized netlist to its RTL, unit by unit | glue proved in 4 s; front end undecided after 2,507 s (a failure); slice not equivalent at `err_o` and `mem_aw_o` seven cycles after reset | every unit proved | `make pnr` (equivalence step) |
| Layout trial block (front end and one 256 KiB slice) at 360 MHz on ASAP7 | routed: 0 unrouted nets of 374,961, 0 router DRC violations, 760 x 760 um die, 341,222 standard cells and 218 macros; with the timing repairs after the clock tree and global routing skipped, setup -166.9 ps (WC) and +863.6 ps (BC), hold -104.3 ps (WC) and -452.3 ps (BC), both hold misses on outputs; run on a tag array version that was not kept and on the port constraints before the last change, not rerun on the RTL in the tree (see Known issues) | all routed, no DRC violation, no negative slack | `make pnr` (layout and report steps) |
| Host protocol model, two agents, two lines, a host request held at the head of HREQ until its GO | no error: 1,533,921 states; with maintenance (one outstanding operation) CLEAN 2,260,076, INVAL 2,721,974, CLEAN_INV 2,721,974; at the partition maximum 3,067,846 (598,346 with one outstanding operation) | | `make model` |
| Slice pipeline model, two agents, two lines | no error, 1,520,818 states without CleanEvict (4,438,793 with it, run by hand); at the partition maximum with one outstanding operation 130,944 | | `make model` |
| Line and branch points of rtl/ hit by the reduced-build tests of CI, after the exclusions of `dv/coverage_exclusions.tsv` | 99.9% of lines (786 of 787), 99.6% of branches (1,360 of 1,366), after 66 line and 44 branch points excluded by 10 rows; 130 of 130 plan cover points; 60 of 70 SV cover properties | at least 90% each, every plan cover point | `make coverage` |
| Formal proofs | 10 of 10 passed: 9 unbounded, the client read side bounded to 10 cycles | all | `make formal` |
| Mutants: 48 rows (28 in control logic), caught or proved equivalent | 41 killed, 7 proved equivalent, 0 known survivors, 0 waived | all, at most two waived | `make mutants`, `make mutant-proofs` |

`make synth`, `make pnr`, `make model`, `make mutant-proofs`, `make coverage-full`
and `make victim-partition` run outside CI. `make pnr` places and routes one
slice at 256 KiB with its macros and the front end
(`rtl/top/ia_llc_pnr_top.sv`), from the same constraints as synthesis,
through `tools/pnr.sh`, which also checks the synthesized and routed
netlists against the RTL unit by unit: the front end (`ia_fe`), the slice
(`ia_slice`) and the glue of the trial top.

On a clean clone of the final tree on an eight-core machine, `bash .ci/run`
passed in 19.5 minutes and closed with "169 passed, 0 failed", with two
known issues failing and host_victims seed 3 passing while still listed as
one; the final commit only takes that seed off the list and adds text. It used 123 processor-minutes (user and system time).
On two cores (`taskset -c 0,1`) a clean clone of the tree one commit
earlier finished lint, elab, formal and mutants in 7.7 minutes and the
coverage build in 13.5, and was stopped at 31.9 minutes, with 62
processor-minutes used, while its coverage tests were finishing, because a
test of that commit failed its own minimum. So `make ci` has not been timed
to its end on two cores. From the processor time of the eight-core run it
needs about an hour there, which is over the half hour CI aims at.

## Known issues

Each failing test below stays in the test list and is reported by `make test`
as a known issue without failing the run.

- Tracker entries: a walker write-back and the allocation of a host request
  wait for a free tracker entry, and client misses could keep all 32
  entries busy without limit (found by reasoning, no test). This is a
  possible hang, so the block is not releasable until the walker and host
  requests get an entry that client misses cannot take from them.
- host_victims_tight stopped on its host request watchdog with seeds 93 and
  101, and with 8 of its first 20 seeds. This was no hang: the agents queue
  about 1,700 requests at the link early in a round, and with one DDAT
  credit the grants of the whole block are bound by that credit's round
  trip, two per GO. The block used each returned outbound credit two cycles
  after its pulse and now uses it in the next cycle, which the
  specification requires (Host coherence port). Both seeds pass, but their
  longest waits at the link are 18,742 and 19,074 of the 20,000 cycles the
  watchdog allows, because the test asks for about five times more grants
  than such a link carries, so the test needs new rates.
- The victim tests miss their own minimums with many seeds outside the
  test list: host_victims_tight with 11 of seeds 1 to 60 (no victim held
  modified, because its agents store to a line only when a random action
  picks that line) and host_victims with 6 of seeds 1 to 20 on the design
  before the host port's credit change (seed 3, kept in the test list,
  passes since that change; the others were not rerun). Data and memory
  checks pass in all of them. Seed 8 of host_victims_tight is in the test
  list as a known issue. host_victims_poison missed its minimum of 4 poisoned halves with 7
  of seeds 1 to 20, and with seed 94 of the test list after the credit
  change, so its agents now poison in 25% of their actions instead of 12%,
  and seeds 1 to 17, 19, 20 and 94 pass. `make host-seeds` has run
  20 seeds of its 14 tests on the design before the host port's credit
  change and 60 and 30 seeds of host_victims_tight and host_rand_evict
  after it, not the 200 seeds each it is made for (about 14 hours on two
  cores).
- In 7 of 58 held victims of checks_victim_forward, the block wrote a line
  to memory about 10 cycles after the back-invalidate reached the agent,
  with data other than the agent's, and wrote the agent's forwarded data
  about 40 cycles later. Memory ends right, but the specification says a
  held victim is written back after its answers, and the first write's data
  was not checked (not probed).
- Write rate: each slice takes at most one full-line write every two
  cycles, and write_stream now judges eight ports writing together against
  the time the busiest slice needs at that rate, from the test's own
  addresses and the slice hash. Seed 40 took 1,728 cycles against a bound
  of 1,711 (1.871 lines per cycle in all, above the 1.8 of the
  specification). Not probed.
- stash_rate_loaded meets its targets because a header moves to the
  reader's partition on its first read, so the header partition holds only
  unread headers and the test no longer runs at the header maximum.
- Layout: the layout has not run on the RTL in the tree or with the current
  constraints. Its best figures are still those of the earlier third
  attempt (every net routed, no DRC violation, setup -166.9 ps at WC, hold
  -104.3 ps at WC and -452.3 ps at BC on outputs, with the timing repairs
  after the clock tree and global routing skipped). The layout flow now
  keeps those repairs on, and the port delays count from the clock at the
  block's reset synchronizer, so they follow the clock tree at each corner;
  neither has run in a layout. The report script that judges routing, DRC
  and slack at both corners has not run on a layout either.
- Equivalence: the trial block's synthesized netlist is proved equal to its
  RTL for the glue only. The front end's proof was undecided after 2,507 s,
  and the slice's proof finds a difference at `err_o` and `mem_aw_o` seven
  cycles after reset, also with unknown and unset registers relaxed, which
  has not been traced to the RTL or the job set-up (`make pnr`). The
  routed netlists have not been checked.
- Timing margin: the full build meets 360 MHz by +84.3 ps by the synthesis
  estimate (`make synth`, run before the host port's credit change and the
  new port constraints). Before buffering, the worst path runs from the
  walker's record in the decision stage through the data array's direct
  port A issue into a macro address (-2,183 ps in the raw netlist). The
  trial block synthesized for the layout, with the RTL ports of the front
  end and slice kept, misses 360 MHz by 126 ps on the slice's path from the
  look stage's row register to the tag array write data (`make pnr`,
  synthesis step). A slice synthesized alone (`make synth-unit`) estimates
  -215.2 ps on the quota flags into the tag path, against -86.0 ps before
  the walker lock and the host claim. The host port's outbound readies now
  pass a zero test of the credit count, which has not been timed.
- Maintenance: the walker lock and the host claim are not in the Murphi
  models, and no test shows that the claim is needed. If a lower set ever
  takes over the walker's record, its waiters are woken only by the retry
  queue's 64-cycle timer (by reasoning, not seen). INVAL writes dirty data
  back, which the specification allows, so the allowance for dropped data
  has never run against a design that drops it. Two maintenance tests run
  on the full build, and the idle bound was not measured there.
- Host side: a slice sends one GO every five cycles, which the DDAT channel
  (one GO every two cycles for the block) makes enough. A slice's DBI or
  DRSP promise of a following message is withheld for one cycle when a hold
  opens in the same cycle, or when a GO arrives beside a single waiting
  WbCmp, which can leave one link cycle idle, and no test measures DRSP
  streaming. The directory engine accepts an answer from an agent whose
  back-invalidate was decided but not yet sent, which only an agent that
  breaks the agent rules can send (found by reading the formal harness).
  Victim data is checked under traffic only where an agent forwards it, and
  occupancy is compared with a recount under traffic only for partitions
  without traffic, as the test plan explains.
- Counters: the hit and miss split of host requests relies on one host
  request per slice in flight and on the host port holding it until its
  grant, which a simulation assertion checks. The counter accumulators of
  the configuration unit are 5 bits wide; the margin (a worst case of about
  26 events against 31) is argued, the largest seen in the unit testbench
  is 24, and an assertion checks for wrap.
- Error logging: the bounds that keep the error gatherers and the tag error
  backlog from overflowing, and each source's batch limit, are argued and
  checked by simulation assertions only.
- Line and branch coverage runs in CI on the reduced build only, over the
  tests that `dv/coverage_select.py` chose (the others are in
  `dv/coverage_skip.tsv`); the tests added since all run under coverage.
  `make coverage-full` and `make victim-partition` were not rerun on the
  design in the tree. With the six cov_* tests added for the missed host
  directory, host port and error log points, the CI coverage run misses one
  line and three branches of the directory engine, three early-return
  branches of the crossbar and the data array, and 10 of the 70 SV cover
  properties: the counter unit's waiting reads, half-full accumulator and
  clear during a flush, the maintenance sequencer's done meeting a clear,
  the read path's parity starvation and queue at its slot limit, the data
  array's read and write waiting for each other, and the host claim's wait
  (`make coverage`).
- Formal: the client read side is proved only to 10 cycles from reset, so
  the wrap of its 64-slot ring, long bursts and stalls are checked only by
  the property simulation. Its order property lets a WRAP burst return to
  its first line, which every WRAP burst that starts inside a line now does.
  The deliberate test bugs of the proofs (`dv/formal/bugs.sh`) run outside
  CI; their last run gave 24 as expected, 0 not.
- Models: the maintenance and partition-maximum runs of the Murphi models
  are cut to one outstanding operation, the pipeline model has no walker
  passes, and its default runs leave out CleanEvict, so a writeback from a
  shared copy is not checked there. Under a load average of 20 to 27 the
  host maintenance runs took up to 374 s with two threads, past the five
  minutes allowed, while idle runs take 61 to 126 s on one thread (see
  `dv/model/README.rst`).
