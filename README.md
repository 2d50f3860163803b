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
 | MSHRs, |    |        |    |        |    |        |    counters, logs
 | pool   |    |        |    |        |    |        |
 +---+----+    +----+---+    +----+---+    +----+---+    ia_quota: totals
     |              |             |             |        and flags to
  memory AXI4 x4 (one per slice)                          every slice
```

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the review table `doc/design_review.rst` and the test
plan `doc/verification.rst`. The C register header is `sw/ia_llc_regs.h`.

## Building and testing

```
make ci        # lint, elab, mutants and test, as CI runs them
make lint      # Verilator -Wall and slang on the full and the reduced build
make elab      # structural check: no latch, loop, undriven or multiply driven net
make test      # unit and top-level tests; closes with "N passed, N failed"
make model     # Murphi model checks (outside CI; needs the rumur package)
make synth     # synthesis of the full build, flop counts and slack (outside CI)
make pnr       # place and route of one slice at 256 KiB with the front end (outside CI)
make coverage  # line and branch coverage under Verilator (outside CI)
make mutant-proofs  # equivalence proofs of the mutants that no test can catch (outside CI)
make victim-partition  # victim partition target on the full build (outside CI, hours)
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
  line a burst writes is written by one line access, WRAP returns included.
- Partition from AxUSER (direct, or through the 256-entry queue table) and
  stash writes on ports 0 and 1 carried to the slices.
- Four slices with the hashed line mapping, a one-operation-per-cycle request
  pipeline, an age-ordered 16-entry retry queue, 8-bank tag and data arrays in
  fakeram macros with SECDED and poison, patrol and demand tag scrub, the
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
  client writes and stashes of shared lines and evictions. Evicted host-held
  lines are held with their data until every answer is in. Writebacks are
  absorbed by the transaction that holds their line, orphan writebacks go to
  memory with WbCmp and are logged, and unexpected messages are logged and
  dropped. Sixteen pool entries per slice hold host data, one per HDAT
  credit.
- Quotas: the quota unit adds the slice occupancy counters and broadcasts
  at-maximum and protected flags (guard band of 7 lines), victim choice
  follows the quota rules, and a host request may take a protected way,
  which is counted. The stash engine of each slice allocates without a fill,
  overwrites on a hit and writes through only for the two reasons the
  specification gives, which are counted.
- APB4 configuration: queue-to-partition table, host-agent partition map,
  quota registers, patrol scrub control, per-partition 48-bit counters (hits,
  misses, stash write-throughs by reason, quota overrides) held in a RAM
  macro, occupancy registers, and error logs for the slices, the host port
  and the front end with counts, first-error capture and interrupt enables.
- Murphi models of the host protocol and of the slice pipeline (`make model`).

Not built yet: the maintenance operations (clean and invalidate by address
range or by partition, with the drain rule of DR8). Their register window is
reserved.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| First read-data beat of a hit, cycles after the AR handshake, no contention | 10 | within 14 | `make test` (hit_latency) |
| All-hit random reads on all eight ports, lines per cycle | 3.08 sustained, 2.97 over the whole run | at least 3.0 | `make test` (throughput) |
| Stash lines per cycle on ports 0 and 1, while the cache fills | 0.994 | at least 0.939 | `make test` (stash_rate) |
| Stash lines per cycle on ports 0 and 1, every stash evicting a dirty line | 0.977 | at least 0.939 | `make test` (stash_rate_steady) |
| Stash lines per cycle with cores on ports 4 to 7 reading each header within 2,000 packets, header partition at four lines a set; share of core reads that hit | 0.926; 79.7% | at least 0.939; at least 95% | `make test` (stash_rate_loaded) |
| Victim partition, share of its standalone hit rate kept under an aggressor | not measured yet (the run was not completed) | at least 98% | `make victim-partition` |
| Read misses per cycle per slice, 0.5 offered, 45-cycle memory, through the whole block | 0.483 to 0.485 | 0.5 offered, at least 95% taken | `make test` (pool_bandwidth) |
| Single-line full writes per port, each port alone; all eight ports together | 0.500; 0.23 to 0.27 | 0.5 | `make test` (write_stream) |
| Flops outside macros per slice, full build | 18,882 | at most 20,000 | `make synth` |
| Flops of front end, host port and configuration unit, full build | 20,193 | at most 20,000 | `make synth` |
| Worst setup slack at 360 MHz, full build, slow corner, synthesis estimate of the placed design | +22.4 ps | 0 or more | `make synth` |
| Layout trial block (front end and one 256 KiB slice) at 360 MHz on ASAP7 | stopped in global routing; at the clock-tree stage (placement parasitics) setup -37.2 ps slow and +733 ps fast, hold +12.9 ps slow and +22.7 ps fast, 29,085 hold buffers, 357,763 standard cells and 218 macros on a 640 x 640 um die; see Known issues | all routed, no DRC violation, no negative slack | `make pnr` (layout step), with `syn/pnr/report.tcl` run by hand on the clock-tree stage |
| Trial block netlists proved equal to the RTL | synthesized netlist not proved: the checker stopped undecided (exit 2) after 2,384 s, because the reset synchronizer's second flop has no partner of its own in the reference; routed netlist not checked | proved | `make pnr` (eqcheck step) |
| Trial block's synthesized netlist started from unknown state | every control output known in reset and after it, init_done 34 cycles after reset | every control output known | `make pnr` (gatesim step) |
| One top-level test on a synthesized netlist | not run | passes | |
| Host protocol model, two agents, two lines | no error, 2,517,115 states, liveness proved | | `make model` |
| Slice pipeline model, two agents, two lines | no error, 4,438,793 states, liveness proved | | `make model` |
| Mutants: 41 drawn (25 in control logic), caught or proved equivalent | 34 killed, 6 proved equivalent, 1 survivor listed, 0 waived | all, at most two waived | `make mutants`, `make mutant-proofs` |

