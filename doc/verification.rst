Intarsia-LLC top-level verification
===================================

The top-level testbench drives ``ia_llc_top`` from a C++ harness and scores
every response against a transaction-level model written from the interface
specification. The same harness builds under the simulator's C++ flow and
under Verilator, which also measures line and branch coverage. Tests are
directed or random on fixed seeds, and each one prints a single summary line
and exits non-zero on any mismatch, RTL assertion failure or watchdog.

Testbench
---------

A thin wrapper, ``tb_top``, splits the struct ports of the top into plain
field vectors, so the harness never depends on the bit layout of a packed
struct. Host messages pass through whole, and the harness packs them in the
field order of the host package.

The harness advances the design one clock at a time. With the clock low it
reads every output, lets each model see the handshakes of the cycle, raises
the clock, and then lets each model drive its inputs for the next cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Component
     - Job
   * - Client driver (x8)
     - AXI4 manager. INCR, WRAP and FIXED bursts, sizes of 1 to 32 bytes,
       unaligned starts, lengths up to 256, random IDs, sparse and empty
       strobes, W before AW, exclusive accesses, AxUSER partition, queue and
       stash fields, random R and B backpressure
   * - Response checker (x8)
     - Same-ID order of R and B, no interleaving of read bursts, RLAST on the
       last beat only, payload held while stalled, B only after the last W
       beat, response codes, read data against the golden memory
   * - Golden memory
     - Sparse byte store with the version history of each byte, poison per
       half line
   * - Memory model (x4)
     - LPDDR5X controller. Latency 45 cycles by default with optional jitter,
       a write latency of its own, reordering across IDs, optional R
       interleaving, AR, AW, W and R backpressure, RRESP, RUSER and BRESP error
       injection, a store shared by the four ports with counts of reads and
       writes per line. Write data can be held back and stored only with its
       B response, so a read issued too early returns the old line
   * - Host link model
     - Link-ready level with a settable rise time (before, with or after the
       block's), credits in both directions with a settable grant per
       outbound channel, delivery to the agents delayed at random or held
       back per agent, inbound data beats sent up to a few cycles behind
       their message and in either half order, with at most eight messages
       per slice that have one beat sent and the other not
   * - Host agents (x8)
     - One cache per agent in I, S, E or M that follows the host agent rules:
       one request or writeback per line, GOAck after GO and both beats, an
       answer to every back-invalidate (held behind its own writeback until
       WbCmp), silent drops of S and E, stores that open a write in the
       golden memory, random RdShared, RdOwn, DirtyEvict and CleanEvict.
       Every message of the block is checked on arrival (see below)
   * - APB driver
     - APB4 transfers with byte strobes, using the register header
   * - RAM backdoor
     - Tasks exported from ``tb_top`` read, write and flip bits of the tag
       and data RAMs of every slice and bank. The harness decodes tag words
       with the field layout of ``tag_entry_t`` and never uses the design's
       own decoder. Further tasks read and flip the rows of the line buffer
       pools (four banks a slice) and the reorder buffers (four banks a
       port) through the RAM wrapper's own backdoor, with the row count taken
       from the wrapper's depth
   * - Partition model
     - Per-partition hits, misses and occupancy, and the victim classes and
       stash write-through reasons of the quota rules (see below)

Reference model
---------------

The golden memory follows the rules of the interface specification, section
Ordering and outcomes. A write opens when its burst is first presented and
closes at its B handshake. Each byte keeps the versions that a later read may
still return. A read may return a version unless another write to that byte
closed at or before the read's AR handshake and is known to be later, either
because it was presented after the first write had closed, or because both
come from one port with the same AWID and it was issued second. A write
presented after the read's data arrived is never accepted. Where windows
overlap, both orders are accepted.

Poison is kept per 32-byte half line in three states: clean, poisoned and
open. A poisoned half must answer SLVERR, a clean one OKAY, and an open one
either. SLVERR is accepted while a half has been unclean at any time since
the read's AR handshake. The rules we apply are these:

- A memory read error or RUSER poison on either beat poisons both halves of
  the line. In the directed error test the error is kept in the memory store,
  so the line stays poisoned until it is rewritten.
- Randomly injected memory errors are one-shot, so the cache may drop the
  clean poisoned line and refetch good data. Both halves become open.
- One line access that writes all 32 bytes of a half makes it clean at the
  write's B. Until then the half is open. A partial write leaves the poison.
- Bytes whose data was lost to poison are not compared on an OKAY beat of an
  open half.
- The memory model accepts WUSER poison only for a half that is unclean or
  was unclean within the last 5,000 cycles, because a dirty line may reach
  memory some time after a newer write has been ordered.

After a reset the cache is empty and dirty data is lost, so the memory store
becomes the new golden image.

Host agents take part in the same slice order. An agent's stores form one
write that opens at its first store and closes when the agent gives the
data up (a DirtyEvict or a forwarding answer is queued). An agent in E or M
can also mark a half of its copy corrupt. The beat of that half then goes
out with its poison bit, and the half is poisoned in the golden memory when
the write closes, so client reads of it must answer SLVERR and GO data must
carry the poison. GO data is a read
whose window runs from the request's HREQ cycle to the beat, and each half
carries its poison bit under the client rules. The golden memory also keeps,
for each line, the agents that hold it and since when, and checks the single
writer rule from the client side:

- A client write whose B arrives while an agent has held the line since
  before the write was presented was performed without back-invalidating
  that agent.
- A client read whose data arrives while an agent has held the line in E or
  M since before the read's AR handshake was served without downgrading the
  owner.

Partition and counter model
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The partition model follows the interface specification, sections Caching,
replacement and partitions, Stash, and Registers. We count as follows:

- A line access is one line of a burst, or one beat of a FIXED burst. Each
  one is either a hit or a miss.
- A hit is a line access whose line is resident (pending its fill, clean or
  dirty) at its order point. Every other line access is a miss.
- Both are counted for the partition of the request, from AxUSER or the
  queue table, and not for the partition of the line.
- Occupancy counts each resident way for the partition that allocated it.
  A hit with another partition changes nothing.
- A miss allocates in an invalid way while its partition is below its
  maximum, then takes a way of a partition at its maximum, then any other
  eligible way. A way is eligible when it belongs to the requester's
  partition, or when the requester is below its maximum and the way's
  partition is not protected.
- The first client read that hits a stashed line no client read has hit
  yet moves the line to the reader's partition when the two differ, the
  reader's partition is below its maximum and the line's partition is not
  protected.
- With no eligible way a read goes around the cache and a write or stash
  writes through. A stash that writes through is counted as at its maximum
  when its partition is at its maximum and holds no line in the set, and as
  having no eligible way otherwise.

The model places accesses in the order the test hands them over. This is the
slice order only while no two accesses to one line are in flight, so
part_counters never issues a burst that shares a line with one in flight.
Within a victim class the re-reference value and the way number decide,
which the model does not keep, so it records the victim as ambiguous
whenever the class holds ways of more than one partition. The quota tests
check bounds (minimum, maximum plus guard band, no growth) instead of exact
victims for that reason.

Continuous checks
-----------------

- Every R beat and B response is scored, and every AXI rule listed above is
  checked on each port.
- Every memory access is one 64-byte aligned INCR burst with AxLEN 1 and
  AxSIZE 5 on the port of the line's slice, with the address bits above the
  build's width at zero. WLAST is on the second beat.
- At each memory port no read of a line is issued while a write of it is
  outstanding, no write while a read of it is outstanding, two writes of one
  line outstanding together share an AWID, and no two reads share an ARID.
- While reset is asserted the client readies, the client B and R valids,
  the memory request valids, ``irq_o`` and the host port outputs are low,
  from the moment reset is asserted. The harness evaluates the design after
  it lowers ``rst_ni`` and before it samples any output, so an output that
  waits for a clock edge is caught. The first reset of a test is checked
  from its first clock edge only. An internal reset net can start low from
  the random initial state, and the simulator then sees no falling edge and
  keeps the flops behind it at random values until the clock edge, which
  silicon would not do. The reset_mid and apb tests also check the memory
  RREADY and BREADY and ``apb_pready_o``, and print how many valids were
  high just before and just after ``rst_ni`` fell.
- After reset the first client ready comes no earlier than SetsPerSlice/8
  cycles and no later than SetsPerSlice/8 + 16 cycles, and the memory ports
  stay idle until then.
- Same-ID reads of one line are placed in issue order. For each port, ID and
  line the checker keeps, byte by byte, the writes the last read may have
  returned. A later read fails when every write its byte may come from is
  known to be ordered before every write the earlier read may have returned
  (closed before it was presented, or an older same-ID write of the same
  port). A value that two writes share is never flagged.
- The host port never lowers ``host_link_ready_o`` without a reset and
  sends no credit or message while either level is low (host_link_order
  also checks that the level rises no earlier than the tag
  initialization). The block never holds more inbound
  credits than its buffers (8, 8, 8 and 16) and never sends without a
  link credit.
- Every DRSP and DDAT message answers a request outstanding at the pins:
  GO_S only for RdShared and GO_E only for RdOwn, no second GO, beats only
  after their GO, half 0 before half 1, WbCmp only for a writeback whose
  beats have all been sent.
- No back-invalidate arrives while the agent's answer to an earlier one for
  the line is unsent, or while a grant of the line is on its way (GO or
  data received, GOAck not yet sent).
- The host invariants below are checked in every cycle of every host test,
  with the occupancy recount at quiet points.
- A host request or writeback without its answer for 20,000 cycles ends the
  test.
- A cycle watchdog ends every test, and a stall watchdog fails a test when no
  R or B handshake happens for 20,000 cycles with transactions outstanding.
  Cycles in which no client has a transaction outstanding are not counted.
- RTL assertions are compiled in, and any failure ends the test.

Host invariants
~~~~~~~~~~~~~~~

The requirements name four correctness invariants for the host side. The
first three are checked while traffic runs, the last at quiet points.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Invariant
     - When
     - How
   * - One writer or many readers, across agents and clients
     - Every cycle
     - At each GO on the DRSP pins, no other agent may hold the line in E or
       M, no other agent may hold it at all for GO_E, no grant of the line
       to another agent may still await its GOAck, and no back-invalidate of
       the line to any agent may be unanswered, because that one's
       transaction or victim still holds the line. When an agent takes
       the line on delivery of its GO and data, the same holds for the
       copies of the others. The golden memory fails a client write whose B
       arrives while an agent has held the line since before the write was
       presented, and a client read served while an agent held the line in
       E or M since before its AR
   * - Every host-held line resident or back-invalidated
     - Every cycle, each held line at least once in 256 cycles
     - Each line an agent holds must be resident (clean or dirty) with the
       agent's sharer bit, and with the owner flag and no other sharer when
       it is held in E or M. Otherwise a back-invalidate of the line must be
       outstanding to that agent at the pins, which covers a victim waiting
       for its answers. A line found wrong is looked at again every 8 cycles
       and fails once it has stayed wrong for 1,000 cycles in which the
       block held a DBI credit. Each back-invalidate whose line is not
       resident when it appears is counted as a victim seen, and the random
       host tests print the count
   * - Each read returns the last write
     - Every R and DDAT beat
     - The golden memory judges client reads and GO data alike. An agent's
       stores are one write in it, which closes when the agent gives the
       data up, and poison from an agent marks the half when that write
       closes. Held S and E copies are compared with the last write every 64
       cycles of random traffic
   * - Occupancy equals a recount of the tags
     - Each quiet point and the end of each host test
     - OCC of all 32 partitions against a walk of the tag arrays, after the
       block has been idle for 400 cycles

The tag arrays are read through the backdoor, and tag writes wait in a
write buffer for a few cycles, so the backdoor view trails the design. A
victim's back-invalidates also wait for DBI credits, which the link may hold
back. A held line can therefore look wrong for a while in a correct design,
and the inclusion check fails only a line that stays wrong. The settle time
counts only cycles in which the block held a DBI credit, so a test that
holds the link back cannot trip it. The single-writer checks need no
settling, because every dependency passes through the pins in order: the
block sends a GO only after the answers it waited for, and an agent answers
a back-invalidate only after it has been delivered. Occupancy needs an idle
block, since a counter and its tag entry change in different cycles and the
register reads take cycles of their own.

The inclusion check accepts a victim while its back-invalidates are
outstanding, but it cannot see the victim's data in the block. A victim
that lost its data is caught only when the line is read again. A line whose
tag entry a test destroys on purpose (host_dr7) is taken off the check.

Every test starts from a random initial state. Verilator builds with
``--x-initial unique`` and runs with ``+verilator+rand+reset+2``, and the
simulator's C++ flow honours the same options.

Tests
-----

The tests are in ``dv/env/tests``, one file per area (basic, errors,
perf, stash, host, counters and maintenance), and each file registers its
tests in a table at start-up. The helpers they share (bring-up,
backpressure, random traffic, line reads and writes, the error log and
occupancy registers) are in ``ia_test_util``, the request tally of the
counter tests is in ``ia_count_model.h``, the per-cycle host checks are in
``host_checks``, and ``ia_main.cpp`` holds only the entry point.

``dv/top/run.sh`` builds both configurations and runs ``dv/top/tests.list``
(build, test and seed on each line). Tests listed in
``dv/top/known_issues.list`` are reported but do not fail the run. A line
there names a test, or one seed of a test as ``test:seed``. The script
takes its settings from the environment:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Variable
     - Meaning
   * - ``SIM_VERILATE``
     - Compile command that takes Verilator options (default ``$VERILATOR``)
   * - ``VERILATOR``
     - Verilator (default ``verilator``)
   * - ``BUILD_DIR``
     - Output folder (default ``build/top``)
   * - ``RTL_ROOT``, ``RTL_LIST``
     - Folder the file lists name their files from, and the design file list
   * - ``JOBS``
     - Parallel compile jobs and tests (default all cores)
   * - ``COVERAGE``
     - 1 adds line and user coverage (Verilator only)
   * - ``TESTS``, ``STAGE``
     - Another test list, and build, run or all
   * - ``TEST_TIMEOUT``
     - Wall-clock limit of one test in seconds (default 900)

A test also takes ``+keep_going`` to report every mismatch instead of
stopping at the first, and ``+trace_addr=HEX`` to print every write and read
of one byte. Neither is used by the test list.

Verilator compiles the design slowly: the two builds took 13 minutes on two
cores, while the simulator's C++ flow builds them in seconds. With the
simulator the whole list, builds included, took 9 minutes with four jobs on
a shared, heavily loaded machine. Both times were measured before the
maintenance, counter and newer host tests were added to the list. The per-landing run therefore uses the
simulator, and Verilator serves the coverage run (see Line and branch coverage).

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 62

   * - Test
     - Build
     - Seed
     - What it checks
   * - smoke
     - reduced
     - 1
     - Full-line write and read back on every port, a read from another
       port, a read of untouched memory, a narrow unaligned burst
   * - bursts
     - reduced
     - 2
     - Every burst type and size with lengths 1 to 256, written and read back
       the same way and as whole lines
   * - rand_rw
     - reduced
     - 3, 4
     - Random mixed traffic on all ports over 2,048 lines with aliased
       address bits, 10% backpressure
   * - rand_hot
     - reduced
     - 5
     - Eight hot lines shared by all ports, short bursts, two IDs, so
       concurrent writes and reads of one line meet constantly
   * - rand_bp
     - reduced
     - 6
     - Heavy backpressure on client and memory channels and memory latency
       of 120 to 200 cycles
   * - set_thrash
     - reduced
     - 7
     - 40 and 24 lines mapped onto single sets, so every access evicts and
       dirty lines are written back and refetched
   * - exclusive
     - reduced
     - 8
     - Exclusive reads and writes answered OKAY and performed
   * - stash
     - reduced
     - 9
     - Stash writes on ports 0 and 1, the stash bit ignored on ports 2 and 3,
       cores reading the lines back
   * - mem_err_read
     - reduced
     - 10
     - RRESP error and RUSER poison on either beat give SLVERR on every beat
       of the line, a whole-line write clears it and a partial write keeps it,
       a dirty poisoned line is written back with WUSER on both beats and
       comes back poisoned, ErrMemRead is logged and captured without
       interrupt
   * - mem_err_write
     - reduced
     - 19
     - BRESP errors on write-backs, the ErrMemWrite count equals the errors
       returned, the capture names slice 3, the interrupt rises and falls
       when the status is cleared
   * - rand_err
     - reduced
     - 11
     - Random memory errors of every kind under random traffic over more
       lines than the cache holds
   * - mem_interleave
     - reduced
     - 12
     - Memory R beats of different IDs interleaved, with latency jitter
   * - reset_mid
     - reduced
     - 13
     - Three resets in mid-traffic, every output low from the moment reset is
       asserted, a transfer presented on every port from the first cycle
       after reset, traffic afterwards against the memory image
   * - hit_latency
     - reduced
     - 14
     - First read-data beat of a hit on every port and slice, fails above 14
       cycles
   * - throughput
     - reduced
     - 15
     - Single-line reads to 2,048 resident lines on all eight ports, fails
       below 3.0 lines per cycle or on any miss
   * - occupancy
     - reduced
     - 16
     - Occupancy registers after write, read, partial write and stash
       allocations with direct and queue-mapped partitions, and after hits
       with other partitions
   * - occupancy_backdoor
     - reduced
     - 16
     - Six rounds of random traffic with stashes, direct partitions and a
       queue table rewritten each round, from a few thousand lines to more
       than the cache holds. On an idle block after each round, every OCC
       register equals the recount of the tag arrays (ways in P, C or D that
       are not disabled, per partition) and STATUS.OCC_APPROX is clear
   * - tag_errors
     - reduced
     - 20
     - Single-bit tag flips corrected on demand (scrub off) and by the
       patrol scrub (interval 16). The entry is rewritten exactly as before
       the flip, ErrTagCorr counts each flip once, a further scrub pass finds
       nothing, the capture names slice, set and way, and no interrupt rises.
       Double flips in the tag field of five sets of one slice: the way is
       disabled and stays unused after 24 more fills, ErrTagUncorr and the
       interrupt, OCC of the damaged entry's partition drops by one,
       OCC_APPROX is set, misses in the four listed sets give SLVERR while
       hits are served, the fifth set logs ErrErrsetFull and reads memory,
       ERRSET_CLEAR lets misses read memory again while lines filled with
       poison stay poisoned until rewritten
   * - data_errors
     - reduced
     - 21
     - Single-bit flips anywhere in a coded line: data corrected, ErrDataCorr
       once per read, the stored line left as it is, no interrupt, and no
       further logging after the line is rewritten. Two flips in one coded
       word of one half: SLVERR on exactly the beats from that half, full and
       narrow, OKAY on the other half,
       ErrDataUncorr with capture and interrupt. Evicted by 64 fills of its
       set, a dirty damaged line reaches memory with WUSER on that beat only
       and its good half intact, and a clean one is dropped without a write
       and read again from memory
   * - dr3_partial_pair
     - reduced
     - 22
     - Two partial writes to one resident line from two ports a cycle apart,
       a read right behind them and one after, 300 times. Then a write and a
       read of one line from two ports a cycle apart in both orders, 400
       times, scored by the golden memory
   * - dr2_write_aggressor
     - reduced
     - 23
     - Port 0 streams 3,000 full-line write misses into 32 sets filled with
       dirty lines while ports 4 to 7 read 6,000 resident lines. Fails on a
       stall or a wrong read, and prints the lines per cycle of both
   * - pool_bandwidth
     - reduced
     - 24
     - Read misses to new lines offered at two lines per cycle (about 0.5
       per slice) with 45-cycle memory. Fails when a slice's memory reads
       fall below 95% of the misses offered to it
   * - wrap_poison
     - reduced
     - 25
     - Lines filled with RUSER poison on both beats, then rewritten whole by
       one burst from another port: ten WRAP bursts of 4, 8 and 16-byte
       beats from several start offsets, and four INCR bursts of 4 to
       32-byte beats as controls. The read that follows must be OKAY on both
       halves with the new data. Fourteen cases in two rounds over the slices
       and ports, each on a line of its own, so every case runs after a
       failure
   * - wrap_poison_multi
     - reduced
     - 33
     - WRAP writes of 128, 256 and 512 bytes (4, 8 and 16 beats of 8, 16
       and 32 bytes) to containers aligned to their size, with starts in the
       first, middle and last lines and inside halves, so the start line is
       visited again at the end. 26 cases in three variants: every line
       filled with RUSER poison first, every line resident and clean, and
       no line resident. Each line is then read from another port and must
       be OKAY with the burst's data. The first slice of each container
       rotates over the slices
   * - scrub_under_load
     - reduced
     - 26
     - Patrol scrub at interval 16 while all eight ports keep eight hit reads
       queued on 128 resident lines. Twelve single-bit tag flips in other
       sets must be restored within 30,720 cycles, one and a half times the
       service bound of the specification. ErrTagCorr counts twelve, the
       error status holds only ErrTagCorr, and no memory read is made while
       the load runs
   * - scrub_saturated
     - reduced
     - 32
     - All eight ports keep 48 single-line hit reads pending on 128 lines of
       one slice, and no memory read is made. Sixteen single-bit tag flips in
       other sets of that slice and four in an idle slice must be restored, and
       counted once each by ErrTagCorr, within SetsPerSlice x (SCRUB_INTERVAL +
       64) cycles of the CTRL write that enables the scrub. Interval 16, then
       interval 4 on a second slice. The AR handshakes are rebuilt from the
       read latencies, and the run is invalid unless a read waited on the AR
       channel in 95% of the cycles. Prints the reads per cycle the slice
       accepted
   * - scrub_full_slots
     - reduced
     - 65
     - One slice with every requester of its pipeline loaded: all eight
       ports keep 96 single-line hit reads and 12 full-line hit writes
       queued, and the eight agents keep RdShared requests for 96 resident
       lines of the slice waiting for HREQ credits (each drops its S copy
       silently and asks again). Thirty-two single-bit tag flips in that
       slice must be corrected within SetsPerSlice x (SCRUB_INTERVAL + 64)
       cycles of the CTRL write, at interval 4, and ErrTagCorr must count
       32. The run is invalid unless a host request and a client read both
       waited in 95% of the cycles. Prints the reads, writes and host
       requests completed per cycle. It kills mutant M031 of ``make
       mutants``, which is no longer a survivor
   * - rand_mix
     - full, reduced
     - 29, 30
     - Random traffic on all ports, 900 bursts each: a resident region of
       1,536 lines, 40 lines on each of three sets per slice with tags up to
       the top address bit, far lines anywhere, aliased address bits in the
       reduced build, six IDs per port, client and memory backpressure, and
       memory reads of 45 to 105 cycles that complete out of order across
       IDs. Then eight pairs on one port, an older partial write held behind
       a 300-cycle fill and a younger full-line write of another ID
   * - wb_then_read
     - reduced
     - 31
     - 48 sets over the four slices. A dirty line (whole or partial write)
       fills a set with fifteen clean lines that are hit again, so it is the
       victim of the next miss. A read or write miss from one port evicts it,
       and another port reads it in the same or the next cycle, a third 12
       cycles later. Memory reads take 20 cycles and writes 160, AWREADY is
       high half the time, and write data reaches the memory store only with
       its B. Fails on stale data, when no line is written back or when no
       read reaches memory behind the write-back
   * - stash_rate
     - reduced
     - 27
     - Ports 0 and 1 stash full lines to random addresses over all slices,
       queue 77 mapped to partition 21, WVALID high in every cycle, 45-cycle
       memory, the other six ports idle. Fails below 0.939 lines per cycle
       over 20,000 cycles after 2,000 of warm-up. The reduced build's cache
       of 16,384 lines fills at about cycle 17,000, so most of the window
       allocates without evicting. stash_rate_steady measures the full cache.
   * - stash_rate_loaded
     - reduced
     - 28
     - The same stash traffic while ports 4 to 7 read each stashed line once.
       Each read is handed to the least loaded core port (32 reads, 16 IDs)
       at a random point up to 1,900 packets after its header's B, and
       stashing goes on until the last read is done. Fails on the stash rate
       as above, and fails as not valid when any read has its AR handshake
       more than 2,000 packets after the B. A read hits when its line had no
       memory read between its hand-over to the port and its last R beat.
       The header partition's maximum is four lines a set (2 MiB in the full
       build, 256 KiB in the reduced one, the same share of each set). The
       first read of each header moves it to the cores' partition, so the
       header partition holds only unread headers and stays under that
       maximum. Fails below 95% hits and on any stash of the header
       partition written through with no eligible way, and prints the
       write-throughs at the maximum. Prints the hit share, ARREADY stalls and read latency per
       port, and stashes and core reads accepted per 2,000 cycles
   * - stash_rate_steady
     - reduced
     - 34
     - The stash traffic of stash_rate, with the window opened only when the
       cache is full of stashed dirty lines. That is the first cycle in which
       every set has had a B for 16 stashes (a stash takes an invalid way
       while its set has one) and at least 1.25 times the 16,384 lines have
       been stashed. Fails below 0.939 lines per cycle over the next 20,000
       cycles, and fails as not valid when memory writes in the window fall
       below 90% of the stashes. Afterwards OCC of the header partition must
       equal the line count, and every stash must be accounted for by a
       resident line or exactly one memory write. 64 evicted headers are read
       back from memory and scored by the golden memory. Prints W beats per
       cycle, the AWVALID waiting share, cycles from AW to B and memory
       writes per cycle
   * - apb
     - reduced
     - 17
     - Every output low in reset, ID and VERSION from the first cycle out of
       reset, reset values, read and write of tables, byte strobes, PSLVERR
       on unmapped and read-only addresses, no wait states, and a second
       reset that restores CTRL
   * - full_smoke
     - full
     - 18
     - The smoke test and a short random run on the full build

