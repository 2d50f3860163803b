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
make pnr       # place and route of the trial block, the cache with one 256 KiB slice placed (outside CI)
make coverage  # line and branch coverage of the reduced-build tests under Verilator
make coverage-full  # the same with the full-build tests added (outside CI)
make coverage-select  # choose the coverage runs again from a coverage run of every reduced-build test (outside CI)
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
  same-ID ordering (reads of one port and line are performed in issue
  order in the slice, so the beats of a FIXED burst never go back to older
  data), no interleaving of read bursts, B only after every line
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
  same-address ordering at memory, memory read and write errors. A walker
  write-back or the slice's host request that finds no tracker entry or
  buffer is owed the next ones that free, ahead of client misses, so a
  slice whose tracker client misses keep full still completes maintenance
  and grants host requests, and a host request that has waited 8 cycles
  for a pipeline slot goes ahead of replays.
- Host coherence: the host port with link-ready bring-up, credits both ways
  and per-slice routing, and in every slice the directory engine. RdShared
  and RdOwn get GO_S and GO_E with data and per-half poison, lines stay
  locked until GOAck, host requests never join client fills, and
  back-invalidates go out on host requests, client reads of owned lines,
  client writes and stashes of shared lines, evictions and maintenance.
  Evicted host-held lines are held with their data until every answer is
  in. Writebacks are absorbed by the transaction that holds their line,
  orphan writebacks go to memory with WbCmp and are logged, and unexpected
  messages, an answer to a back-invalidate not yet sent among them, are
  logged and dropped. Sixteen pool entries per slice hold host
  data. Each HDAT credit returns when its beat arrives, and the HWB or HRSP
  credit of a data-carrying message returns once its data is used. A host
  request that must snoop keeps its line locked from the snoop to its grant,
  and a host request that finds its line resident or pending but cannot be
  granted claims the line's way until its grant, so client writes that keep
  the line busy cannot hold it back. A grant of a line whose client
  accesses wait in the slice gives that line a turn of the clients, in
  which no host request claims and none of the line, nor of another line
  whose client accesses wait, is granted until a client access of the line
  starts or the turn's count of 63 cycles runs out. The count stops while
  the line is held, that is, while it has a host hold or a walker lock or
  while a client access of it sleeps on a lock of the line or its set (for
  example the write of the data that its own snoop brought back). Once the
  line is free, the count starts only after the client accesses that the
  release woke have had their replay, which comes ahead of every other
  woken access of the slice, so host agents that ask
  for lines one after another cannot hold their client accesses back. At the pool's cap on client write data the two write-data lanes
  of a slice take turns, so no port's writes are held behind the other
  lane's.
  Each slice can send back-invalidates in consecutive cycles and a GO's
  two DDAT beats back to back. It decides one host writeback every three
  cycles at most and queues two WbCmp messages, so the four slices together
  can fill the DRSP channel. A message that waits for a link credit goes
  out in the cycle after the credit arrives.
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
  every slice visits its sets with one pipeline slot in four while an
  operation runs,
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
  partition maximum, the host port's hold of HREQ, the walker lock, the
  host claim at the maximum, the claim of a hit line and the turn of the clients), of the slice pipeline and of the sharing of tracker entries
  (`make model`), whose counterexamples are replayed by top-level tests, SymbiYosys proofs of the FIFO, the round-robin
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
| Stash lines per cycle on ports 0 and 1, every stash evicting a dirty line | 0.963 | at least 0.939 | `make test` (stash_rate_steady) |
| Stash lines per cycle with cores on ports 4 to 7 reading each header within 2,000 packets, header partition maximum 2 MiB scaled to the reduced build; share of core reads that hit | 0.967; 100.0% of 21,294 | at least 0.939; at least 95% | `make test` (stash_rate_loaded) |
| Victim partition, share of its standalone hit rate kept under an aggressor | 100% (hit share 1.0000 alone over 40,063 reads and 1.0000 over 516,074 reads under 524,288 aggressor write misses in 473,655 cycles), measured on a tree before the turn of the clients, the removal of dead logic and the ageing change; the first two do not act without host traffic, and the aggressor's misses never take the victim partition's protected lines, but the run was not repeated (33 minutes) | at least 98% | `make victim-partition` |
| Read misses per cycle per slice, 0.5 offered, 45-cycle memory, through the whole block | 0.482 to 0.483 | 0.5 offered, at least 95% taken | `make test` (pool_bandwidth) |
| Single-line full writes per port, each port alone; all eight ports together | 0.500; 1.850 at AW and 1.854 at B (0.220 to 0.246 per port), 1,743 cycles against the slice bound of 1,709 (seed 40, both missed, see Known issues) | 0.5 each; 1.9 together | `make test` (write_stream) |
| Maintenance operation on an idle reduced build with nothing to write back, cycles | 259 to 265 | at most 2 x SetsPerSlice + 64 = 576 | `make test` (maint_idle_bound) |
| CLEAN_INV over 16 host-held lines, 12 of them asked for again after every BISnpInv, reduced build, cycles | 325 to 328 | at most 2,210 (the bound of Maintenance operations with the test's measured host round trip of 12 cycles) | `make test` (maint_rerequest_bound) |
| CLEAN_INV of 16 lines while all eight ports write one of them, cycles | 409 | at most 2,004 (the bound of Maintenance operations with the measured write spacing) | `make test` (maint_write_stream_bound) |
| CLEAN_INV of 8 lines while two agents take one of them from each other with RdOwn, cycles | 343 | at most 2,012 (host round trip 12 cycles) | `make test` (maint_agents_bound) |
| CLEAN of every line while all eight ports read at full rate, reduced build, cycles | 898 (3.51 a set) | at most (WalkShare + 3) x SetsPerSlice + 64 = 1,856 | `make test` (maint_saturated) |
| CLEAN_INV with nothing to write back while all eight ports write half lines of, and read, every set of slice 0, cycles | 910 (3.55 a set) | at most 1,936 | `make test` (maint_saturated_writes) |
| Nine maintenance operations (CLEAN, INVAL and CLEAN_INV by range and by partition) while all eight ports load one slice with read misses, write hits or stashes, cycles | at most 1,207, 1,114 and 1,099 | at most 3,309 to 4,701 each (the walk of 1,856 plus the work terms of Maintenance operations) | `make test` (maint_load_read_miss, maint_load_write_hit, maint_load_stash) |
| Grant of a host request whose partition is at its maximum, no other traffic, cycles | 74 | no later than a host miss below its maximum in the same kind of set (74) | `make test` (host_at_max_bound) |
| Grant of a host request at its maximum whose one line in the set eight ports keep writing, cycles | 84 | at most 111 | `make test` (host_at_max_wait_bound) |
| Grant of a host request at its maximum whose four lines in the set are pending or written by eight ports, cycles | 293 | at most 619 | `make test` (host_at_max_claim_busy) |
| Host RdShared hitting a line that three ports write every 6 cycles each, cycles from sending to grant | at most 30 (not granted within 1,000 before the claim) | at most 1,000 (the case's bound) | `make test` (host_case_hit_wait) |
| Granting pass of a host request hitting a line that eight ports write, cycles after the request reaches its slice; two agents in turn | 25 over 57 grants; 49 over 76 grants, 31 of which met a turn of the clients | at most T + 52 = 52; at most T + R + 86, or T + 149 after a turn, = 182 | `make test` (host_hit_claim_eight, host_hit_claim_turns) |
| Client writes of eight ports to a line that three agents take in turn, 0 to 7 cycles after each grant, 60 grants | 59 writes complete beside the 60 grants, the slowest over 8 grants in 366 cycles; the first client start at most 22 cycles after a GO (on the design before the turn, 60 grants and no write in 1,731 cycles) | at most k + 2 = 9 grants; G + S + W + 60 cycles from the grant, W zero here (Slice actions) | `make test` (host_claim_turn) |
| Client accesses on hot lines that agents take in turn with gaps of 0 to 10 cycles while eight ports keep four accesses each in flight; host grant from HREQ to GO | longest access 1,663 cycles with at most 31 grants of the line during one access (one line); 541 and 593 cycles with at most 8 and 8 grants (four lines of a set); grants at most 75, 130 and 129 cycles | at most 17 + 8(m + 1) + 2 grants of the line during an access, m its port's older accesses of the line (from the k + 2 of Slice actions with the accesses a port can have in flight); grants within the bounds of Slice actions (429, 788 and 846) | `make test` (claim_stress_line, claim_stress_set seeds 403 and 511) |
| Client writes of eight ports, two each in flight, to a line that three agents take with RdOwn while three more agents use three other lines of its set; and to two lines of one slice that two groups of three agents take, 12,000 cycles | no two grants of a line with no client start between them while a write of it waited; 206 and 213 grants (one line), 140 and 140, 124 and 126 (two lines); at most 16 grants during one write | at most one grant between two client starts of a line, k + 2 grants during an access (Slice actions) | `make test` (host_turn_lines, host_turn_two_lines, host_turn_two_lines_set) |
| Client writes of two lines while an agent holds each under a GO lock of 130 to 260 and 350 to 700 cycles, and requests of both lines follow the second GO, six rounds a run | a client write of L started between the two grants of L in each of the 96 rounds of 16 runs; the second grant came 62 to 104 cycles after the first GOAck | at most one grant between two client starts of a line (Slice actions) | `make test` (host_turn_go_lock; its runner on seeds 701 to 710 of the reduced build and 701 to 706 of the full build) |
| Client read of L that waits through agent 0's grant while 31 read misses to slow memory (500 to 520 cycles) hold the client tracker entries and DirtyEvicts release an entry every 8 cycles; agent 1 asks for L right after agent 0's GO, three rounds a run | first R beat 17 to 20 cycles after agent 0's GO, 61 cycles inside the bound, with agent 2's store (agent 0's GO data); agent 1 granted 42 to 46 cycles after agent 0's GO, one grant of L during the read's wait (on the design before the replay of the turn's line first: first beat 445 to 456 cycles after the GO, with agent 1's store, after two grants) | G + S + W + 60 cycles from the grant, S and W zero here, plus the 14-cycle hit path; at most one grant between two client starts (Slice actions) | `make test` (host_turn_slow_fill; reduced 711, 712 and full 711) |
| Client read of L in a turn while twelve older client writes wait for a host hold (all eight held by slow snoops) and DirtyEvicts come every 8 cycles, four rounds a run | first beat 12 to 14 cycles after agent 0's GOAck, 60 to 62 cycles inside the bound, with agent 0's GO data, one grant of L during the wait (on the design before: 7 of 12 rounds failed, the first beat up to 483 cycles after the GOAck with agent 1's store) | as above | `make test` (host_turn_hold_churn; reduced 721, 722 and full 721) |
| Client read of L that waits through agent 1's grant and must snoop agent 1, whose returned data is then written into L, while 31 read misses to slow memory hold the client tracker entries and DirtyEvicts come every 2 to 8 cycles; agent 3 asks for L right after agent 1's GO, three rounds a run; the same with a full-line write of L | first R beat 23 to 35 cycles inside the bound with agent 1's store, agent 3 never snooped for it; the write's B 23 to 36 cycles inside, with the write in agent 3's GO data (on the design before the turn held its line for a sleeping access: first beat 594 to 610 cycles into the round, after agent 3's grant, with agent 3's store; the write passed on both) | G + S + W + 60 cycles from the grant with W taken as zero, plus the 14-cycle hit path or, for the write, the run's idle AW to B (13); at most one grant between two client starts (Slice actions) | `make test` (host_turn_snoop_lock; reduced 731, 732 and full 731; host_turn_snoop_lock_write; reduced and full 733) |
| Client read of L through agent 1's grant while agent 1 gives L back with DirtyEvict 0 to 6 cycles after its GOAck and answers the read's snoop only after its WbCmp, under the same slow fills, four rounds a run | read starts 37 to 38 cycles inside the bound with agent 1's store, before agent 3's grant (on the design before: started 590 to 609 cycles into the round, 234 to 253 over the bound, with agent 3's store) | G + S + W + 60 cycles from the grant to the read's start with W taken as zero; at most one grant between two client starts (Slice actions) | `make test` (host_turn_wb_lock; reduced 741, 742 and full 741) |
| Client accesses while eight ports keep four writes and stashes each in flight to a line that three agents take in turn | longest access 1,852 cycles, at most 32 grants of the line during one access, grants at most 72 cycles (before the lanes took turns at the pool's cap, two stashes of port 0 waited through all 150 grants) | at most 17 + 8(m + 1) + 2 grants; grants within 444 | `make test` (claim_stress_writes) |
| Grant of a host request hitting a line that eight ports write, three agents in turn, with full-line, partial and mixed accesses and with a snoop, cycles | 37, 36, 41 and 41 | at most 91, 92, 91 and 180 (T + 52 or T + R + 86 of Slice actions with the measured write time, round trip and quiet grant) | `make test` (host_hit_wait_writes, host_hit_wait_partial, host_hit_wait_mixed, host_hit_wait_snoop) |
| Grant of a host request for a line whose fill is in flight, seven ports writing it; for a line of a running CLEAN that eight ports write, and that CLEAN, cycles | 337; 39 and 433 | at most 398; 91 and 2,222 | `make test` (host_hit_wait_fill, host_hit_wait_walk) |
| FIXED read bursts of one line while an agent stores it with RdOwn and gives it back, trials returning a beat of older data after a newer one | 0 of 41 (9 of 41 before the retry queue's read order) | none | `make test` (host_fixed_read_own) |
| Occupancy of a partition with a maximum of zero after a host request into every set, two rounds | 1,024 and 1,024 | exactly 4 x SetsPerSlice, at most 1,031 | `make test` (host_at_max_excess) |
| GO spacing of one slice; of four slices together, cycles | 5.00; 2.00 | 5; 2 (one DDAT beat a cycle) | `make test` (host_go_stream) |
| Grant spacing with one credit per outbound channel returned the cycle after delivery, cycles | 4.00 | 4 | `make test` (host_stall_one_credit) |
| Reorder buffer errors of all eight ports in the same cycles, cycles from a damaged beat to its count in ERR_COUNT | at most 4 (336 beats in 6 rounds) | at most 6 | `make test` (fe_err_all_ports) |
| CLEAN of 8 dirty lines and a host RdShared of a line not resident, beside a slice whose tracker read misses of eight ports keep full, cycles | DONE after 1,252 and the grant after 1,156 (13,675 and 10,485 before the owed entries) | at most 8,723 and 1,494 (the longest transaction in flight plus the bounds of Maintenance operations and of the owed entry) | `make test` (progress_full_tracker) |
| Longest wait of a host request at the link in host_victims_tight, with all 8 HREQ credits held at times | 1,645 to 1,839 cycles over seeds 8, 37, 93 and 101 (1,571 to 1,771 before the turn of the clients); 1,315 to 2,415 over seeds 50 to 200 before the turn (`make host-seeds`, plain Verilator) | within the test's watchdog of 20,000 | `make test` (host_victims_tight) |
| Eight BISnpInv from one slice, cycles from the first to the last on the DBI channel | 8 in each of four rounds | one message per cycle | `make test` (host_dbi_stream) |
| Flops outside macros per slice, full build | 19,977 in each slice | at most 20,000 | `make synth` |
| Flops of front end, host port and configuration unit, full build | 19,876 (14,451, 1,449 and 3,976) | at most 20,000 | `make synth` |
| Worst setup slack at 360 MHz, full build, slow corner, synthesis estimate of the placed design | +9.7 ps (reorder buffer bank register of port 5 to RRESP); on the tree before the turn held its line for a sleeping access, beyond a setup margin of 278 ps, +34.4 ps (a quota flag register to a ready bit of slice 1's retry queue) | 0 or more | `make synth`, `make synth SYNTH_SETUP_MARGIN=278` |
| Top-level test on the synthesized netlist of the reduced build | smoke seed 1 passes (1,477 cycles, 878,526 cells) | passes | `make synth SYNTH_SIZE=reduced`, `make synth-gate-test` |
| Equivalence of the trial block's netlists to its RTL, whole and unit by unit, mode `replace` | synthesized netlist: all 33 jobs proved (the whole block in 147 s with the synthesis stages as hints, 9.9 GB, slice 150 s, configuration unit 4 s, host port 1 s, quota unit 1 s, glue 1 s, front end 1 s, and its parts 1 to 6 s a job); routed netlist: whole block proved (189 s, 10.0 GB); the checker refuses the six jobs of the top (exit 3) and the 26 jobs of the front end's parts get no reference, so the step fails (see Known issues) | every unit proved | `make pnr` (equivalence step) |
| Layout trial block (the cache at the reduced size with slice 0, front end, host port, configuration and quota units) at 360 MHz on ASAP7 | routed: 860 x 780 um die, 561,729 standard cells before fill (92,102 of them tap cells) and 234 macros, 42% utilization, 0 unrouted of 505,196 signal nets, 0 router DRC violations, 0 opens in the routed metal; setup +141.3 ps (WC) and +933.8 ps (BC), hold +10.6 ps (WC) and +8.5 ps (BC), recovery and removal of the reset included, with extracted parasitics; both netlists leave reset from X with every control output known, INIT_DONE set, a read taken on every port and the initial host credits given | all routed, no DRC violation, no negative slack | `make pnr` (layout, report and gate-level steps) |
| Top-level test on the trial block's synthesized netlist | trial_smoke seed 1 passes (1,239 cycles, 382,778 cells) | passes | `make pnr` (gate-level step) |
| Host protocol model, two agents, two lines, with the walker lock, the host claim at the maximum, the claim of a hit line and the turn of the clients | no error: 551,847 states (also with HIT_WAIT set; 353,061 with TURN off); with maintenance (one outstanding operation) CLEAN 1,148,052, INVAL 1,325,861, CLEAN_INV 1,325,861; CLEAN with two host operations 2,093,256; at the partition maximum 1,103,694. It stops on the host request's wait with the claim at the maximum off after 398 states, with the hit claim off and HIT_WAIT set after 375, and on the walker's wait with the lock off after 495. The model never has a client request waiting, so it cannot show the client's wait | | `make model` (host runs) |
| Tracker sharing model, three ports, three entries | no error with the owed entry (124 states); without it, it stops on the entry wait after 82 states; an owed pass that the client withhold also stops deadlocks after 158 | | `make model` |
| Slice pipeline model, two agents, two lines | no error, 1,520,818 states without CleanEvict (4,438,793 with it, run by hand); at the partition maximum with one outstanding operation 130,944 | | `make model` |
| Longest default run of the models on one thread | 98 s of search (host model, CLEAN_INV with the turn), 651 s of user time for all 16 runs of the list; pipeline model 93 s of processor time, its run at the maximum 35 s, the tracker runs 2 to 3 s (`make model MODEL_RUNS="pipe trk"`) | at most 300 s | `make model` |
| Line and branch points of rtl/ hit by the reduced-build tests of CI, after the exclusions of `dv/coverage_exclusions.tsv` | 100.0% of lines (810 of 810), 99.9% of branches (1,398 of 1,400: an else arm in the directory engine and a branch of the row stage not taken), after 66 line and 50 branch points excluded by 15 rows; 133 of 133 plan cover points; 81 of 83 SV cover properties (4 more excluded; `CoverTurnCount`, a turn ended by its 63-cycle count, and `CoverTurnRunIdle`, a turn's count started with no access of its line woken, not reached); from the 72 runs of the selection and the tests added since | at least 90% each, every plan cover point | `make coverage` |
| The same with the six full-build tests added, on the tree before the hit claim, the walker share and the retry queue's read order | 789 of 789 lines, 1,372 of 1,372 branches, 70 of 70 SV cover properties, 132 of 132 plan cover points; the full-build tests add no point by source position | at least 90% each | `make coverage-full` (report written from the runs in stages, see Known issues) |
| Equivalence of two units before and after the removal of logic that cannot run | `ia_slice_pipe` (51,321 cells) proved in 355 s; `ia_fe_rd` with its reorder buffer (7,784 cells) proved in 813 s with the synthesis stages as hints (undecided after 1,127 s without them, a failure) | proved | `tools/eq_revision.sh` |
| Formal proofs | 10 of 10 passed: 9 unbounded, the client read side bounded to 10 cycles | all | `make formal` |
| Mutants: 48 rows (28 in control logic), caught or proved equivalent | 41 killed, 7 proved equivalent, 0 known survivors, 0 waived | all, at most two waived | `make mutants`, `make mutant-proofs` |

`make synth`, `make pnr`, `make model`, `make mutant-proofs`, `make coverage-full`
and `make victim-partition` run outside CI. `make pnr` places and routes
the trial block (`rtl/top/ia_llc_pnr_top.sv`): the whole cache at the
reduced size with slice 0 placed. The front end, the host port, the
configuration unit, the quota unit and one 256 KiB slice are laid out with
their macros, so every unit of the design is laid out, and slices 1 to 3
and memory ports 1 to 3 are left out. The block has the top's ports with a
single memory port and serves the lines of slice 0 only. An access to a
line of another slice stalls at its port and must not be issued to it, and
a host message to an absent slice keeps one credit of its channel. The
absent slices report initialization and maintenance done with slice 0.
`make lint` and `make elab` check the block as a third build (`trial`).
The layout uses the same constraints as synthesis, through `tools/pnr.sh`,
which also checks the synthesized and routed netlists against the RTL as a
whole and unit by unit (the five units of the top, the front end's five
parts and the glue), starts both netlists from X through reset, and runs
the top-level test `trial_smoke` on the synthesized netlist. `make pnr`
fails today, because the unit jobs of the routed netlist do not pass (see
Equivalence in the known issues). The figures of the layout below come from
one uninterrupted `make pnr` of this tree's RTL and layout settings (four
threads, 32.4 minutes of wall time in all, 18 of them for the layout and
about 10 for the equivalence step).

On a clean clone of this tree's RTL, tests and layout scripts, before the
commits of layout settings and documents that followed the last layout
runs, `bash .ci/run` passed in 27.2 minutes with JOBS=6 on the machine's
eight cores, which a layout run shared, and closed with "224 passed, 0
failed", with one known issue failing (write_stream seed 40). `make test`
took 1,581 s of wall time (6,163 s of user time), `make coverage` 1,169 s
(a 621-s build and 72 runs in 537 s), formal 10 of 10 and mutants 41
killed and 7 proved equivalent. The two-core time was not measured on this
tree.

On two cores (`taskset -c 0,1`, JOBS=2) a clean clone of an earlier tree,
with the first form of the turn of the clients and before the write-data
lanes took turns at the pool's cap, passed in 88.0 minutes with "202
passed, 0 failed" and three known issues failing, using 175.0
processor-minutes: `make test` 6,911 s of user time over 80.5 minutes of
wall time, and `make coverage` 2,700 s. See CI time in the test plan for
where the time goes.

## Known issues

Each failing test below stays in the test list and is reported by `make test`
as a known issue without failing the run.

- Client accesses on hot lines under host traffic: the client bound of
  Slice actions counts only accesses already in the slice, and the time a
  write spends getting its pool entry at the cap has no stated bound
  (claim_stress_writes saw at most 32 grants of the line during one access,
  within its check). Outside a turn of the clients, a woken client access
  still replays in age order behind older woken accesses, which are woken
  again by each release while they wait for a tracker entry, a buffer or a
  hold entry, and no bound is stated for that wait. claim_stress_set's check
  of one grant between two starts counts every grant from AW to B,
  including grants that come before the access reaches its slice (behind
  its port's older writes and its wait for a pool entry), so it can fail
  where the rule holds. On the tree before, seeds 220,000,419 and
  270,000,514 of `make host-seeds` failed that way (a probe found no
  breach of the rule). Both passed on the tree before the turn held its
  line for a sleeping access, as did a sweep of 350 runs of the claim and
  turn tests (20 seeds of 16 tests at a stride of 10,000,019, and 10 more
  seeds of the three claim stress tests). On this tree 8 seeds at the same
  stride of 16 claim, turn and host tests passed (128 runs with the
  simulator, by the script of `make host-seeds`), and the two seeds were
  not run again.
  The W of the client bound (from the pass of the last answer to the end
  of the write of the dirty data it returned) has no fixed bound, because
  that write waits behind the fills and writes queued in the slice, and
  it is not seen at the ports. The tests in which an answer returns dirty
  data take W as zero, so their checks are tighter than the
  specification, and no test measures W. host_turn_wb_lock did not reach
  the window in which a read finds a writeback's data being written
  without a snoop of its own, because in all 24 rounds the read snooped
  agent 1 before the writeback was taken.
  By reasoning, not seen: the end of a held victim's hold on the turn's
  way is counted as a hold of the line until it is announced, and a client
  access of the turn's line that sleeps on a set wake keeps the line held,
  and the turn up, until it is woken, so a walker lock that ended without
  a walker pass of its set (see Maintenance below) would keep the turn up
  until the retry queue's stale timer wakes the access (two ticks of 64
  cycles), past the 86 cycles after the last release that the host bounds
  count.
- Write rate: write_stream misses the 1.9 lines per cycle that the
  specification sets for eight ports writing together. At seed 40 of the
  suite (`make test`) the sums were 1.850 at AW and 1.854 at B. Run by the
  top-level script at seeds 41 to 45, seeds 42 and 45 missed (1.874 and
  1.829 at AW) and seeds 41, 43 and 44 met it (1.912 to 1.954). At seeds 40
  and 45 the busiest slice takes 848 and 846 of the 3,200 writes, which caps
  the run at 1.872 and 1.877 lines per cycle with no loss in the front end.
  The ports lose 2 to 5% more because each port's W beats leave in AW
  order, so lines for other slices wait behind beats the full slice
  refuses. Every seed also misses the test's slice bound (seed 40: 1,743
  cycles against 1,709). Per-port write-data buffering that lets lines go
  to the slices out of order would need at least a line per port (4,608
  flops against the 91 left in the front-end group, or two single-ported
  macros per port) and would still leave seeds 40 and 45 below 1.9. The
  known-issue rows of seed 40 waive only these two errors, with their
  figures, so every other check of the run gates. The test's sum adds each
  port's rate over its own middle span, which overstates the rate of the
  eight ports together when they progress unevenly (seed 44 sums to 1.912,
  while the span that all eight share got 1.880).
- Host seed sweep: `make host-seeds` has run seeds 1 to 200 of ten of its
  14 tests, and seeds 1 to 59 of host_rand_mix, host_rand_bp,
  host_rand_hot and host_rand_evict. Each of those four runs the same
  stimulus and checks as the first part of its counter variant, so the
  variants cover their seeds. Seeds 50 to 200 ran on the design with the
  hit claim, the walker share and the retry queue's read order, before
  the turn of the clients, on plain Verilator
  (`HOST_SEEDS_VERILATE=verilator`, about a fifth of the simulator's
  processor time), and all 1,550 of those runs passed. One seed of all 14
  tests takes 164 to 198 s of processor time on the Verilator binary. The
  harness starts seed n + 1 one draw after seed n, so neighbouring seeds
  give related runs, and seeds 507 to 509 of a claim stress test gave the
  same run. The 200 seeds are therefore fewer independent runs than their
  number says. SEED_STRIDE=10000019 spaces the seeds of a sweep apart, and
  a sweep of 50 such seeds (10,000,019 to 500,000,950) of the ten tests,
  on the design with the turn of the clients and before the write-data
  lanes took turns, passed all 500 runs on plain Verilator, with longest
  host request waits of 14,913 (host_victims), 16,796 (host_victims_poison)
  and 1,976 cycles (host_victims_tight). host_victims and host_victims_poison queue host requests
  faster than the block grants them, and their longest waits reached
  15,241 (seed 199) and 17,509 (seed 51) of the 20,000 cycles their
  watchdog allows. On the tree before the turn held its line for a
  sleeping access, a sweep of 30 seeds spaced the same way
  (1 to 290,000,552) ran the 14 tests, the five tests of the turn of the
  clients and the three claim stress tests on plain Verilator (660 runs,
  8,725 s of processor time with the build). All passed except
  claim_stress_set at seeds 220,000,419 and 270,000,514 (see Client
  accesses on hot lines above), and the longest host request waits were
  14,058 (host_victims), 16,165 (host_victims_poison) and 1,903 cycles
  (host_victims_tight).
- stash_rate_loaded meets its targets because a header moves to the
  reader's partition on its first read, so the header partition holds only
  unread headers and the test no longer runs at the header maximum.
- Layout: the trial block (the whole cache at the reduced size with slice 0
  placed, so every unit is laid out) routes and meets setup, hold,
  recovery and removal at WC and BC (`make pnr`, report step). Global
  routing ended 31,031 tracks over the derated capacity before the repair
  of timing (7,581 on the tree before), and detailed routing cleared every
  violation. Hold has 10.6 ps to spare at WC and 8.5 ps at BC. The front end's
  macros are placed by a script of ours (`syn/pnr/fe_macros.tcl`) in a
  column of one tile per client port beside the pins, and the macros of
  the slice and the configuration unit are left to the macro placer. The
  release of the reset is timed and repaired from the clock tree on; before
  this tree it was never timed, and the layout before it missed recovery at
  WC by 266.1 ps once it was. In the stock ASAP7 BC library the XOR2 and
  XNOR2 arcs are skipped, and the macros have one timing file for both
  corners.
- Equivalence: the equivalence step of `make pnr` fails, so `make pnr`
  fails. Every job on the synthesized netlist passes (the whole block, the
  five units of the top, the glue and the front end's five parts, 33 jobs),
  and the whole routed netlist is proved equal to the RTL, but the 32 unit
  jobs of the routed netlist do not pass. The layout adds ports to the kept
  modules (clock tree and repair nets), so the wrappers of the front end's
  parts get no reference, and it leaves nets without a source at the pins
  of the units of the top (for example quota flag inputs of the slice that
  the repairs no longer read inside it), which the checker refuses
  (exit 3). A floorplan hook keeps the drivers of unread inputs that the
  removal of dead logic would take out, which is not enough. Keeping the
  modules' ports through the layout (`set_opt_config -keep_module_ports 1
  -share_modules 1`) made the wrappers of the front end's parts pairable,
  and on that layout the reorder buffer's job and six of the eight write
  sides' jobs passed on the routed netlist; the others were refused for
  outputs that nothing outside the module reads, whose drivers the removal
  of dead logic takes out. On this die that layout's global routing
  was 1.5 million tracks over capacity after the first routes and still
  over 52,000 late in its iterations, when the run was stopped, and on a 920 x 840 um die, met setup but
  missed hold at BC by 0.7 ps on a client port's write data input. A
  layout with that setting, the hook extended to unread outputs and a hold
  repair margin of 20 ps missed setup after global routing (-75.1 ps at
  the end of its repair) and was stopped, so the setting is not in the
  tree. The slice, cfg and block
  jobs treat x in the reference as don't-care, because the reference holds
  x in the memory interface's output stage, the top and a constant of the
  configuration unit. The jobs run in mode `replace`, because payload
  registers without reset that synthesis turns into constants (an error
  event's fields while it is not valid) differ under mode `reset`. The
  split of the memory interface and the data array into four modules was
  proved against each old module's synthesized netlist at the reduced size,
  the data array's proof with the scheduler's register names in the
  reference renamed to their old flat names (the reference is otherwise
  identical), so it is a proof of a renamed reference.
- Timing margin: synthesis spends all the time a path does not need on
  area, so the worst slack of `make synth` stays close to zero whatever
  the RTL (+9.7 ps on this tree). On the tree before the turn held its
  line for a sleeping access, `make synth SYNTH_SETUP_MARGIN=278`
  took a tenth of the period off every path and still met the clock by
  +34.4 ps, from a quota flag register to a ready bit of a slice's retry
  queue; on the tree before it was +30.5 ps, on a client port's W ready
  (from a write-side register of port 3), and the four worst paths to
  outputs in that run ended at W ready, so the reorder buffers' paths into
  RRESP kept at least +53.0 ps beyond the margin there. A reorder
  buffer that checks each bank before the bank choice took those paths above +81.7 ps beyond
  the margin but cost about 17,000 cells, and the worst path moved to a
  client port's W ready (+17.2 ps), which waits for the write crossbar's
  choice among the eight ports, so it was not kept. Before repair the data
  array's bank choice into the enables and addresses of its 64 macros
  reaches -2,284 ps in the slice's unit synthesis of the tree before,
  and -2,088 ps in `make synth` of this tree. The trial block's synthesis
  estimate misses the clock by 1 ps on this tree (382,778 cells; it met
  with 0 ps to spare on the tree before), on paths into the pins of kept
  units, which the layout buffers. Registering the
  macro inputs would add a cycle to the hit path's credit loop and drop a
  slice to 0.80 hit reads a cycle. The routed trial block has +141.3 ps of
  setup slack at WC.
- Maintenance: if a lower set ever takes over the walker's record, its
  waiters are woken only by the retry queue's 64-cycle timer (by reasoning,
  not seen). INVAL writes dirty data back, which the specification allows,
  so the allowance for dropped data has never run against a design that
  drops it. Two maintenance tests run on the full build, and the idle bound
  was not measured there. A dirty victim is written to memory as soon as it
  is read, before the answers of its back-invalidates, and an agent's
  forwarded data is written after it. The specification states this order
  and checks_victim_forward checks it.
- Host side: a slice sends one GO every five cycles, which the DDAT channel
  (one GO every two cycles for the block) makes enough. A slice's DBI or
  DRSP promise of a following message is withheld for one cycle when a hold
  opens in the same cycle, or when a GO arrives beside a single waiting
  WbCmp, which can leave one link cycle idle, and no test measures DRSP
  streaming.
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
- Coverage: the cover properties `CoverTurnCount` (a turn of the clients
  ended by its 63-cycle count) and `CoverTurnRunIdle` (a turn's count
  started in a cycle with no access of its line woken or in flight) are not
  reached by the runs of `make coverage`, since a turn begins only while
  client accesses of its line wait and so ends when one of them starts. `make coverage-full` ran on the tree before the hit claim, the
  walker share and the retry queue's read order, and its report was
  written from the runs of `make coverage` of that tree with the six
  full-build tests added, not by one call of the target on a loaded
  machine, where its build took about 74 minutes. The full-build tests
  add no point by source position. `make victim-partition` also ran on
  that tree. The counter unit's half-full accumulator, the data array's
  read and write waits and its read without a hint are reached only by
  their unit testbenches, and their cover properties are excluded at the
  top level with that reason. `make coverage` runs the 50 tests that a
  greedy set cover of a run of every reduced-build test chose
  (`dv/coverage_tests.tsv`, `make coverage-select`), and tests added since
  run until the selection is made again. The selection counts design
  points and plan cover points only, so 34 harness event counters outside
  the plan list (burst classes, the host.case counters and four checks
  counters) are no longer reached by `make coverage`, while `make test`
  still counts them. The 82 skip rows of earlier selections were not
  judged again on this tree.
- Formal: the client read side is proved only to 10 cycles from reset, so
  the wrap of its 64-slot ring, long bursts and stalls are checked only by
  the property simulation. Its order property lets a WRAP burst return to
  its first line, which every WRAP burst that starts inside a line now does.
  The deliberate test bugs of the proofs (`dv/formal/bugs.sh`) run outside
  CI. The full list last gave 24 as expected and 0 not; of the 25 now
  listed, only those of the directory engine and the hold store were run
  again (5 and 5 as expected).
- Models: the host model's turn of the clients begins at every grant
  that ends a hit claim and has one line, so it does not model the hold-off
  of other lines' requests, and `make model` was not run on this tree. The
  maintenance runs of the host model keep one host or NIC
  operation outstanding, plus a CLEAN with two host operations and no NIC
  access. The walker lock and the host claim are checked together only by
  a CLEAN run by hand (3,703,616 states, 296 s). The pipeline model has no
  walker passes, and its default runs leave out CleanEvict, so a writeback
  from a shared copy is not checked there, and it does not model the order
  of reads of one line against each other. The host model never has a
  client request waiting, so the client's wait behind host requests is
  checked only by simulation. Every default run took at most 98 s of
  search on one thread (see `dv/model/README.rst`), but `dv/model/run.sh`
  limits each run to 300 s of wall time, and on a machine at a load of
  about 24 the host model's CLEAN with two host operations took 443 s of
  wall time for 99 s of processor time, so `make model` can fail there on
  time alone.
- CI time: `bash .ci/run` does not finish within 60 minutes on two cores.
  A clean clone of a tree of this round took 88.0 minutes on two cores
  (85.3 on an earlier tree). A tree of an earlier round used 191.1
  processor-minutes on six cores, and this tree 224 on eight shared cores
  (not measured on two), more than two cores give in an hour. Most of it is the simulated cycles
  of the top-level tests (about 3.0 million), and in the simulator 92 to
  96% of a cycle is the model's own evaluation, which neither the build
  options (harness at -O2 or -O3, the simulator's -O0 or -O3) nor the two
  harness changes made reach; only fewer cycles or a faster simulator can
  close the gap. `make test` alone on two jobs took 65.8 minutes on the
  tree at the start of this round. The coverage step now runs a selection of its tests (37 to 49
  processor-minutes in the runs measured, where it took about 61), and the earlier changes
  (word-wide pin access, the coverage model in 32 units, shorter streams in
  four case tests) remain.