`make synth`, `make pnr`, `make model`, `make mutant-proofs`, `make coverage`
and `make victim-partition` run outside CI. `make pnr` places and routes one
slice at 256 KiB with its macros and the front end
(`rtl/top/ia_llc_pnr_top.sv`), from the same constraints as synthesis,
through `tools/pnr.sh`. The liveness proofs of the models are run with
`CHECK_LIVE=true` (see `dv/model/README.rst`). The model runs were not
repeated after the directory engine was built.

`bash .ci/run` on a clean clone took 13 minutes on an idle eight-core
machine (54 minutes of processor time) and closed with "88 passed, 0 failed"
and six known issues failing.

## Known issues

Each failing test below stays in the test list and is reported by `make test`
as a known issue without failing the run.

- `stash_rate_loaded`: with the header partition held at its maximum of four
  lines a set, ports 0 and 1 reach 0.926 stash lines per cycle against 0.939
  and 79.7% of the core reads hit against 95%. At its maximum the partition
  replaces only its own lines in a set, and the re-reference values then pick
  its newest unread headers first, because a core read sets the line it hits
  to 0 while a new stash enters at 1. This cause was found by reasoning and
  has not been confirmed by a probe.
- `write_stream`: every port alone streams single-line full writes at one
  line every two cycles, but with all eight ports writing together each gets
  0.23 to 0.27 lines per cycle. The specification does not yet state what
  write rate the four slices take together, and the cause has not been
  probed.