The tests below cover partitions, quotas, counters, buffer errors and the
client front end's capacity and ordering.

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 62

   * - Test
     - Build
     - Seed
     - What it checks
   * - write_stream
     - reduced
     - 40
     - Each port alone, then all eight together, streams 400 single-line
       full writes to 4,096 resident lines, so every write hits. The rate is
       taken from the AW and B handshakes between the 32nd and the
       32nd-last write. A port alone fails below one line every two cycles
       at AW, or when its AW-to-B time grows by more than 32 cycles over that
       span. The eight ports together fail when the sum of their rates at AW
       or at B is below 1.8 lines per cycle. Prints a MEASURED line per port
       and run, and one for the sums
   * - read_order
     - reduced
     - 48
     - Ports 4 to 7 read four lines, one ID per port, while ports 0 to 3
       rewrite them whole or in 4-byte pieces, with memory jitter. Every byte
       is judged by the same-ID order check, and the test fails when no byte
       was compared
   * - error_buffers
     - reduced
     - 41
     - A dirty victim is held in the line buffer pool of each slice while the
       memory port refuses AW and W. The pool is searched every cycle and the
       error goes in as soon as the victim's beat appears: one flipped bit in
       half 0, or two bits 16 apart in one 64-bit word of half 1, so they share
       a code word also under bit interleaving of up to 16. Free rows that
       still hold the client data are spoiled first. Memory must get the
       corrected half, or WUSER on the damaged half and the good data on the
       other. The count, status, capture (kind, slice, the victim's or the
       request's line or zero) and interrupt are checked, and the line is read
       back. Then a four-line read on each port waits in the reorder buffer
       with RREADY low, and two of its beats get a single and a double-bit
       error: the first must come back OKAY with its data, the second SLVERR,
       the others OKAY. The cached line is read again unharmed. Pool and
       reorder buffer errors must be logged as ErrBufCorr and ErrBufUncorr
   * - part_counters
     - reduced
     - 42
     - 1,500 bursts a port over a region of eight lines a set: whole lines,
       stashes on ports 0 and 1, narrow accesses, two to four lines, FIXED
       bursts, random queue table. No burst shares a line with one in
       flight. OCC, hits and misses of every partition must equal the
       partition model, and OCC the recount of the tag arrays
   * - quota_lower
     - reduced
     - 43
     - Partition 3 fills 64 sets, then reads 64 more lines with 3,000-cycle
       memory. Once all are accepted its maximum drops to 1,000, below its
       1,088 lines. Fails if the fills do not all stay, if partition 3 grows
       while partition 4 allocates into its sets, if it is left above 1,007
       lines (the maximum and the guard band of 7), or if its later misses
       into empty sets take it above 1,007
   * - quota_guard
     - reduced
     - 44
     - Partition 5 (minimum 2,000) holds 2,600 lines, 1,600 of them in slice
       0. Partition 6 streams 49,152 write misses with a maximum of 13,984.
       OCC is sampled every 32 cycles. Fails if partition 5 drops below 2,000,
       if partition 6 passes its maximum by more than the guard band, or if
       partition 5 never lost a line
   * - quota_override
     - reduced
     - 45
     - A set full of a protected partition's lines. A read and a
       write of another partition may not take a way, and the write goes to
       memory. A host request must then take a way, and the override counters
       must rise by one
   * - stash_wt_reasons
     - reduced
     - 46
     - A header partition at its maximum of 64 lines: a stash to a set without
       its lines writes through, one to a set with its line replaces it. A
       stash to a set full of a protected partition, and one to a set whose
       ways all await fills (3,000-cycle memory), write through. The
       counters must show one write-through at the maximum and two with no
       eligible way, each for the stash's partition
   * - stash_no_fallback
     - reduced
     - 47
     - Write-backs held at blocked memory ports and reads on 2,000-cycle
       memory fill the trackers and pools. 256 stashes under their maximum
       into sets with room must wait, then all be resident, none written to
       memory, and both write-through counters zero. The run is invalid
       unless evicting writes were still waiting and the stash ports were
       held back
   * - victim_partition
     - full
     - 60
     - The victim partition target, run by ``make victim-partition`` outside
       CI. Partition 1 (minimum 1 MiB) reads a 512 KiB working set on ports 4
       to 7, 40,000 reads alone and then while partition 2 streams write
       misses over four times the capacity on ports 0 to 3. A read hits when
       its line had no memory read between its hand-over and its last beat.
       Fails below 98% of the standalone hit share

Error kinds
~~~~~~~~~~~

Each error kind is injected at the top level by at least one test. What each
test checks of the log is given in its row of the test tables.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Kind
     - Injected by
     - Tests
   * - ErrTagCorr, ErrTagUncorr, ErrErrsetFull
     - Tag RAM backdoor
     - tag_errors, tag_multi_uncorr, scrub_under_load, scrub_saturated,
       scrub_full_slots
   * - ErrDataCorr, ErrDataUncorr
     - Data RAM backdoor
     - data_errors
   * - ErrBufCorr, ErrBufUncorr
     - Buffer backdoor (pool and reorder buffers)
     - error_buffers
   * - ErrMemRead, ErrMemWrite
     - Memory model RRESP, RUSER and BRESP
     - mem_err_read, mem_err_write, rand_err
   * - ErrOrphanWb, ErrHostProto
     - Host link model
     - host_unexpected

Every error event is counted exactly, and error_buffers, tag_multi_uncorr
and part_counters pass. error_buffers takes the kinds of buffer errors from
the register header, which has kinds 10 and 11, so pool and reorder buffer
errors must be logged as ErrBufCorr and ErrBufUncorr, the reorder buffers
through the front end, as the interface specification says in Data errors
and poison. The reorder buffer case reads the log eight cycles after the last R beat, the
bound that the specification gives for a front end event. It read the log
at once before, and a probe showed that the read then came in the cycle the
front end presented the events, two cycles before they were logged.

The data array unit test flips one or two bits of a write entry's RAM
between the accept and the load, and expects one ErrBufCorr or ErrBufUncorr
naming the line when the entry is written. Its burst case reads two damaged
lines on both lanes in neighbouring cycles and expects all four events
counted, whether they come as single events or in a batch. The configuration
unit test draws for each source only the kinds that the specification gives
it, with a batch of random size up to the source's limit in one report of
four, and its model counts every event of a batch.

Host coherence tests
~~~~~~~~~~~~~~~~~~~~

The host tests are in their own file of the test folder and run with all
eight agents and the host invariant checks above. At each quiet point
(clients and agents idle, every credit back) they also walk the tag arrays:
no entry may record as owner an agent that holds the line in S, and the
occupancy counters must equal a recount. ErrHostProto and ErrOrphanWb must
read zero unless the test provokes them.

The four case files of the protocol models are run by a small interpreter
of their statements. The arbiter cycle that a statement names is not
visible at the pins, so each sweep is widened by four cycles at both ends.
The only-way setup leaves the named line the only usable way of its set by
disabling the other fifteen ways with double-bit tag errors, one way at a
time, and then clears the error-set table and the error log.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Seed
     - What it checks
   * - host_rand_mix
     - 41
     - Random client traffic at full rate over 1,024 lines with agents
       working on 256 of them, three rounds each ending at a quiet point
   * - host_rand_bp
     - 42
     - The same with client and memory backpressure and a tight link: one to
       three credits per outbound channel, slow delivery and late data beats
   * - host_rand_hot
     - 43
     - 64 hot lines shared by clients, stashes and agents
   * - host_rand_evict
     - 44
     - 24,000 lines, more than the reduced cache holds, so host-held lines
       are evicted with back-invalidates
   * - host_case_victim_older_pass
     - 45
     - Model case: a miss whose only candidate is a line just granted to an
       agent, with back-invalidates delivered ahead of DRSP
   * - host_case_victim_merge
     - 46
     - Model case: a host miss whose only candidate has a partial write
       merging
   * - host_case_wb_behind_victim
     - 47
     - Model case: a DirtyEvict behind the host miss that evicts its line. At
       shifts where the back-invalidate reaches the agent first, the agent
       has no line left and sends nothing
   * - host_case_link_credits_reset
     - 48
     - Model case: the link leaves reset 16 cycles before to 4 cycles after
       the block, then a RdOwn and a client read of the line
   * - host_bi_cross_wb
     - 49
     - A client write back-invalidates an agent in M whose DirtyEvict is sent
       6 cycles before to 6 cycles after it
   * - host_stash_modified
     - 50
     - Stashes from ports 0 and 1 to lines an agent holds modified
   * - host_dirty_victim_uncorr
     - 51
     - A dirty line held in S by two agents takes a double-bit data error
       and is evicted. Both agents are invalidated, ErrDataUncorr is logged
       and the read-back gets SLVERR
   * - host_set_all_bi
     - 52
     - All sixteen ways of a set held by agents and evicted by sixteen client
       misses while the link holds every back-invalidate, then host requests
       to the set while it is locked
   * - host_link_order
     - 53
     - The link level rising 8 cycles before to 8 cycles after reset release
       and one cycle before, with and after the block's level, with a request
       waiting in the agent so that it goes out in the first cycle it can
   * - host_reset_mid
     - 54
     - Three block resets in mid-traffic with the agents active, the link
       model reset with the block
   * - host_unexpected
     - 55
     - A message and a credit pulse while the link level is low, GOAck with
       no grant, RspI with no back-invalidate, RspS to BISnpInv, an orphan
       DirtyEvict (written to memory) and a DirtyEvict of a resident line the
       agent does not hold (discarded). Each is counted as ErrHostProto or
       ErrOrphanWb and both writebacks get WbCmp
   * - host_no_join_fill
     - 56
     - DR4: a client read served without allocation and a host RdShared of
       the same line, 0 to 5 cycles apart. The host request waits and
       allocates, and a later client write back-invalidates it
   * - host_wb_behind_miss
     - 57
     - R2-2: a DirtyEvict 2 cycles before to 6 cycles after the client miss
       that picks its line as the only victim
   * - host_dr1
     - 58
     - DR1 host half: RdOwn and a partial client write of one line 4 cycles
       apart either way, and a host-held victim read again by another agent
       at once
   * - host_dr7
     - 59
     - DR7 host half: the tag entry of a line held in M is lost. The
       DirtyEvict that follows is logged as ErrOrphanWb, answered and
       written to memory, and the line's miss returns poison until the
       error-set table is cleared
   * - host_hdat_interleave
     - 61
     - Eight data-carrying messages to one slice (DirtyEvicts and RspIFwdM)
       with every second beat held back 60 to 140 cycles, the most that the
       link model keeps half-sent in the other host tests
   * - host_hdat_sixteen
     - 62
     - The same with sixteen open messages, within the HDAT credits
   * - host_snoop_bound
     - 63
     - A RdOwn snoops two sharers whose back-invalidates are held in the
       link for 400 cycles, while every client port writes the line and two
       more agents ask for it. The requester must be granted within 150
       cycles of the answers' release and ahead of the other agents
   * - host_override_at_max
     - 64
     - An agent's partition is at its maximum with no line in a set whose
       ways all belong to a protected partition, and no other traffic runs.
       The request must take one protected way, count one override and be
       granted no later than an override below the maximum in a set of the
       same shape
   * - host_at_max_bound
     - 65
     - An agent's partition is at its maximum with no line in a set that
       holds lines of a partition at its maximum, one below it and a
       protected one, and no other traffic runs. The request must take a way
       of the partition at its maximum, count one override and be granted no
       later than a miss below the maximum in a set of the same shape. A
       second request in that set must replace the agent's own line without
       an override
   * - host_stall_one_credit
     - 100
     - One credit per outbound channel, and a link model that delivers each
       message in the cycle it arrives and returns its credit in the next
       cycle. In four rounds a client write to a line that eight agents share
       makes one slice send eight BISnpInv, and each must reach the link two
       cycles after the one before it. Then 48 RdShared hits over all four
       slices must be granted within four cycles each (two DDAT beats at two
       cycles) plus 24. It fails on the design before the change below, with
       a gap of three cycles
   * - host_poison
     - 63 (reduced), 67 (full)
     - Sixteen lines taken to M by an agent that then poisons one half and
       gives the line up by DirtyEvict, by RspIFwdM to a client write of the
       other half, by a forwarding answer to a client read, or by a
       forwarding answer to another agent's RdShared. Each client read of
       the line must get SLVERR on exactly that half's beat, every GO of the
       line to another agent must carry the poison on that half alone, and a
       full client write must clear it
   * - host_part_map
     - 64
     - AGENT_PART maps agent pairs to partitions 21, 13, 30 and 9, each pair
       working on 96 lines of its own, while the clients use partitions 1 to
       8 directly over 24,000 lines. QUOTA_MAX of partition 21 is 64, and
       the lines of its pair share eight sets, twelve to a set, so at its
       maximum it replaces its own lines there.
       OCC[21] is read every 256 cycles and may not pass 64 plus the guard
       band, and it must reach 64 or the run is invalid. At each quiet point
       every resident line of a pair's region must carry the pair's
       partition and every other line a client partition. Two rounds, each
       with host requests for 3,000 cycles and clients alone until every
       request is answered
   * - host_rand_full
     - 66 (full)
     - One round of host_rand_mix with 120 bursts per port on the full build
   * - tag_multi_uncorr
     - 60
     - Two, five and fifteen entries of one tag row damaged at once. Each
       damaged entry must be disabled, counted as ErrTagUncorr and taken off
       its partition's counter

host_victims_tight with seeds 93 and 101 used to stop on the host request
watchdog in its first round. The block did not hang. In the first 4,000
cycles of a round the agents queue about 1,700 requests at the link, 0.4
a cycle, and the block grants them in the order the link sends them. With
one DDAT credit every GO waits for two round trips of that credit, and the
block used a returned credit two cycles after its pulse, a cycle later than
the specification lets it, so the grants of all slices ran at about one in
12 cycles. The eight HREQ credits stayed in the block with requests that
waited for those grants, and the last request that the agents queued
waited about 20,000 cycles at the link (20,384 with seed 101). Seed 93
failed only after the change that lets a slice send on DBI and DRSP in
every cycle, because its margin was as small. The host port now sends a
message that waits for a credit in the cycle after the pulse, which cuts
the round trip of one credit from about six cycles to five. Its unit
testbench checks in every cycle that no message waits while the block holds
a credit of its channel, and host_stall_one_credit checks it at the pins.
With the change both seeds pass, and their longest waits at the link are
18,742 and 19,074 cycles. Over ten seeds the longest waits were 14,894 to
19,374 cycles, and none of seeds 1 to 60 reached the watchdog. The margin
stays small, because the agents still queue about five times more requests
than the link and the block grant (about 0.09 a cycle with one or two credits
per outbound channel), so this watchdog measures the link's own queue more
than the block. A hang of the block would still fire it, since a request that
the link has sent then gets no answer either.

The same sweep found a second weakness of the test. It needs one victim
held modified, but an agent stores to an E copy only when one of its random
actions picks that line, so the four runs we counted had only 10 to 23
answers with dirty data, and over the sweep 0 to 4 of them came from
victims. Eleven of seeds 1 to 60 (8, 14,
20, 21, 24, 28, 30, 38, 49, 52 and 60) end with "too few victims of held
lines (..., 0 modified; need 50, 1 and 1)". The data and memory checks of
those runs pass.

``dv/top/host_faults.sh`` applies deliberate test bugs, one at a time, to
copies of the tree and runs host_rand_mix, host_rand_hot, host_set_all_bi
and host_victims against each copy. Every test must fail, and the script
exits non-zero when one passes. It is not part of CI. The bugs sit in the
harness, where they stand for a block that misbehaves at its pins. With
``PREBUILT`` naming a reduced build of the unchanged tree, the script copies
that build and compiles only the changed harness file again. The table
gives the check that fired first in each test, from the last run of all
four bugs.

.. list-table:: Deliberate test bugs of the host checks
   :header-rows: 1
   :widths: 14 40 46

   * - Test bug
     - File and change in the copy
     - Check that fired first
   * - ddat_byte
     - ``ia_tb.cpp``: one bit of the twentieth DDAT beat is flipped
     - GO data against the golden memory, in all four tests
   * - go_op
     - ``ia_tb.cpp``: the tenth GO_S arrives as GO_E
     - The GO check at the pins, in all four tests
   * - keep_copy
     - ``ia_host_model.cpp``: every fourth BISnpInv to an S copy is answered
       with RspI while the agent keeps its copy, as if the block had lost a
       sharer bit
     - The per-cycle single-writer check at a later GO_E in host_rand_mix,
       host_rand_hot and host_victims, and the test's own residency check
       in host_set_all_bi
   * - phantom_copy
     - ``ia_host_model.cpp``: the twentieth GO_S also gives the agent a copy
       of a far line that the block never granted or recorded
     - The per-cycle inclusion check in host_victims (the line is neither
       resident nor back-invalidated, 1,000 cycles after the grant), and
       the copy check that runs every 64 cycles in the other three

Maintenance tests
~~~~~~~~~~~~~~~~~

The 18 maintenance tests below from maint_clean_range to maint_rerequest_bound,
with maint_drain_multi and maint_clean_rdown_after_walk (see Stash
hand-over, victims and occupancy under traffic), are in their own file of
the test folder, and maint_smoke is in a file of
its own. The slice unit test has maintenance cases of its own as well,
among them ``maint_drain`` for DR8. The 18 tests drive
the MAINT registers over APB and poll MAINT_STATUS with back-to-back reads,
so DONE is located to within two cycles.

The model of an operation works from the start cycle, the last cycle before
the setup phase of the starting write. When DONE is seen it reads memory by
backdoor, line by line over the scope, and each byte must hold a value that a
client read with its AR at the start cycle and its data at DONE could return
under the golden memory. That accepts the last write ordered before the
start and any write that overlaps the operation, and nothing older. The
golden memory keeps its versions from the start cycle onwards until the
check is done. For INVAL a byte may also hold what memory held at the start,
or any value written to memory while the operation ran, because the block
may drop dirty data. Where no traffic runs during the operation (the host
test, the one-line and whole-space ranges and the drain tests), memory must
equal the last write after CLEAN and CLEAN_INV.

Sixty-four cycles after DONE, when the tag write buffer has drained, the tag
backdoor and the host model are read for the lines that no burst or host
request touched since the start (the test tracks the lines of every burst in
flight). After CLEAN such a line is clean or absent and no agent holds it in
E or M. After INVAL and CLEAN_INV it is absent from every slice and no agent
holds it. After INVAL the golden memory of those lines is rebased to the
memory contents by a write of the testbench, and reads after every
operation are checked against the golden memory as usual.

Traffic of the random maintenance tests goes to two regions, each with its
own direct partition (5 and 6), so the partition scope is known line by
line. Clients run at full rate, memory takes AR, AW and W 60% of the cycles.
INVAL may drop writes ordered after its start, so before an INVAL the
traffic leaves the region of the scope and the in-flight bursts there
complete. Each test also fails if the scope held no dirty line at the start
or if every line of it was touched during the operation.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Seed
     - What it shows
   * - maint_smoke
     - 61
     - 48 full-line writes over every slice, CLEAN of their range, which
       must put each line in memory, a second CLEAN that writes none of them
       again, then CLEAN_INV of the whole address space, after which every
       partition's OCC and tag recount are zero and every line is read from
       memory again. MAINT_STATUS is polled every eight cycles
   * - maint_clean_range
     - 70
     - CLEAN over 600 to 1,200 lines of a 2,048-line region under random
       traffic with memory backpressure. Memory, line states, read-back and
       OCC against a recount
   * - maint_inval_range
     - 71
     - INVAL over such a range, with the traffic moved to the other region
   * - maint_clean_inv_range
     - 72
     - CLEAN_INV over such a range under random traffic
   * - maint_clean_part, maint_inval_part, maint_clean_inv_part
     - 73 to 75
     - The same three operations by partition, with MAINT_LAST below
       MAINT_FIRST to show that a partition operation ignores the range
   * - maint_stash_flush
     - 76
     - CLEAN_INV of partition 7 while ports 0 and 1 stash into it and ports
       4 to 7 read it
   * - maint_host
     - 77
     - Four rounds of agent and client traffic over 256 lines, then CLEAN by
       range, CLEAN_INV by the agents' partition, INVAL by range and CLEAN by
       partition. Before each operation the agents stop and the owners left
       store to their copies, and the test fails if no line of the scope is
       held in M. CLEAN must downgrade owners and put their data in memory,
       and the other two must leave no copy
   * - maint_drain_aw
     - 78
     - DR8: a dirty line is evicted with its write-back held before AW and W,
       then CLEAN_INV of that one line starts. DONE must wait until 2,000
       cycles later, when memory takes the write, and memory must then hold
       the data
   * - maint_drain_b
     - 79
     - DR8 with the write-back held before B (the memory model commits the
       data with B, 3,000 cycles after the last W beat)
   * - maint_refuse
     - 80
     - BAD_OP, BAD_RANGE and BAD_PART (partitions 32 and 255), the order of
       the checks, REASON kept after REFUSED is cleared, and nothing changed
       in the cache or memory after the refusals. BUSY while a CLEAN waits for
       memory, with an INVAL of everything refused and the CLEAN finishing on
       its own scope. A refusal leaves DONE set
   * - maint_status_irq
     - 81
     - Reset values, field masks and START reading 0. ``irq_o`` for DONE and
       REFUSED with each enable alone, both and none, lowered by clearing the
       bit or the enable. BUSY in the first read after the start
   * - maint_idle_bound
     - 82
     - On an idle block with 512 clean lines: CLEAN of the whole address
       space, CLEAN_INV of a range not cached and INVAL of the lines'
       partition, each within 2 x SetsPerSlice + 64 cycles. HIT and MISS of
       every partition are unchanged by the walks, and OCC drops to zero
   * - maint_saturated
     - 83
     - CLEAN of the whole address space while all eight ports read resident
       lines at full rate. The bound used is 64 cycles a set over the idle
       bound, 64 x SetsPerSlice + 2 x SetsPerSlice + 64 cycles
   * - maint_reset_mid
     - 84
     - A reset while a CLEAN_INV by partition is held busy by memory. Every
       MAINT register reads zero after it, ``irq_o`` is low, and a second
       operation under traffic then completes with its checks
   * - maint_reset_start
     - 85
     - A read of MAINT_STATUS, the range writes and a CLEAN_INV start queued
       in the first cycle after reset, with a client read and write pushed in
       the same cycle
   * - maint_range_edges
     - 86
     - One-line ranges (a line and its dirty neighbours, line 0, the top line
       of the decoded space, and a line named with address bits above
       PaWidth set), then CLEAN_INV of the whole address space, after which
       the tag arrays hold no line
   * - maint_rerequest_bound
     - 87
     - CLEAN_INV by range over 16 host-held lines, 12 of which agent 0 asks
       for again after every back-invalidate. DONE within 2 x SetsPerSlice
       + 64 cycles plus, per line of the busiest slice, two revisits of 72
       cycles and three host round trips (measured in the test), plus two
       memory latencies. Memory holds the data from before the start, and
       the four lines that are not asked for again leave the cache. The
       test also passed on the design before the walker record (511 to 514
       cycles), so it does not show the unbounded case

We applied three deliberate test bugs to a copy of the test file, outside
the tree and not scripted, to see that the checks can fail against the
merged design. Expecting CLEAN_INV after a CLEAN fails on resident clean
lines. Reading memory 1,000 cycles after the start in maint_drain_aw and
maint_drain_b, before the held write-back lands, fails on the evicted line.
Expecting CLEAN_INV memory after an INVAL passes, because this block writes
dirty data back on INVAL, so the INVAL allowance for dropped data has not
met a block that drops it.

The saturated bound assumes that a slice needs one walker pass per set when
nothing is written back. The specification states the 64-cycle slot
guarantee but not the number of passes, so a failure of this test alone
needs that number from the design before it is taken as a fault.

Counters against the model
~~~~~~~~~~~~~~~~~~~~~~~~~~

Eight tests rerun a random test and then compare the event counters with the
requests it made: rand_rw_counters, rand_hot_counters, rand_bp_counters,
stash_counters and the four host_rand tests with the suffix
``_counters``, each on the seed of the plain test. The plain tests stay in
the list as they were, so a counter fault does not hide their data checks.

Every burst handed to a client is split into line accesses as the
specification splits it, and each is tallied for the partition it names
(direct, or its queue through QUEUE_PART read at the end). Every granted
host request is tallied for AGENT_PART of its agent. Accesses to one line
overlap in these tests, so the model does not decide hit or miss for each
one. It checks what holds in any slice order:

- HIT plus MISS of each partition equals its requests, exactly.
- The misses of all partitions are at least the distinct lines accessed
  since reset, because the cache starts empty.
- With the quota registers at reset no partition is at its maximum or
  protected, so STASH_WT_AT_MAX and QUOTA_OVERRIDE read zero, and
  STASH_WT_NO_WAY is at most the partition's full-line stashes on ports 0
  and 1.
- OCC of each partition equals a recount of the tag arrays.

part_counters keeps the exact per-access comparison on traffic that never
overlaps on a line.

The slice unit testbench checks the events pass by pass. Every client
request the slice accepts, other than a burst's second read of a line, and
every host request it grants must give exactly one HIT or MISS event in the
cycle after the pass that decides it. A retried or replayed pass gives none,
and a host request is a miss when one of its passes allocated the line. A
directed case adds a second read of a line and a write that meets the line's
pending fill and is retried until the install, and expects one hit and one
miss from each pair.

We read the tally in ``ia_count_model.h`` against the Event counters
section of the specification, case by case. Each row says what the
specification counts and what the tally adds to the requests.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Case
     - Specification
     - Tally
   * - Burst over several lines
     - One line access, and so one HIT or MISS, per line the burst touches
     - One request per distinct line of the burst
   * - WRAP burst that returns to its first line
     - One line access per line, the return included in the first
     - The returning beats join the first line's request
   * - FIXED burst
     - One line access per beat. Later beats meet the line pending its fill
       and count as hits
     - One request per beat
   * - Beats without strobes
     - The line is still touched, so still a line access
     - Counted, the strobes are not looked at
   * - Access that meets a pending fill
     - HIT
     - Part of HIT plus MISS, which the tally compares as a sum
   * - Write or stash written through, read served around the cache
     - MISS of the request's partition. A stash also counts its reason
     - One request. STASH_WT_NO_WAY is bounded by the full-line stashes of
       ports 0 and 1
   * - Stash on ports 2 to 7, or a partial stash
     - An ordinary write, counted as one
     - One request, not counted as a stash
   * - Host request
     - One HIT or MISS for the agent's partition, however long it waits for
       a way
     - One request per GO received, with AGENT_PART of the agent
   * - Host writeback, snoop answer, walker pass
     - Not counted
     - Not counted

The tally agrees with the specification in every row. It reads QUEUE_PART
and AGENT_PART once, at the comparison, so a test that changes either table
during traffic would be scored wrongly. No counter test does so. The tally
is not cleared by a reset of the block, and no counter test resets.

Stash hand-over, victims and occupancy under traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests close gaps that the earlier plan left open. Each has a file of
its own in the test folder, except the two maintenance tests, which share
the maintenance file and its operation model.

The stash tests drive the partition model and the block through the same
line accesses, one at a time, so the model sees them in slice order. After
each step they read the tag entry of the line by backdoor (partition, spare
bit, re-reference value), every OCC register against the model, and the
recount of the tag arrays against OCC.

The victim tests crowd six sets of every slice with 22 host lines each, so
host requests and client accesses keep evicting lines that agents hold.
Agents read shared and owned, store, give up lines and, in the poison test,
corrupt one half of an owned copy before it leaves. At the quiet point
after each round every line not in the tag arrays is held by no agent, so
memory must hold its newest data. Each byte of such a line must equal the
last write of the golden memory, and each half must carry poison exactly
when the golden memory knows it poisoned. Halves whose poison is uncertain
and bytes that poison may have destroyed are left out. The run ends by
reading every host line back through the client ports, which back-invalidates
owners and scores data and SLVERR. A victim is recorded when a
back-invalidate reaches an agent for a line that is no longer in the tag
arrays, and the tests fail below 50 victims, or without a victim held by
two agents or more, or without one held modified.

Because the golden memory poisons a half when the agent's write closes, a
client read of that half already on its way could rightly return the older
data with OKAY and would be flagged. In host_victims_poison the clients
therefore access only other lines of the crowded sets until the read-back.

The occupancy invariant can be observed only at a quiet point. Tag writes
wait in a write buffer before they reach the arrays, and the specification
gives the counters no fixed delay against the arrays, so a recount taken
while traffic runs may see a way that the counter already holds, or the
other way round. Under traffic the specification gives two bounds that hold
in every cycle: a partition passes its maximum by at most the guard band,
and a partition that has reached its minimum stays at or above it under
client traffic. occupancy_live reads OCC of a random limited partition every
32 cycles and holds it to both bounds, and stops the traffic 16 times, after
every 1,000 cycles of traffic, each time waiting for every client to finish
and 400 cycles more before the recount.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Seed
     - What it checks
   * - stash_kept_at_max
     - 90
     - The reader's partition holds exactly its maximum (8 lines), so the
       first read of a header leaves it in the header partition with the
       spare bit clear and re-reference value 3. With the maximum one
       higher the next header moves, and the reader is then at its maximum
       again, so the third header stays. A second read of the kept header
       with room keeps it and sets the value to 0. HIT and MISS of both
       partitions must equal the model's
   * - stash_kept_protected
     - 91
     - The header partition has a minimum of 4 and holds 11 headers, the top
       of the guard band, so a first read keeps its header. A twelfth stash
       takes the partition out of the band and the next first read moves a
       header, which brings it back, so the read after that keeps its
       header. With the minimum cleared, the kept header stays on its
       second read and an unread header moves
   * - host_victims
     - 92
     - Two rounds of 180 bursts per port with the clients on the host
       lines 60% of the time, link and memory at normal rates
   * - host_victims_tight
     - 93
     - Two rounds of 200 bursts per port with one to three outbound credits
       per channel, a slow link and memory ready half of the cycles
   * - host_victims_poison
     - 94
     - host_victims with agents that poison a half of an owned copy in 12%
       of their actions, so RspIFwdM, RspSFwdM and DirtyEvict carry poison.
       At least 4 poisoned halves must be found in memory where the golden
       memory expects them
   * - occupancy_live
     - 95
     - Random traffic over 24,000 lines in six partitions with maxima of
       90, 300, 500 and 700 lines and minima of 120 and 400, stashes on
       ports 0 and 1 that the other ports' reads move. Each maximum and
       minimum must be reached, or the bounds checked nothing
   * - maint_drain_multi
     - 96
     - Three dirty lines in each of slices 0 to 2 are evicted just before a
       CLEAN_INV. Slices 0 and 1 hold AW and W of the write-backs until
       2,000 cycles after the start, slice 2 holds B for 12,000 cycles and
       stores the data only with B. DONE must come after the release and
       memory must hold every line at DONE
   * - maint_clean_inv_range
     - 97 (full)
     - The reduced-build test of that name on the full build, under random
       traffic. In the last run the operation over 697 lines, 405 of them
       dirty, was done within 6,028 cycles, and the test took 13.8 s of
       processor time
   * - maint_drain_multi
     - 99 (full)
     - The reduced-build test of that name on the full build, 13.8 s of
       processor time in the last run
   * - maint_clean_rdown_after_walk
     - 98
     - A range CLEAN of one dirty line while agent 0 sends RdOwn for it at 14
       offsets around the cycle at which the walker's write-back reaches
       memory (measured in a first round). Memory must hold the data written
       before the start at DONE, and no agent other than agent 0 may hold
       the line. Agent 0 may own it, because its RdOwn is ordered after the
       start

Measured targets
----------------

The targets below are measured by ``make test`` in the reduced build, and
each test fails when its target is missed. The stash_rate_loaded figures
come from a run with the stash first-read policy in place. The hit latency,
throughput, stash_rate and stash_rate_steady figures were measured before
these changes (maintenance, the split pipeline, the exact error events and
the host credit changes) and have not been taken again.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 34

   * - Measure
     - Target
     - Measured
     - Test
   * - First read-data beat of a hit
     - 14 cycles
     - 10 cycles on every port and slice
     - hit_latency
   * - All-hit read throughput, 8 ports
     - 3.0 lines per cycle
     - 3.08 lines per cycle (seed 15)
     - throughput
   * - Stash rate, ports 0 and 1, while the cache fills
     - 0.939 lines per cycle
     - 0.994 lines per cycle (seed 27)
     - stash_rate
   * - Stash rate, ports 0 and 1, every stash evicting a dirty line
     - 0.939 lines per cycle
     - 0.977 lines per cycle (seed 34)
     - stash_rate_steady
   * - Stash rate, ports 0 and 1, with core reads and the header
       partition's maximum at four lines a set
     - 0.939 lines per cycle
     - 0.971 lines per cycle (seed 28)
     - stash_rate_loaded
   * - Core reads of stashed lines that hit, each read within 2,000 packets
       of the line's arrival
     - 95%
     - 100.0% of 21,388 reads, every AR within 1,903 packets of its header's
       B (seed 28)
     - stash_rate_loaded

The throughput figure is the sustained rate over 1,932 cycles, from 64
cycles after the first beat until the first port has no read left. The whole
run of 6,400 lines, ramp and tail included, gives 2.97.

The stash rate counts B responses on ports 0 and 1. The target concerns
steady operation, in which stashed headers are dirty lines that get evicted.
stash_rate measures mostly the filling phase, so only stash_rate_steady
shows the rate against it. In seed 34 its window ran from cycle 36,992 to
56,992 of the test, after 36,526 stashes (2.23 times the line count). In the
window AWVALID waited for AWREADY in 51.2% of port-cycles, and a stash took
17.4 cycles from AW to B.

The stash target is set with the header partition at a 2 MiB maximum and
also asks that no stash write through for lack of resources and that 95% of
the core reads hit. stash_rate_loaded sets the maximum at four lines a set,
which is 2 MiB in the full build and keeps the share of each set in the
reduced one, because the write-throughs at the maximum depend on how many
header lines a set holds. It fails below 95% hits and on any write-through of
the header partition with no eligible way. The counters have no reason for a
lack of resources, because the specification allows none, so a stash that
fell back would show as a core read miss or as a write-through with no
eligible way. The first read of each header moves it to the cores'
partition, so in this test the header partition holds only unread headers
and stays under its maximum. The test therefore no longer runs at the header
maximum. The hand-over when the reader's partition is at its maximum or the
line's partition is protected is tested by stash_kept_at_max and
stash_kept_protected.

The victim partition target takes the full build and streams 524,288 write
misses, far past the time a CI test may take, so ``make victim-partition``
runs it outside CI from its own list, ``dv/top/tests_victim.list``. Seed 60
kept 1.0000 of the standalone hit share (1.0000 over 40,063 reads alone and
over 515,986 reads under 524,288 aggressor write misses) in 510,023 cycles,
about 56 minutes on a loaded machine.

More figures are printed by their tests. The first two are not targets of
the interface specification and were measured before these changes, and the
third is the write rate of the client ports.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Measured
     - Test
   * - Read misses per slice, offered at 0.5 lines per cycle with 45-cycle
       memory (the tracker is sized for this rate)
     - 0.483 to 0.485 lines per cycle against 0.500 offered, 22.3 to 22.4
       reads outstanding at memory, 517 of 12,000 reads still queued when
       the offer ends (seed 24)
     - pool_bandwidth
   * - Write misses into sets of dirty lines, one port, with four ports
       reading
     - 0.492 write lines and 0.983 read lines per cycle (seed 23)
     - dr2_write_aggressor
   * - Single-line full writes accepted per port alone (one every two cycles
       required), and by all eight ports together (1.8 lines per cycle
       required)
     - Alone, 0.500 lines per cycle on every port. All eight ports together,
       1.897 to 1.957 over three seeds
     - write_stream

Each slice takes at most one full-line write every two cycles, because the
three line slots of the pool output stage bind, so the four slices take at
most 2.0 lines per cycle and eight ports cannot all write at 0.5.
write_stream therefore judges each port alone at 0.5 and all eight together
against a floor of 1.8 lines per cycle. That floor was set below the three
measured seeds, not derived.

Synthesis
~~~~~~~~~

``make synth`` on the full build of the merged design gave the figures
below. Flops are counted outside the RAM macros, and the slack is the
synthesis estimate of the placed design.

.. list-table::
   :header-rows: 1
   :widths: 46 18 36

   * - Measure
     - Limit
     - Measured
   * - Flops per slice
     - 20,000
     - 19,386
   * - Flops of the front end, host port and configuration unit together
     - 20,000 (plan budget)
     - 19,929 (14,525, 1,446 and 3,958)
   * - Worst setup slack at 360 MHz
     - 0 ps
     - +58.0 ps, APB address into the configuration unit's read data

A tag array that sent every row write through a write buffer of three rows,
to take the check-bit encoder off the path from the pipe's row decision,
gave 20,071 flops per slice in the same run and was not kept.

The third layout attempt of the trial block (``make pnr``) used 6 um macro
halos on a 760 um die and routed with no DRC violation. To reach routing in
the time left, that run skipped the timing repairs after the clock tree and
after global routing, so it misses timing.

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Measure (``make pnr``)
     - Result
   * - Passages between macros, wires over their room, as the macro placer
       counts them
     - 48 (56 with the earlier 2 um halos on the 640 um die)
   * - Global routing
     - every net routed, 2,027 tracks over the derated capacity on 2,005
       gcell edges, none short of real tracks
   * - Detailed routing
     - 0 unrouted nets of 374,961, 0 DRC violations
   * - Die and cells
     - 760 x 760 um, 341,222 standard cells, 218 macros
   * - Setup slack, repairs skipped
     - -166.9 ps at WC, +863.6 ps at BC
   * - Hold slack, repairs skipped
     - -104.3 ps at WC and -452.3 ps at BC, on outputs; register to
       register +63.3 ps and +14.2 ps
   * - Clock tree latency
     - 785 to 1,064 ps in a run with the repairs, 712 to 884 ps in the
       routed run
   * - Equivalence, registers paired with the word-level reference
     - undecided, out of budget: synthesized netlist 9,929 compare points
       open after 1,065 s, routed netlist 23,012 after 1,069 s; the control
       rule no longer stops either
   * - Gate-level reset check of the synthesized and the routed netlist
     - both pass, started from X they leave reset with every control output
       known

The gate-level step runs ``syn/gate/ia_gate_reset_tb.sv`` on the trial
block's netlists: every valid, ready, occupancy count, error valid and the
init flag must be known in reset and in every cycle after it, and init_done
must rise within 2,000 cycles. A copy of the netlist with the reset of one
tag-clear counter bit cut was run as a deliberate test bug and failed, so
the check can fail.

The layout ran on a tag array that sent every row write through a write
buffer of two rows. That version was not kept (see Synthesis), so the layout
has not run on the tag array in the tree.

Front-end unit testbench
------------------------

The front end also has a testbench of its own (``dv/unit/fe_port``), with
eight AXI clients, four behavioural slices and a reference memory per client.
Besides random traffic and resets in mid-traffic, it runs directed phases
whose figures it prints and checks.

.. list-table::
   :header-rows: 1
   :widths: 44 24 32

   * - Phase
     - Check
     - Measured (seed 1)
   * - Read hit, slice answering in cycle 8
     - at most 10 cycles
     - 10 cycles
   * - One port writing full single-line bursts alone (ports 2 and 7)
     - at least 0.49 lines per cycle
     - 0.500 lines per cycle
   * - Port 0 reading one-line bursts of one ID, then of all 256 IDs, with
       R ready in 10% of cycles
     - every read slot taken, at least 64 bursts queued
     - 65 bursts queued in both
   * - WRAP writes of several lines back on their first line
     - each line written by one access
     - 358 such bursts
   * - Reorder buffer errors (single flips at random, six double flips)
     - corrected events logged but never more than raised, one
       uncorrectable event per double flip
     - 3,383 of 3,565 corrected events logged (the rest merged on their
       port), 6 uncorrectable

The 65 bursts are the most a port can hold, since every burst but the one
being split holds a reorder slot. The burst queue itself never fills.

Formal proofs
-------------

``make formal`` runs SymbiYosys on five small units and is part of CI. Each
proof is unbounded, four with the abc pdr engine and the pool allocator by
k-induction with the bitwuzla solver, and each harness is a module of its
own in ``dv/formal``.

.. list-table::
   :header-rows: 1
   :widths: 16 52 14 18

   * - Unit
     - Property
     - Kind
     - Harness
   * - ia_fifo
     - Order and integrity: a tracked value leaves once and in order
       (Depth 3)
     - proof, unbounded
     - ``ia_fifo_props.sv``
   * - ia_rr_arb
     - A held request is served within N grants taken (N = 4)
     - proof, unbounded
     - ``ia_rr_arb_props.sv``
   * - ia_host_credit
     - Credits are conserved (pending, held, in flight and spaces in use add
       up to Credits), and the link never uses a credit it was not given
     - proof, unbounded
     - ``ia_host_credit_props.sv``
   * - ia_cfg_maint
     - One operation at a time, ended only after every slice has reported
       and in the cycle the last one does, with its command held
     - proof, unbounded
     - ``ia_cfg_maint_props.sv``
   * - ia_pool_alloc
     - No entry is handed out twice
     - proof, unbounded
     - ``ia_pool_alloc_props.sv``

Each property is also written as concurrent SVA in the same harness, and the
``props`` line of the unit suite runs every harness in the simulator with
random stimulus.

The pool allocator's property had run in simulation only, because abc pdr
and k-induction did not finish on it within 20 minutes. Two changes to the
harness made it provable by k-induction of depth 1 at the design's
parameters (64 entries, of which 16 are host entries, and four free
ports). The invariants are now asserted in the cycle they describe
rather than at the clock edge, where Yosys checks them one cycle late, so
that each step of the induction assumes the invariants of its own state.
The distinctness of the offered candidates is stated pair by pair instead
of by comparing two population counts, which the solvers did not decide
within several minutes. The proof took 14 to 19 s in ``make formal``. Against a copy whose free
list keeps each picked entry, bounded checking found a counterexample in
which an entry is offered while it is free, after two cycles.

Protocol models
---------------

``make model`` checks the host protocol and the slice pipeline with two
Murphi models and rumur, outside CI. The models, their properties, what they
leave out and every run are described in ``dv/model/README.rst``. We last
ran them on the design with the directory engine and the maintenance walker,
after adding the maintenance operations and a partition held at its maximum
to ``host.m`` and the partition maximum to ``pipe.m``. One checker thread
was used per run on the shared eight-core machine.

.. list-table::
   :header-rows: 1
   :widths: 40 16 12 32

   * - Run
     - States
     - Time
     - Verdict
   * - ``host`` (before the additions)
     - 2,517,115
     - 154 s
     - No error
   * - ``pipe`` (before the additions)
     - 4,438,793
     - 322 s
     - No error
   * - ``host MAINT_OP=1 MAX_OUT=1`` (CLEAN)
     - 2,278,996
     - 217 s
     - No error
   * - ``host MAINT_OP=2 MAX_OUT=1`` (INVAL)
     - 2,743,415
     - 260 s
     - No error
   * - ``host MAINT_OP=3 MAX_OUT=1`` (CLEAN_INV)
     - 2,743,415
     - 217 s
     - No error
   * - ``host AT_MAX=true``
     - 5,034,944
     - 425 s
     - No error
   * - ``host`` (after the additions)
     - 2,517,115
     - 280 s
     - No error
   * - ``host AT_MAX=true MAX_OUT=1``
     - 603,248
     - 35 s
     - No error
   * - ``pipe AT_MAX=true``
     - 8,440,000 explored, 133,000 queued
     - 480 s
     - Stopped at the time limit, no error until then
   * - ``pipe AT_MAX=true MAX_OUT=1``
     - 331,702
     - 18 s
     - No error

Since these runs ``host.m`` keeps a host request at the head of HREQ with
its credit until its GO, as the host port does (``PORT_HOLD``), so a
request that waits for snoops or a fill holds back the requests behind it.
With one thread at a load average of 4 to 9 it finds no error in any run:
``host`` 1,533,921 states in 61 s, CLEAN 2,260,076 in 99 s, INVAL and
CLEAN_INV 2,721,974 in 126 s and 115 s, ``AT_MAX=true MAX_OUT=1`` 598,346
in 26 s, and ``AT_MAX=true`` 3,067,846 in 52 s with three threads. ``host
FIX_LINK=false`` still deadlocks, after 61 to 75 states.

The first maintenance run found that a host RdOwn ordered after the start of
a CLEAN can be granted after the walker has passed its line, so the
requester owns the line when DONE is set, which the specification then
forbade. The specification now allows it (Maintenance operations), and the
model checks the rule as amended. The top-level test for this case has not
been written yet, because the case files have no statement that starts a
maintenance operation.

Mutant proofs
-------------

``make mutant-proofs`` proves the mutants of ``dv/mutants/proved.tsv``
equivalent to the design, outside CI. The scripts, the argument of each
proof and the way the copies are cut are described in
``dv/mutants/eqy/README.rst``. Before the run we checked that the line of
every proved row still holds its drawn text. M019, M020 and M030 had moved
within ``ia_data_array.sv`` and their line numbers in ``mutants.tsv`` were
updated. M017, M025 and M027 were still on their lines.

The proofs ran two at a time on the loaded machine, each with a limit of
35 minutes.

.. list-table::
   :header-rows: 1
   :widths: 12 40 14 34

   * - Row
     - Fault
     - Wall time
     - Result
   * - M017, M025
     - SECDED encoder loop one row long
     - 82 s, 87 s
     - proved (eqy)
   * - M019
     - reset value of ``w_full_q`` in the data array
     - 1276 s
     - proved (abc pdr)
   * - M020
     - merge loop of the data array one byte long
     - 221 s
     - proved (equiv_simple, equiv_induct)
   * - M027
     - reset value of ``rs_last_q`` in the memory interface
     - 2100 s
     - not proved, stopped at the limit
   * - M030
     - reset value of ``b_wait_q`` in the data array
     - 1294 s
     - proved (abc pdr)

Five rows are proved. M027 left ``proved.tsv`` and is a known survivor in
``known_survivors.tsv``, because no test can tell it from the design and its
proof no longer finishes. Before the proofs could run, the scripts had to
follow three changes of the design: a new parameter of ``ia_ram``, the error
gatherer inside the data array and the memory interface, and a reader-order
process in the memory interface that Yosys reads as a combinational loop.
Each is described in ``dv/mutants/eqy/README.rst``.

Cover points
------------

The harness counts the events below and ``run.sh`` sums them over the run.
They are reported and do not gate yet. The names are in
``dv/top/cover_points.list``.

- Burst type, size and length class of reads and writes, unaligned starts,
  bursts over several lines and across a 4 KB boundary, aliased address bits.
- Exclusive accesses, direct partitions, stashes on ports 0 and 1 and the
  stash bit on other ports, write beats with no strobe, W before AW.
- R and B stalled by the client, SLVERR beats.
- Memory reads completed out of order, memory W before AW, each kind of
  injected memory error, WUSER poison written.
- Reset, interrupt raised, host link ready.
- Same-ID reads of one line compared with the read before them, single and
  double-bit errors in the line buffer pools and the reorder buffers.
- A quota lowered with fills in flight, a client miss in a set of protected
  lines, a host request that overrides a protection, stash write-throughs for
  each reason, and stashes held back while trackers and pools are full. Each
  is counted only where its test showed the condition.
- Host traffic: GO_S and GO_E, an upgrade from S, BISnpInv and BISnpData
  answered, with dirty data, DirtyEvict, CleanEvict, silent drops of S and
  E, WbCmp, a back-invalidate held behind the agent's writeback and one
  crossing it at the pins, a back-invalidate while the agent's request is
  outstanding, data beats sent half 1 first, a request sent in the first
  cycle that the block's first HREQ credit allows, sixteen data-carrying
  messages to one slice with their second beats held back, the link level rising before, with or after
  the block's, a reset in mid-traffic, RspS sent to BISnpInv.
- Each model case file, and each kind of unexpected host message.

Memory W before AW is hit in rand_mix and wb_then_read, where the memory
model holds AWREADY low at random while WREADY is high, and the block then
hands over write data before the address of the same write.

A ``make test`` run before these changes hit 100 of its 101 points. The one
missed,
``client.read_reordered_across_ids``, can no longer be hit, because each
port now serves its read bursts in AR order, which the specification allows.
It has been taken off the list.

Writes completed out of issue order across IDs are no longer a cover point.
The block answers the writes of a port in AW order, which the specification
allows without requiring it. In rand_mix an older write of one ID waits for a
300-cycle fill while a younger write of another ID on the same port hits
another line, and the younger B has always come second (none of 8 pairs, in
both builds). The logs still count the event as
``client.write_reordered_across_ids``.

Line and branch coverage
------------------------

``make coverage`` builds the top-level testbench of the reduced build with
Verilator's line and user coverage, runs the reduced-build tests of
``dv/top/tests.list`` less those of ``dv/coverage_skip.tsv``, merges the
results and reports them per unit folder of ``rtl/``. A point is counted once
per source position, so the parameter variants of a module and the two
builds share it. ``make ci`` runs it after ``make test``. It fails when, after
the exclusions below, fewer than 90% of the line points or fewer than 90% of
the branch points of ``rtl/`` are hit, when a cover point of
``dv/top/cover_points.list`` is not hit, and when a tool or a file is missing,
a line of the coverage data does not parse, a test that is not a known issue
fails, or a test writes no coverage file. SV cover properties are reported
but not judged. The build and the run each print their wall and processor
time. ``make coverage-full`` adds the full-build tests and runs outside CI.

The script leaves the annotated sources, the points not hit
(``uncovered.txt``) and the excluded points (``excluded.txt``) in
``build/coverage``. ``COVERAGE_STAGE=report`` reads the data of the last run
again, for example after a change to the exclusions.

Test set
~~~~~~~~

We keep the coverage run short enough for CI on two cores by leaving out the
tests that add nothing to it. ``dv/coverage_select.py`` reads a run of the
whole list (``COVERAGE_SKIP=none make coverage``) and keeps tests greedily by
new points per simulated cycle, until the kept tests hit every line, branch
and cover property point of ``rtl/`` and every plan cover point that the
whole list hits. The tests it does not keep go into ``dv/coverage_skip.tsv``
with their cycle counts. They still run in ``make test``. A new test in
``dv/top/tests.list`` runs under coverage until the list is chosen again.

In the run that chose the list, 43 of the 95 reduced-build tests were kept,
with 31% of the simulated cycles and 37% of the test time under coverage. The
long performance and random tests (``stash_rate_steady``,
``wb_then_read``, ``quota_guard``, ``scrub_saturated``,
``occupancy_backdoor`` and the counter tests, among others) add no point of
their own. The four ``host_case_*`` tests are kept, at about 14 minutes of
the run's test time, because each is the only one to hit its plan cover
point. The set was chosen on the RTL of that run, so a later change to the
RTL can move points between tests, and the list should be chosen again when
the figures drop.

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.tsv`` names source lines whose points cannot be hit
by design, each with its reason. A row gives the file, the lines (a number, a
range, a regular expression, or a block from one expression to the next) and
the reason, and every point on those lines leaves the figures. The script
prints the number of excluded points, and a row that names no point fails
the run, so that a stale row is noticed when the RTL moves. The ten rows
remove 66 line and 44 branch points:

- Functions that run at elaboration only: the macro tiling functions of the
  RAM wrapper, the SECDED check matrix, and the width function of the error
  log's event counts.
- The case arms of two error log functions that are called with the index of
  an unrolled loop over the four slice sources every cycle. Verilator records
  no run-time count for those arms.
- The RAM wrapper's error injection backdoor, which is testbench code outside
  synthesis.
- Inputs tied off in every instance: the FIFO clear and the reset
  synchronizer's scan test mode.
- Default arms of three case statements whose listed arms already cover
  every value their selector can take.

Figures
~~~~~~~

The figures below are those of the CI test set: the 43 kept tests and the
two tests written for coverage. They were taken from the run of all 95
reduced-build tests that chose the skip list (made before the skip list and
the new tests existed) and from a coverage build of the two new tests, and
merged and reported with the exclusions by ``make coverage`` with
``COVERAGE_STAGE=report``. A later run of the 45 tests of the CI set by
``dv/coverage.sh``, on a build already made, gave the same figures, with
all 45 passing in 13 minutes with two jobs and 25 minutes of processor time.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line points
     - Branch points
     - SV cover properties
   * - rtl/fe
     - 70 of 70
     - 168 of 170
     - 16 of 18
   * - rtl/slice
     - 463 of 467
     - 847 of 856
     - 19 of 21
   * - rtl/cfg
     - 118 of 118
     - 142 of 142
     - 12 of 20
   * - rtl/common
     - 40 of 40
     - 56 of 56
     - 2 of 2
   * - rtl/top
     - 54 of 54
     - 49 of 50
     - none
   * - rtl/macros
     - 8 of 8
     - 32 of 32
     - none
   * - All of rtl/
     - 753 of 757 (99.5%)
     - 1,294 of 1,306 (99.1%)
     - 49 of 61

The 95 tests alone hit 752 of 757 line points and 1,284 of 1,306 branch
points after the exclusions, and 756 of 823 line points (91.9%) and 1,288
of 1,350 branch points (95.4%) without them. Every one of the 120 plan cover
points is hit, the new ``error.count_saturated`` included. The full-build tests were not run under coverage this time, so
``make coverage-full`` has no figures yet. Its four tests repeat tests of the
reduced build at the larger size.

Tests written for coverage
~~~~~~~~~~~~~~~~~~~~~~~~~~

The points left over by the first run on the merged design included the
register decode and the error count saturation. Two tests were written for
them from the interface specification, in ``dv/env/tests/cov_*.cpp``. Both
pass, and together they close every line and branch point of ``rtl/cfg``:

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Test
     - Seed
     - What it checks
   * - cov_registers
     - 90
     - Reset value of every register, PSLVERR and zero data on unmapped
       addresses and reserved windows, PSLVERR on writes to read-only
       registers with their values kept, each byte strobe of every
       read-write register, W1C, WC and W1P registers with nothing to clear,
       and OCC after traffic
   * - cov_err_count_saturate
     - 91
     - Four rounds of a single-bit flip in every tag entry, corrected by the
       patrol scrubber: ERR_COUNT of TAG_CORR counts each event exactly until
       it stops at 0xFFFF, every entry is rewritten clean, a write with byte
       strobes 2 and 3 keeps the count and one with byte 1 clears it, and no
       interrupt is raised

The points still missed after the two tests are reachable, and they are
test gaps:

- In the host directory engine: a host request or response for a line that
  was lost to a tag error while it was snooped, a clean orphan or illegal
  writeback, a clean writeback absorbed by an evicted line, an unexpected
  response that carries data, a client read that finds its line locked, and
  an eviction of a locked line or of one with no sharers.
- A miss whose victim is held by host agents while no host resources are
  free (slice decision stage), and an HRSP message dropped by the host port.
- Three branches of early returns in functions of the crossbar and the data
  array. An earlier note attributes these to Verilator, which did not count
  the taken branch of such a return in a small trial. That was not checked
  again here.
- Twelve SV cover properties: counter reads that wait, a counter read beside
  a write, a half-full accumulator and a clear during a flush (counter
  unit), a status or capture clear that meets an event (error log), done
  meeting a clear (maintenance sequencer), parity starvation and a queue at
  its slot limit (read path), and a read and a write waiting for each other
  (data array).

Time in CI
~~~~~~~~~~

On a clean clone of the merged tree on an eight-core machine, ``bash
.ci/run`` took 29.5 minutes up to the end of the coverage target (lint,
elab, formal, mutants and coverage, 83.5 minutes of processor time). The
coverage build alone took 15.5 minutes and 27 minutes of processor time,
most of it in one compile unit, and the coverage run 4.6 minutes and 30
minutes of processor time. ``make test`` took 11.7 minutes and 80 minutes
of processor time. The 164 processor-minutes of the whole of ``make ci``
mean at least about 82 minutes on two cores, against the limit of 120. This
is an estimate, because ``make ci`` was not timed on two cores. The
coverage build peaked at 7.4 GB of memory.

Known failures
--------------

Tests that fail against the merged design are listed in
``dv/top/known_issues.list``, so they do not fail the run. None is listed
now. host_victims_tight with seeds 93 and 101 was the last, and its cause
is given under Host coherence tests.

Not yet tested
--------------

- An evicted host-held line that waits for its back-invalidates is accepted
  by the inclusion check on the strength of the back-invalidates at the
  pins. Its data in the block is not looked at, because the victim records
  are out of the backdoor's reach. The host_victims tests check the data of
  such victims once it reaches memory or is read back, at quiet points
  only. In host_rand_mix, host_rand_bp, host_rand_hot, host_rand_evict and
  host_rand_full no back-invalidate was seen whose line was already gone
  from the tag arrays when it reached the pins. Why these tests show no
  such victim has not been probed.
- The host model answers a back-invalidate from its own state only, so a
  block that sent BISnpData where BISnpInv was due would be caught only
  through a later stale copy. Poison from agents is sent in host_poison and
  host_victims_poison, with no client access to a host line in flight,
  because the golden memory poisons the half when the agent's write closes
  and a client read already on its way could still rightly return the
  older data. Client reads of poisoned host lines are checked only in the
  read-back at the end of host_victims_poison.
- The host checks were shown to fail only with the deliberate test bugs of
  the harness (see Host coherence tests), not with faults planted in the
  design. The per-cycle inclusion check was seen to fail first only with
  phantom_copy in host_victims. A lost sharer bit (keep_copy) was always
  caught first by the single-writer check or a residency check, so the
  inclusion check's verdict for a resident line without the agent's sharer
  bit has not been seen to fire.
- The maintenance tests check lines touched during an operation only
  through memory and later reads, not through their tag state, because the
  block may handle such a line or leave it.
- The counter tests check sums and bounds under overlapping traffic. The
  split between hits and misses is exact only in part_counters.
- Of the maintenance tests only maint_clean_inv_range and
  maint_drain_multi run on the full build. The idle bound was not measured
  on the full build.
- The stash hand-over tests keep one header in each set, so a first read
  that ages the other lines of a full set is not checked for the values it
  leaves.
- The occupancy invariant is compared with the recount at quiet points
  only, because the specification gives the counters no fixed delay
  against the tag arrays. Under traffic OCC is held to the maximum and
  minimum bounds, not to the recount.
- Errors that meet traffic to the same set are not injected. Buffer errors
  are injected into rows at rest only: a victim in the pool as soon as it
  appears there and read data waiting in a reorder buffer. The write-data
  entries of clients and the fill entries of the pool are not injected. The
  rewritten tag check bits are shown valid by a further scrub pass that logs
  nothing, not by an independent decoder, because the code's matrix is not
  specified.
- Whether a demand access with a tag error is delayed rather than failed is
  seen only through the golden memory, not timed.
- The checker compares bytes one by one, so it would not notice a read that
  returns part of one write and part of an older one where both are allowed
  byte by byte. The same-ID order check works on candidate writes per byte,
  so a value that an older and a newer write share hides an order fault in
  that byte.
- The quota tests judge bounds, not each victim, because the partition model
  does not keep re-reference values and way numbers. part_counters is exact
  only because no set overflows and no two accesses to a line overlap, so
  hits on lines whose fill is in flight and misses that evict are not
  counted against the model.
