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
 |        ID tracking, 32-line reorder buffers) + crossbars         |
 +---+--------------+--------------+--------------+-----------------+
     |              |              |              |
 +---v----+    +----v---+    +-----v--+    +------v-+    ia_host_port
 |slice 0 |    |slice 1 |    |slice 2 |    |slice 3 | <- host channels
 | pipe,  |    |        |    |        |    |        |    (held closed)
 | tags,  |    |        |    |        |    |        |
 | data,  |    |        |    |        |    |        |    ia_cfg <- APB4
 | MSHRs, |    |        |    |        |    |        |    tables, logs,
 | pool   |    |        |    |        |    |        |    interrupt
 +---+----+    +----+---+    +----+---+    +----+---+
     |              |             |             |
  memory AXI4 x4 (one per slice)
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
- Partition from AxUSER (direct, or through the 256-entry queue table) and
  stash writes on ports 0 and 1 carried to the slices.
- Four slices with the hashed line mapping, a one-operation-per-cycle request
  pipeline, an age-ordered 16-entry retry queue, 8-bank tag and data arrays in
  fakeram macros with SECDED and poison, patrol and demand tag scrub, the
  disabled bit and error-set table for uncorrectable tag errors.
- Miss path: 32 MSHRs per slice with read coalescing, a 64-entry line buffer
  pool with SECDED in four banks, two write-data lanes per slice, dirty
  eviction with write-back, write-through and read bypass when no way is
  eligible, same-address ordering at memory, memory read and write errors.
- Occupancy counters per partition and RRIP victim choice with the plan's
  eligibility order.
- APB4 configuration: queue-to-partition table, host-agent partition map,
  patrol scrub control, error logs with counts, first-error capture and
  interrupt enables, occupancy registers.
- Murphi models of the host protocol and of the slice pipeline (`make model`).

- Host coherence: the host port with its credited link, and in every slice
  the directory engine (RdShared and RdOwn with GO and data, back-invalidates
  on host requests, client reads of owned lines, client writes and stashes
  of shared lines and evictions, held victims, writeback absorption, orphan
  writebacks, unexpected messages), checked in unit tests and by the
  top-level `host_*` tests.

Not built yet: the quota unit
(partitions are unconstrained: every quota flag is zero), the stash fallback
counters, the maintenance walkers and the hit and miss counters.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| First read-data beat of a hit, cycles after the AR handshake, no contention | 9 | within 14 | `make test` (hit_latency) |
| All-hit random reads on all eight ports, lines per cycle | 3.06 sustained, 2.99 over the whole run | at least 3.0 | `make test` (throughput) |
| Stash lines per cycle on ports 0 and 1, while the cache fills | 0.990 | at least 0.939 | `make test` (stash_rate) |
| Stash lines per cycle on ports 0 and 1, every stash evicting a dirty line | 0.885 | at least 0.939 | `make test` (stash_rate_steady) |
| Read misses per cycle per slice, 45-cycle memory, through the whole block | 0.255 | 0.5 | `make test` (pool_bandwidth) |
| Read misses per cycle per slice, miss path alone with a modelled pipeline | 0.500 | 0.5 | `make test` (miss_throughput) |
| Flops outside macros per slice, full build | 19,916 | at most 20,000 | `make synth` |
| Flops of front end, host port and configuration unit, full build | 19,697 | at most 20,000 | `make synth` |
| Worst setup slack at 360 MHz, full build, slow corner, synthesis estimate of the placed design | +6.7 ps | 0 or more | `make synth` |
| Layout trial block (front end and one 256 KiB slice) at 360 MHz on ASAP7: nets routed, router DRC violations | all 546,457 routed, 0 violations | all routed, none | `make pnr` steps |
| Worst setup and hold slack of the trial block, slow corner (WC) | -544 ps, -473 ps | 0 or more | `make pnr` steps |
| Worst setup and hold slack of the trial block, fast corner (BC) | +831 ps, -310 ps | 0 or more | `make pnr` steps |
| Routed netlist of the trial block equal to its RTL | not proved | proved | `make pnr` steps |
| Host protocol model, two agents, two lines | no error, 2,517,115 states, liveness proved | | `make model` |
| Slice pipeline model, two agents, two lines | no error, 4,438,793 states, liveness proved | | `make model` |
| Mutants: 30 drawn (14 in control logic), caught or proved equivalent | 24 killed, 6 proved equivalent, 0 waived | all, at most two waived | `make mutants`, `make mutant-proofs` |
| Line and branch coverage of `rtl/` by the top-level tests | 90.0% of line points, 94.4% of branch points | 90% each, once coverage gates CI | `make coverage` |