- `part_counters`: an access that meets its line pending a fill (a later beat
  of a FIXED burst, or a read that joins another read's fill) is counted as
  neither a hit nor a miss, so the hit counters fall short of the model.
- `error_buffers`: ECC errors in the line buffer pools are still logged with
  the data array's kinds (ErrDataCorr and ErrDataUncorr), not with the buffer
  kinds 10 and 11, and errors in the data array's write entries are corrected
  or poisoned but not logged. The front end merges a second reorder-buffer
  event of one kind on one port while the first is pending, so its counts are
  a lower bound. In the reorder-buffer cases the test also reads ERR_STATUS
  bits 10 and 11 as clear while their counts read 1, which has not been
  explained yet (the read may come before the front end's event is logged).
- `tag_multi_uncorr`: when one lookup finds two damaged entries in one tag
  row, both ways are disabled but only one ErrTagUncorr is logged and the
  occupancy counter falls by one, so it no longer equals a recount.
- `host_hdat_sixteen`: sixteen data-carrying host messages to one slice with
  their second beats held back hang. The slice keeps sixteen host data
  entries, one per HDAT credit, but a message is freed only when it is
  processed, so a link that spends all sixteen credits on first beats cannot
  send any second beat.
- The front end, host port and configuration unit together hold 20,193 flops
  against the plan's budget of 20,000 (`make synth`). The largest parts are
  the host port's three inbound stores (952), the queue table and quota
  registers of the configuration unit (2,432) and the counter accumulators
  (960).
- A host request that must snoop is replayed after the answers and can lose
  the line to another request in between, so its wait has no bound under
  contention. A host request whose partition is at its maximum with none of
  its lines in the set, and whose set has no protected way to override, waits
  until the partition falls below its maximum.
- The host-request override is not bounded by the guard band, so it can take
  a partition over its maximum by more than 7 lines as well as below its
  minimum.
- `rtl/slice/ia_slice_pipe.sv` is about 1,260 lines, past the team's split
  point of 600 lines of logic, and the stash engine's back-invalidate output
  has no reader, because the directory engine decides stash hits on shared
  lines itself.
- The timing margins are thin: +22.4 ps for the whole block by the synthesis
  estimate (`make synth`), on a path from the slice pipeline's P2 request
  register to the tag array's write data. The retry queue path to the
  tracker, which was the worst at +39.5 ps before the retry queue took its
  head request from the one-hot vector, is no longer among the paths the
  estimate lists. The P2 path stood at about +67 ps in the run before, so
  the estimate moves by tens of picoseconds from run to run. A few
  picoseconds remain in
  the front end's R data and write-data offer paths and in the memory
  interface's host-beat path when those units are synthesized alone.
- The layout trial (`make pnr`) was rerun on the RTL as it stood before
  the two timing changes below, with two threads on a shared machine, and
  was stopped in global routing for lack of time (4,944 tracks of overflow
  in its fourteenth extra iteration). The layout's summary script, run by
  hand on the clock-tree stage with placement parasitics, gives setup
  -37.2 ps at the slow corner, all on paths from the quota flag inputs
  (`quota_i`, a port with a quarter period of budget) to the tag array's
  write data; register-to-register paths meet by 11.8 ps and outputs by
  3.0 ps. Hold is met at both corners (+12.9 ps slow, +22.7 ps fast) after
  29,085 hold buffers, and setup at the fast corner by 733 ps. There is no
  routed area, router DRC count or routed timing, so none of the layout
  requirements is shown to be met.
- The trial block now keeps the launching registers of the queue table,
  slice settings and quota flags, as the full block has them in the
  configuration and quota units, and the retry queue picks its head request
  from the one-hot vector. With these, the synthesis estimate of the trial
  block went from -58.1 ps (the synth step of `make pnr`, flattened) to
  +65.0 ps (`make synth-unit UNIT=ia_llc_pnr_top` with the units kept). The
  layout has not been run on this version.
- The thinnest register-to-register path of the trial block runs in one
  cycle from a front-end write register through the write-lane grant of the
  crossbar and the memory interface into the data array's bank address and
  enable: 65 cells, -640 ps before repair and +65 ps by the estimate after
  it. It was handed to the owners of those units.
- The equivalence check of the trial block's synthesized netlist stopped
  undecided (exit 2) after 2,384 s: the reset synchronizer's second flop has
  no partner of its own in the reference, which breaks the checker's control
  rule. The routed netlist was not checked, because the layout was not
  routed.
- The trial block's synthesized netlist, started from unknown flops and
  macro contents, leaves reset with every control output known (`make pnr`,
  gatesim step); the routed netlist was not simulated. No top-level test has
  run on a synthesized netlist: `make synth-gate-test` is written but has not
  been run, because the reduced build was not synthesized.
- Line and branch coverage (`make coverage`, outside CI) was last measured
  before this version's units were added (90.0% of lines, 94.4% of
  branches). The cover point of reads reordered across IDs was taken off the
  list because each port now serves its reads in AR order.
- Mutant M031 survives. It clears the patrol scrubber's share counter in
  every cycle the scrubber is not chosen, so the scrubber never gets its
  guaranteed slot, but `scrub_saturated` now accepts 0.979 client reads per
  cycle in slice 0, which leaves free pipeline slots, and the scrub bound
  still holds. The test needs a load that fills every slot.
- The mutant equivalence proofs (`make mutant-proofs`) were last run before
  this version; the lines of M019, M020, M027 and M030 have moved since.
- Host checks: the directory and inclusion invariants are checked at quiet
  points through the tag backdoor, not continuously, and victims waiting for
  back-invalidates are not checked. Host agents never send poisoned data, the
  host-agent partition map stays at its reset value in the host tests, and
  host tests run on the reduced build only.
- The victim partition test (`make victim-partition`) has not completed a
  run, so the victim partition target is not measured.