`make synth`, `make pnr`, `make model`, `make mutant-proofs` and `make coverage`
run outside CI. `make pnr` places and routes one slice at 256 KiB with its
macros and the front end (`rtl/top/ia_llc_pnr_top.sv`), from the same
constraints as synthesis; the figures above come from one run of its steps
through `tools/pnr.sh`. The liveness proofs of the models are run with
`CHECK_LIVE=true` (see `dv/model/README.rst`).

`make ci` took 8 minutes 47 seconds on an idle eight-core machine, and
closed with "51 passed, 0 failed" and four known issues failing.

## Known issues

Each failing test below stays in the test list and is reported by `make test`
as a known issue without failing the run.

- The per-slice flop figure in the results table was measured before the
  directory engine. `make synth-unit UNIT=ia_slice` at the reduced size
  counts 21,402 flops with the engine against 19,948 without it, both before
  the pool and data-array reductions were merged, and 18,486 with the engine
  and those reductions (eight host data slots; the branch now keeps 16).
- A host request that must snoop is replayed after the answers and can lose
  the line to another request in between, so a host request has no bound on
  its wait under contention.
- `rtl/slice/ia_slice_pipe.sv` is 1,260 lines, past the team's split point.
- The quota unit is not built, so partitions are unconstrained and the victim
  partition target is not measured. The stash fallback counters, the
  maintenance operations (clean and invalidate by range or partition), the
  per-partition hit and miss counters and the quota override counter are not
  built either.
- The stash target's 95% core-read hit share is printed by `stash_rate_loaded`
  but not judged, because its condition (a 2 MiB header partition maximum
  and no fallback while under quota) needs the quota unit.
- `pool_bandwidth`: a slice sustains 0.255 read misses per cycle against the
  0.5 required. The slices are not the limit:
  each client port holds eight read bursts, which live about 66 cycles, so
  single-line reads reach 0.125 lines per cycle per port. A copy with 32
  bursts per port reached 0.485 per slice, but a burst table of that size in
  flops does not fit the front end's 20,000-flop budget. It needs a burst
  table held in RAM.
- `stash_rate_steady`: once every stash evicts a dirty line, ports 0 and 1
  reach 0.885 stash lines per cycle against 0.939. Probes found the client
  data entry of a stash held until the victim's memory B, and the single
  reader of victims for the memory W channel winning the pool banks in only
  one cycle of three. Fixes tried on copies reached 0.981 together but are
  not in the design yet (see the test plan's known failures).
- `stash_rate_loaded`: with cores on ports 4 to 7 reading each header, once
  evictions start the slices accept only about 0.57 core reads per cycle
  against 0.96 stashes, so reads fall more than 2,000 packets behind and the
  test fails as not measured under the target's condition.
- `wrap_poison_multi`: a WRAP write whose container spans 128 to 512 bytes and
  starts inside a half comes back to its first line at the end of the burst,
  and the front end writes that line with two line accesses. A poisoned half
  that the burst rewrites in full therefore stays poisoned, against the
  specification (13 of 78 cases). The data written is correct.
- A port other than the two stash ports keeps four bursts awaiting B, so it
  takes a single-line full write about every three cycles at most. No target
  covers this rate.
- Line and branch coverage is measured outside CI (`make coverage`) and is
  not yet a CI gate. Lines are at 90.0% and branches at 94.4%, without
  exclusions. The gaps are listed in the test plan.
- The layout trial block misses timing at both corners. The ports are timed
  against an ideal clock while the routed clock arrives 245 to 980 ps late,
  so the router added about 95,000 hold buffers on input paths, which also
  cost setup. Without them, register paths still fail at the slow corner
  inside the data array (-346 ps, a read row to the error hold register),
  from a front-end write address register through the crossbar and slice
  into a pool macro (-283 ps) and from the slice pool output stage to the
  front-end read cursor (-72 ps). The equivalence check of the netlist gave
  no answer from any start state and a difference with an incomplete
  counterexample after reset, which is not yet explained. The synthesized
  netlist has not been simulated from X.
- ECC errors in the line buffer pools and reorder buffers are injected only by
  the unit testbenches, not at the top level. Errors in the reorder buffers
  are corrected or poisoned but not logged.
- The top-level checker compares bytes one by one and does not check the
  order of same-ID reads of one line against each other.
