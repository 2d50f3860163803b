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
       block has been idle for 400 cycles. Under traffic only partitions
       that are protected and take no traffic are recounted (see Checks
       under traffic and stashed lines in full sets)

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
(build, test and seed on each line). A row of ``dv/top/known_issues.list``
names a build, a test or one seed of it (``test:seed``), and the error it
waives, either as the whole message of an ERROR line in quotes or as an
extended regular expression between slashes searched in that message,
followed by its reason. A failing run is reported as a known issue only when
the harness ended it by itself with exit code 1 after its closing TEST line,
the error count of that line equals the ERROR lines printed (the harness
prints the first 20), no message of the simulator is in the log, and every
ERROR line is waived by a row for that run. RTL assertions, the watchdogs,
the drain limit and ``+stop_cycle`` are never waived. Every other failing
run counts as failed, and each row's share of the errors and the errors not
waived are printed under its TEST line. A test marked known in the unit
suite (``dv/suite.txt``) waives only the errors named by its ``waive``
lines, by the same rules.

We checked the rule on write_stream seed 40 of the reduced build, which
fails on the slice bound and the eight-port rate and is reported as a known
issue with both rows. ``dv/top/waiver_bugs.sh`` (outside CI) applies two
deliberate test bugs to a copy of the RTL and runs the same test. With port
3 taking an AW only while its burst stepper was empty, port 3 reached 0.250
lines per cycle against 0.500 and the run counted as failed ("0 passed, 1
failed"). With port 5 dropping the B of every burst at its B queue entry 3,
the run stopped on the client watchdog at cycle 22,195 and counted as
failed. Both were run with the slice-bound row alone, before the eight-port
row was added, directly with ``dv/top/run.sh`` and the bug script.

The script takes its settings from the environment:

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
   * - ``RESUME``
     - 1 keeps the logs of an earlier run in the output folder and runs only
       the tests that have no result there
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
   * - trial_smoke
     - reduced
     - 1
     - Traffic on lines of slice 0 alone, so that the layout's trial block
       answers all of it. A read miss on each port and hits from other
       ports, which must not reach memory, narrow, FIXED, WRAP and sparse
       accesses, full-line writes, six full-line stashes from ports 0 and 1
       that must neither read nor write memory and are read back as hits, a
       partial stash, RdShared of a dirty and of a missing line, RdOwn with
       its GOAck, a DirtyEvict read back by a client, a client write that
       back-invalidates a sharer, 20 lines written into one set, ID and
       AGENT_PART over APB, and ERR_STATUS zero at the end. The gatesim step
       of ``make pnr`` runs it on the trial block's synthesized netlist too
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
   * - perf_window
     - reduced
     - 102
     - The reads of throughput over a fixed window of 20,000 cycles. Every
       port is kept at 64 reads queued or outstanding from the first AR to
       the end of the window, which starts 1,000 cycles after the first AR.
       Fails below 3.0 lines per cycle over the window, on any memory read
       after the warm-up, on a read that does not complete, or when a port
       falls to 32 reads pending inside the window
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
   * - wrap_read_once
     - reduced
     - 111
     - A 256-byte WRAP read that starts in the upper half of its container's
       second line, so its last beat returns to that line, while another port
       writes that line whole. The write starts from six cycles before to 30
       cycles after the read, twice at each offset. The first and last beats
       must come from one version of the line, and the sweep must place the
       write both before and after the read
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
   * - reg_reserved
     - reduced
     - 127
     - Reset values and reserved and write-only bits of every register
       (arrays at their first, a middle and their last entry), all ones and
       zeros written to each, PSLVERR on read-only registers, the byte
       strobes of ERR_IRQ_EN, and reserved bits written to the interrupt
       enables, the W1C, WC and W1P registers, table entries, quotas and
       MAINT_CTRL, each checked against ``irq_o``, counts, poison,
       partitions, allocation or a one-line CLEAN_INV beside a positive
       control in the same run. The register table is the test's own,
       written from the specification, not taken from the C header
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
       or at B is below 1.9 lines per cycle, or when their run lasts longer
       than the slice bound given under Measured targets. Prints a MEASURED
       line per port and run, one for the sums and one for the slice bound
   * - read_order
     - reduced
     - 48
     - Ports 4 to 7 read four lines, one ID per port, while ports 0 to 3
       rewrite them whole or in 4-byte pieces, with memory jitter. Every byte
       is judged by the same-ID order check, and the test fails when no byte
       was compared
   * - fe_err_all_ports
     - reduced
     - 110
     - Six rounds. Every port reads four lines with RREADY low, and each
       beat still in a reorder buffer RAM gets a single-bit error, except one
       early beat of port 7, which gets a double-bit error. RREADY rises on
       all ports in one cycle, and ERR_COUNT of the two kinds is read in turn
       while the beats stream, from another phase in each round. Fails when
       a read whose setup phase is six or more cycles after a damaged beat's
       first cycle on R does not count it, when a count runs ahead of the
       beats shown, or when the final counts differ from the damaged beats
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
     - host_unexpected, host_early_answer

Every error event is counted exactly, and error_buffers, tag_multi_uncorr
and part_counters pass. error_buffers takes the kinds of buffer errors from
the register header, which has kinds 10 and 11, so pool and reorder buffer
errors must be logged as ErrBufCorr and ErrBufUncorr, the reorder buffers
through the front end, as the interface specification says in Data errors
and poison. The reorder buffer case reads the log eight cycles after the
last R beat, two cycles later than the bound of six that the specification
gives for a front end event. It read the log at once before, and a probe
showed that the read then came in the cycle the front end presented the
events, two cycles before they were logged. fe_err_all_ports holds that
bound with all eight ports showing damaged beats together.

The data array unit test flips one or two bits of a write entry's RAM
between the accept and the load, and expects one ErrBufCorr or ErrBufUncorr
naming the line when the entry is written. Its burst case reads two damaged
lines on both lanes in neighbouring cycles and expects all four events
counted, whether they come as single events or in a batch. The configuration
unit test draws for each source only the kinds that the specification gives
it, with a batch of random size up to the source's limit in one report of
four, and its model counts every event of a batch.

The error gatherer has a unit testbench of its own (``err_gather`` in
``dv/suite.txt``). It builds the gatherer in the shapes of the front end,
the memory interface, the data array, the host directory and the tag path,
each input drawing only its source's kinds, and keeps a queue of events per
kind. Dense phases put an event on every input in every cycle, with one
input on one kind and the rest on another for 40 of every 64 cycles, so a
backlog of one kind never empties while another kind waits. Every report
must name the set, way and line of its kind's oldest waiting event and take
no more events than wait, every event must be reported within one cycle
more than the gatherer has kinds, and nothing may be left at the end. On the
design before the gatherers reported in turn, the tag path shape named an
event already reported and every shape let an event wait past that bound.

Host coherence tests
~~~~~~~~~~~~~~~~~~~~

The host tests are in their own file of the test folder and run with all
eight agents and the host invariant checks above. At each quiet point
(clients and agents idle, every credit back) they also walk the tag arrays:
no entry may record as owner an agent that holds the line in S, and the
occupancy counters must equal a recount. ErrHostProto and ErrOrphanWb must
read zero unless the test provokes them.

The nine case files of the protocol models are run by a small interpreter
of their statements, which refuses a line it cannot read, an undeclared
line name and an unknown check. The arbiter cycle that a statement names
is not visible at the pins, so each sweep is widened by four cycles at
both ends. Every statement counts from one base cycle, which is moved
later when a shift places a statement before the first one, so a negative
shift really reverses the order of the two statements. The only-way setup
leaves the named line the only usable way of its set by disabling the
other fifteen ways with double-bit tag errors, one way at a time, and then
clears the error-set table and the error log. Two more files in the same
form, ``hit_claim_eight`` and ``hit_claim_turns``, were written for the
claim of a host request whose line is resident. Their ``write-full``
access is a full-line write without the stash bit.

A ``maint`` statement writes MAINT_FIRST and MAINT_LAST and then MAINT_CTRL
with OP and START, as five back-to-back APB writes that begin 11 cycles
before the named cycle, so that the operation starts in it. The start is
taken as the cycle after the access phase of the starting write, and
MAINT_STATUS is then read one read after the other while the case runs.
A REFUSED start fails the test. A ``stream`` statement is not shifted by the
sweep. Each access is pushed to its port at its cycle, and the port issues
it as its queue and its limit of eight outstanding reads and eight writes
allow. A stream access uses IDs 16 to 23 in turn. A read-new access reads a
line of slice 0 that the run has not used, in a set that holds none of the
case's lines, so that the case's lines are never evicted by the stream. The
tracker case writes ``read-new`` in place of both the access and the line,
and the interpreter reads it in that form.

The checks added for the wait counterexamples work as follows.

- ``done-within`` fails once a status read sampled later than the bound
  after the start still finds DONE clear.
- ``claim-bound`` reads a probe in the testbench that watches the line of
  the case's first host statement in its slice: when each request reaches
  the slice, its first pass at the decision stage, every release of a
  tracker entry or host hold of the line, every client pass that starts a
  tracker entry or a snoop on the line or evicts it, the pass that sends
  the request's back-invalidates, the answers taken and the granting pass.
  For every grant it takes T as the time from the first pass to the last
  release before the grant, and R as the time from the snooping pass to
  the last answer, and fails when a client transaction started after the
  first pass or when the granting pass comes later than T + 52 cycles
  after the request reached its slice (T + R + 86 when it snooped), the
  bound of Slice actions. It also fails when no grant was seen. Each run
  prints the longest wait over its shifts as a ``MEASURED`` line. With
  ``+claim_trace=1`` on the command line the probe watches the line of any
  case and prints each of these events with its cycle.
- ``granted-within`` counts a host request as sent in the cycle after the
  test hands it to its agent, and as granted once the agent holds its GO
  and both data beats. The time measured is therefore a few cycles longer
  than from the request at the pins to its GO. It fails once a request has
  waited longer than the bound, and at the end for a request never granted.
- ``maint-result`` is judged when the status read that finds DONE returns,
  two cycles after the register was sampled. A line of the case in the
  scope is judged unless a client write of the case to it got its B at or
  after the setup phase of the starting write. For CLEAN and CLEAN_INV
  every byte in memory must be a value that a read at the start could
  return. After CLEAN no agent may hold the line in E or M unless it sent
  a RdOwn of the line from the start on, and after INVAL and CLEAN_INV no
  agent may hold it unless it sent a request from the start on. The check
  does not look at the tags, so it does not show that the line has left
  the cache. For an agent that holds a line in M at the start, the data
  before and after its store both pass.

The run of each shift has its own cycle watchdog of 400,000 cycles plus
eight cycles per streamed access.

The write streams of ``model_walker_lock``, ``model_host_claim`` and
``model_host_hit_wait`` run 100 accesses a port. Writes to one line are
taken one at a time, about 15 cycles apart, so the streams keep the line
busy for about 4,500 cycles of each shift, past the bounds of the files.
With 600 accesses a port, as the model wrote them, each test took about
500,000 cycles over its sweep, and host_case_hit_wait, once it passed,
went past the 1,800-s limit of the top-level script. The two claim cases
``hit_claim_eight`` and ``hit_claim_turns`` stream 25 writes a port from
all eight ports, 200 writes that keep the line busy for about 3,000 cycles
of each shift, past their last request (at cycle 400) plus its bound of
1,000 cycles. With 100 writes a port each took about 235,000 cycles and
700 s in the simulator.

The bounds in the case files were checked against the specification for
the reduced build. For ``model_walker_lock`` Maintenance operations gives
(4 + 3) x 256 + 64 = 1,856 cycles for the walk, one revisit of 15 cycles,
the client write in flight on the line and the drain of one write-back,
under the 2,500 of the file. For ``model_host_claim`` Replacement bounds the
wait of the claiming miss by the write in flight on the claimed way, a nap
of 15 cycles and one pass, and the fill and grant follow, well under 1,000.
``model_host_hit_wait`` keeps the 1,000 cycles that the wait check of
``host.m`` gave it, from before Slice actions bounded this wait. That bound
is checked by the two claim tests below.

On the reduced build under Verilator, with the seeds of the table,
host_case_hit_wait passed with every request granted within 30 cycles of
being sent. host_hit_claim_eight saw 57 grants over its 19 shifts, the
longest granting pass 25 cycles after the request reached its slice
against a bound of 52 cycles (T was 0), and no grant closer than 27
cycles to its bound. host_hit_claim_turns saw 76 grants, 38 of them after
a snoop, the longest 36 cycles after the request reached its slice against
59 (T was 7), and no grant closer than 22 cycles to its bound. From
sending to GO the longest waits were 33 and 72 cycles, the second for a
request queued behind the other agent's. These runs were not repeated on
the simulator of record.

host_claim_turn checks the turn of the clients (Slice actions in the
specification). Three agents ask for one line in turn, each 0 to 7 cycles
after the previous grant, alternating RdOwn and RdShared, for 60 grants,
while each of the eight ports keeps one full-line write of the line
outstanding. The test fails when a grant comes with no client access of the
line started since the previous grant, when a write completes after more
than k + 3 grants of the line from its push (k is 7, the writes of the other
ports, and the third grant is one that can come between the write's lock
release and its response), when the first client start after a grant comes
later than 62 cycles after the agent has its GO (G + S + W + 60 less the 4
cycles of the GO, with S at most 4 cycles on this link and W zero, because
the agents never store and so answer without data), and when a grant
misses the host request's bound. That bound is taken from the claim probe of
the testbench, which now records whether a pass of the request met a turn
and counts client starts only from the request's first pass without one. A
request that met a turn gets the 97 extra cycles of T + 149. The probe of
the same shared check in ``host_hit_claim_eight``, ``host_hit_claim_turns``
and ``host_case_hit_wait`` changed with it. Once the writes have drained,
the agents ask four more times with no client traffic. The last writes
waited since the line's last turn began, so the first of these grants
begins a turn that no client takes, and the next request waits for the
turn's count of 63 cycles (cover property ``CoverTurnCount``).

On the design before the turn (a copy of the tree with its own RTL, which
the probe reaches through a turn signal tied low) the run saw 60 grants and
no client write complete in 1,731 cycles. With ``+keep_going`` every grant
after the first came without a client start, and every write completed
only after the host requests had stopped, 1,754 to 1,852 cycles and 60
grants after its push. With the turn, seed 241 under the simulator passes
in 2,755 cycles: 59 writes beside the 60 grants in 2,574 cycles, every
grant after the first preceded by a client start, the slowest write 366
cycles over 8 grants, the first start after a grant at most 22 cycles after
the agent had its GO, and the longest granting pass 42 cycles after the
request reached its slice, with at least 30 cycles to its bound. Seeds 1 to
12 gave the same counts, the slowest write 354 to 367 cycles over 8 grants
and the first start at most 22 to 24 cycles after the GO. These figures are
from the test before its quiet phase was added. With the quiet phase, seed
241 passes in 2,940 cycles with the same figures for the writes, and the
request that waits for the count is granted 85 cycles after it reaches its
slice, within its bound of T + 149.

The host tests that exercise claims and hit waits were run on the
simulator with the turn and on the same copy of the tree before it. All 21
passed in both, and their simulated cycles and ``MEASURED`` lines were the
same but for the following.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Test and seed
     - Before the turn
     - With the turn
   * - host_hit_claim_turns 126
     - 62,862 cycles. Longest granting pass 37 cycles after the request
       reached its slice (T 22, R 7, bound 115), least slack 30, longest
       wait from sending to GO 65 cycles
     - 62,712 cycles. Longest granting pass 49 cycles (T 33, R 0, bound
       182, 31 of the 76 grants met a turn), least slack 30, longest wait
       from sending to GO 76 cycles
   * - host_victims_tight 8, 37, 93, 101
     - 20,987, 20,875, 21,237 and 21,532 cycles. Longest wait of a host
       request 1,647, 1,771, 1,647 and 1,571 cycles
     - 21,115, 21,856, 20,915 and 22,022 cycles. Longest wait of a host
       request 1,711, 1,811, 1,647 and 1,600 cycles

The other runs were host_case_host_claim, host_case_hit_wait,
host_hit_claim_eight, host_fixed_read_own, host_at_max_bound,
host_at_max_wait_bound, host_at_max_excess, host_at_max_claim_busy,
maint_agents_bound, progress_full_tracker and the six host_hit_wait tests.
host_hit_claim_eight and host_case_hit_wait met no turn, because their
requests come 200 cycles or more apart.

In ``model_tracker_owed`` the grant bound rests on the oldest waiting request
getting the next freed tracker entry (Ordering and outcomes), and the DONE
bound of 2,500 cycles comes from the owed entry of ``trk.m``. Maintenance
operations bounds that DONE by the walk of 1,856 cycles, one revisit of 15
cycles for the write-back, the owed wait of the longest transaction in
flight plus 54 cycles, and the drain of one more such transaction. The
2,500 cycles of the file therefore hold while the longest read miss in
flight stays within 287 cycles. We did not measure it in the case. Taken as
in progress_full_tracker, a quiet miss plus three cycles for each of the 32
tracker entries, it is about 160 cycles with the memory model's latency of
45 cycles (a quiet miss took 19 cycles over the memory latency in
progress_full_tracker).

The read stream of ``model_tracker_owed`` is cut from the model's 4,000
reads a port to 250, which keep slice 0 saturated for about 4,000 cycles
of each shift, past both bounds of the file, at a sixteenth of the run
time (1.26 million cycles over the sweep with 4,000). With the walker's
share of one slot in four, host_case_tracker_owed passed under the
simulator in 87,201 cycles, every shift reporting DONE 1,085 to 1,090
cycles after the start (2,500 allowed) and the grant 72 to 96 cycles
after the request (1,000 allowed). With 4,000 reads a port the shifts
that ran gave the same DONE figures.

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
   * - host_case_walker_lock
     - 120
     - Model case: a range CLEAN of a dirty line that three ports write
       every 6 cycles each, DONE within 2,500 cycles
   * - host_case_host_claim
     - 121
     - Model case: a RdShared miss whose only way takes client writes from
       two ports and full-line writes from a third, granted within 1,000
       cycles. The stash statement names port 3, where a stash is an
       ordinary write
   * - host_case_hit_wait
     - 122
     - Model case: a RdShared that hits a line three ports write every 6
       cycles each, granted within 1,000 cycles
   * - host_hit_claim_eight
     - 125
     - RdShared, RdOwn and RdShared of three agents, 200 cycles apart, to a
       line that all eight ports write every 6 cycles each (ports 0 to 3
       partial writes, 4 to 7 full-line writes), with claim-bound
   * - host_hit_claim_turns
     - 126
     - Two agents take a line in turn (RdOwn right behind RdOwn, then
       RdShared and RdOwn 300 cycles later) while eight ports write it
       every 6 cycles each, half partial and half full, with claim-bound
       and single-writer
   * - host_claim_turn
     - 241
     - Three agents ask for a line in turn, each 0 to 7 cycles after the
       previous grant, while eight ports keep a full-line write of it
       outstanding, then four grants with no client traffic. A client start
       between grants, each write within 10 grants, the first start within
       62 cycles of the GO and every grant within its bound
   * - host_case_tracker_owed
     - 123
     - Model case: read misses from all eight ports to new lines of slice 0,
       a RdShared miss and a range CLEAN of a dirty line behind them, granted
       within 1,000 cycles and DONE within 2,500
   * - host_case_clean_rdown
     - 124
     - Model case: a RdOwn of a dirty line 4 cycles before to 70 cycles
       after the start of a range CLEAN over it, with maint-result
   * - host_bi_cross_wb
     - 49
     - A client write back-invalidates an agent in M whose DirtyEvict is sent
       6 cycles before to 6 cycles after it
   * - host_stash_modified
     - 50
     - Stashes from ports 0 and 1 to lines an agent holds modified
   * - host_fixed_read_own
     - 207
     - Four same-ID FIXED read bursts of 16 beats on port 3 to a line that
       is not resident, with a RdOwn of the line started 0 to 120 cycles
       after them. The agent stores the whole line at its grant and gives
       it back with DirtyEvict. No beat may return the data from before the
       store after a beat that returned the store, and the sweep must place
       the store between the first and the last beat at least once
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
   * - host_early_answer
     - 241
     - The link holds the only DBI credit in a BISnpInv to agent 0, so the
       BISnpInv of a client write to a line that agent 1 shares is decided
       but not sent. Agent 1 answers it early with RspI, which must be
       logged as one ErrHostProto and leave the write waiting. Once the
       link delivers, both agents answer as the rules say and the write
       completes. On the design before the engine refused such answers, the
       hold sender's assertion DbiOfLiveEntry stopped it at cycle 438 with
       no ErrHostProto logged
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
watchdog in its first round. The block did not hang. The agents queued
requests far faster than the link and the block could grant them, and with
one DDAT credit every GO waits for two round trips of that credit. The
block also used a returned credit two cycles after its pulse, a cycle later
than the specification lets it. The host port now sends a message that
waits for a credit in the cycle after the pulse, which cuts the round trip
of one credit from about six cycles to five. Its unit testbench checks in
every cycle that no message waits while the block holds a credit of its
channel, and host_stall_one_credit checks it at the pins. With that change
the longest waits of the two seeds were still 18,742 and 19,074 cycles,
because the watchdog measured the link's own queue more than the block.

We now set the agents' rate from the grant rate. Each of the eight agents
acts in 8% of the cycles, and nearly every action picks a line the agent
does not hold, so the agents queue about 0.6 requests a cycle (0.50 with
seed 93 at the old settings, 1,857 requests in 3,699 cycles). With one DDAT
credit the block granted 0.092 a cycle over the old six crowded sets per
slice (1,857 grants in 20,108 cycles), and about 0.05 a cycle over the one
crowded set per slice that the test now uses, where most requests snoop.
The agents of host_victims_tight therefore act only in the first 150 cycles
of every 3,000 of a round:

- A window queues 8 x 0.08 x 150 = 96 requests. Half of the GO_S grants,
  which answer about 60% of the requests, are followed by a RdShared of the
  same line from an agent drawn at random (see below), which adds 30%, so
  Q = 125.
- At mu = 0.05 grants a cycle the last of them is granted about
  Q / mu = 2,500 cycles later.
- The queue is empty before the next window opens, because Q / mu is less
  than the 2,850 quiet cycles, so the waits of two windows do not add up.
  The mean rate, 125 / 3,000 = 0.042 a cycle, is below mu.
- While a window's requests queue at the link, all eight HREQ credits are
  at the block. The test fails unless the block held at least seven at
  once.

The longest wait is then about an eighth of the watchdog's 20,000 cycles.
With the rate cut to a tenth, six crowded sets per slice no longer filled
with held lines, and the replacement takes a way that no host holds ahead of
a held one, so two runs with windows over those sets saw 0 and 1 victims.
The test therefore crowds one set per slice with 32 host lines and runs four
rounds of 200 bursts per port. In that set few lines stayed shared until
they were evicted (1 to 19 victims held by several agents with seeds 1, 2,
8, 93 and 101, where the test needs one), so in this test an agent that gets
GO_S is joined by a second reader of the line in half of the grants. The
grant of a second reader brings no third. With a second reader in 30% of
the grants, seeds 1 to 20, 93 and 101 still had 1 to 23 such victims, so
the share was raised.

With these settings seeds 1 to 20, 93 and 101 passed. Their longest waits
were 1,594 to 2,366 cycles, the block held all eight HREQ credits in every
run and seven or more in 11,600 to 14,562 cycles of it, and the runs saw 80
to 133 victims, 4 to 30 of them held by several agents and 7 to 26 held
modified. A run takes about 21,000 cycles, half of the old 43,000.

The victim tests also needed a victim held modified, but an agent stored to
an E copy only when one of its random actions picked that line again. Over
the sweep 0 to 4 answers with dirty data came from victims, and eleven of
seeds 1 to 60 of host_victims_tight and seven of seeds 1 to 20 of
host_victims on an older design ended with "too few victims of held lines
(..., 0 modified; need 50, 1 and 1)". In every victim test an agent that
gets a line in E now writes it once its GOAck has gone, in half of the
grants. It writes the whole line in 30% of those stores and one to eight
bytes otherwise, and in host_victims_poison it poisons one half instead in
25% of them. The stores are counted in the test's summary line.

host_victims and host_victims_poison keep their rates and crowded sets. With
the stores after a grant, seeds 1 to 20 and 92 of host_victims and seeds 1
to 20 and 94 of host_victims_poison passed with 99 to 155 and 178 to 211
victims held modified, and host_victims_poison found 81 to 114 poisoned
halves in memory, where it needs 4. Their agents still queue requests faster
than the block grants them, about 1,600 in the 3,200 cycles of client
traffic of a round, so their longest waits were 12,265 to 13,984 cycles in
host_victims and 13,319 to 16,304 in host_victims_poison (seed 2, with two
DDAT credits). The watchdog did not fire, but its margin in these two tests
is small as well, and they would need the same windows and fewer crowded
sets to widen it.

``dv/top/host_faults.sh`` applies deliberate test bugs, one at a time, to
copies of the tree and runs host_rand_mix, host_rand_hot, host_set_all_bi
and host_victims against each copy. Every test must fail, and the script
exits non-zero when one passes. It is not part of CI. Four bugs sit in the
harness, where they stand for a block that misbehaves at its pins.
lost_sharer changes one line of the design in its copy, and only there, so
that copy is built on its own. host_set_all_bi sends no BISnpData, so
lost_sharer runs checks_sharer_kept in its place, and the script also
fails when the first error of that test comes from any check other than
the inclusion check. With ``PREBUILT`` naming a reduced build of the
unchanged tree, the script copies that build for a harness bug and
compiles only the changed harness file again. The table gives the check
that fired first in each test, from the last run of each bug.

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
   * - lost_sharer
     - ``ia_dir_engine.sv`` (design): RspS no longer counts as an answer
       that keeps the copy, so the agent's sharer bit is cleared while the
       agent keeps its shared copy and the line stays resident
     - The per-cycle inclusion check in checks_sharer_kept (resident without
       the agent's sharer bit, 1,000 cycles after the downgrade), and the
       golden memory's check of a client write that completes while an
       agent holds a copy without a back-invalidate in the other three
   * - no_turn
     - ``ia_slice_pipe_turn.sv`` (design): no grant begins a turn of the
       clients. Run against host_claim_turn only, with
       ``FAULTS=no_turn`` and the script's default build on plain
       Verilator
     - The test's check that a client access started between two grants,
       at the second grant (cycle 123)

Seed sweep of the random host tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make host-seeds`` runs every reduced-build test whose host agents act at
random over 200 seeds each, outside CI, from one reduced build. The tests
are host_rand_mix, host_rand_bp, host_rand_hot and host_rand_evict with
their four counter variants, host_reset_mid, host_part_map, host_victims,
host_victims_tight, host_victims_poison and maint_host. The script
``dv/top/host_seeds.sh`` runs them seed by seed across the tests, JOBS at a
time (by default as many as the cores the script may use), so a sweep that
is cut short has covered every test alike. It prints for each test the
failing seeds with their first failing line, the seeds that did not run,
and the mean and longest time of a run, then the failures grouped by
signature (the first failing line with every number replaced), and closes
with ``N passed, N failed``. SEEDS and FIRST_SEED change the range,
PREBUILT names a finished reduced build, DEADLINE a time after which no run
starts, and STAGE=report reports the logs of an earlier sweep again. A seed
listed in ``dv/top/known_issues.list`` is marked, and still counted as a
failure, and a sweep with seeds that did not run fails too.

A build of the reduced design took 26 minutes on the loaded machine, most
of it compiling the translated design, and a second build in which only a
test file had changed took 21 minutes, because the design was translated
and compiled again. The script therefore keeps its binary while no design
or testbench file is newer, and when only harness files changed it
compiles those again with the generated makefile and links the binary,
which took seconds. Each run stays in the process group of the sweep, so
stopping the sweep stops its runs.

``make host-seeds`` builds the sweep with the simulator, and
HOST_SEEDS_VERILATE=verilator builds it with plain Verilator, whose runs
cost far less. Seed 23 of the last sweep ran on the simulator and seeds 24
to 49 on plain Verilator. On host_reset_mid with seed 23 the simulator's binary used
31.5 s of processor time and the Verilator binary 6.4 s, for the same 8,571
cycles and the same result. Six runs of seed 24 had the same cycle count
and result on both. The Verilator build is the slower one (40.5 minutes on
the loaded machine against 1.2 to 3.9 minutes for the simulator), which the
sweep earns back within its first seed. The script records in the build
folder which command built the binary, and builds again when that changes.
A failing seed is run again with the simulator.

Neither binary carries tracing or coverage. A profile of a run shows where
the rest of the time goes:

- With the simulator (host_rand_evict, seed 23, 40 s sampled), 60% of the
  samples are in the simulator's engine, and the named harness functions
  take about 5%.
- With Verilator (host_rand_bp, seed 24, 30 s sampled), the model takes
  about three quarters. The bit-by-bit pin copies of the harness
  (``get_words`` and ``set_words`` through ``read_pins`` and
  ``write_pins``, mostly the 256-bit data buses) take about 10%, and the
  host model's line lookups, map walks and the golden memory's version
  search about 5%.

The pin copies could move whole bytes, since every data field starts on a
byte. We left the harness unchanged here, so the runs below use the
harness of the test list.

The first sweep ran on the merged design at a reduced scale, 20 seeds of
each test with two jobs, on a machine loaded by other work (a load of 15
to 30 on eight cores). The 280 runs took about 85 minutes, 252 passed and
28 failed. The mean wall time of a run was 8 s (host_reset_mid) to 70 s
(host_rand_evict), about 500 s for one seed of all fourteen tests, so 200
seeds need about 28 hours of run time, 14 hours with two jobs. Three
signatures account for every failure, and none is a mismatch of data or a
protocol error:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Signature
     - Seeds
   * - A host request waits about 20,000 cycles for an HREQ credit and the
       host request watchdog fires, with the block holding seven or all
       eight HREQ credits (the stall of seeds 93 and 101, see Known
       failures)
     - host_victims_tight 1, 2, 3, 5, 6, 9, 11 and 17
   * - Too few victims of held lines: hundreds of victims, none of them
       held modified
     - host_victims 3, 4, 8, 9, 14, 16 and 18, host_victims_tight 4, 7, 8,
       10 and 16
   * - Fewer than 4 poisoned halves reached memory
     - host_victims_poison 2, 6, 9, 11, 15, 17, 19 and 20

The last two are traffic minimums of the tests, which these seeds do not
reach. A victim held modified is rare in the victim tests, because a miss
takes a line that no host holds first. The other ten tests passed with all
20 seeds.

A second sweep ran with three jobs or fewer on a machine with a load of 23
to 41 on eight cores. Before the change of the victim tests, the eleven
other tests ran on the design before the merge of the tracker changes with
seeds 1 to 7 (maint_host 1 to 6), 76 runs that all passed. The victim tests
with their new settings ran seeds 1 to 20 of host_victims_tight with 93 and
101, seeds 1 to 20 and 92 of host_victims and seeds 1 to 20 and 94 of
host_victims_poison on the same design, and every run passed. The tracker
changes were merged afterwards. A build of them started early was three
commits behind the branch by then, and the build of the merged design did
not finish in the time there was, so no seed ran on it.

.. list-table:: Mean wall time of a run in the second sweep
   :header-rows: 1
   :widths: 50 50

   * - Test
     - Seconds
   * - host_reset_mid
     - 18
   * - host_part_map, host_rand_mix, host_rand_bp
     - 40
   * - host_rand_hot, host_rand_mix_counters, host_rand_bp_counters
     - 44 to 48
   * - host_rand_evict, host_rand_hot_counters, host_rand_evict_counters
     - 52 to 55
   * - host_victims_tight
     - 50
   * - maint_host
     - 65
   * - host_victims, host_victims_poison
     - 50 to 95

A third sweep ran on the design of the tracker changes with two jobs, on
a machine with a load of 5 to 27 on eight cores. Seed 23 of every test ran
on the simulator's binary, and seeds 24 to 49 of every test ran on the
Verilator binary until a deadline stopped the sweep. Of the 378 runs 377
passed. The one failure, host_victims_tight with seed 37, was a fault of
the block's read order and was run again with the simulator, with the same
result at the same cycle. A FIXED read burst of port 3 (ID 77, AR at cycle
17033) returned in its fourth beat the byte that agent 3 had stored and
given back to the block at cycle 17159, and in its fifth beat, at cycle
17194, the older value of client write 2683. A probe of the slice pipeline
showed that the fifth beat had passed the waiting fourth beat in the retry
queue (see Retry queue in the microarchitecture note). Reads of one port and
line now keep their order there, and host_fixed_read_own reproduces the
case. Seed 37 passes on the sweep's design with the fix, although its
traffic no longer forms the same burst, and on the current design, where
it had already stopped failing before the fix because the changes merged
since the sweep changed its timing.

.. list-table:: Third sweep, seeds 23 to 49 of each test
   :header-rows: 1
   :widths: 34 22 22 22

   * - Test
     - Failing seeds
     - Seed 23 on the simulator, s
     - Seeds 24 to 49, mean and longest, s
   * - host_rand_mix, host_rand_bp
     - none
     - 90, 96
     - 19 to 22, 48
   * - host_rand_hot, host_rand_evict
     - none
     - 165, 139
     - 22 to 24, 42
   * - host_rand_mix_counters, host_rand_bp_counters
     - none
     - 163, 176
     - 22 to 24, 43
   * - host_rand_hot_counters, host_rand_evict_counters
     - none
     - 216, 234
     - 24 to 26, 43
   * - host_reset_mid
     - none
     - 133
     - 10, 21
   * - host_part_map
     - none
     - 253
     - 18, 33
   * - host_victims
     - none
     - 398
     - 35, 55
   * - host_victims_tight
     - 37
     - 281
     - 20, 34
   * - host_victims_poison
     - none
     - 403
     - 37, 81
   * - maint_host
     - none
     - 424
     - 32, 73

One seed of all fourteen tests took 3,070 s of wall time on the
simulator's binary at a load of about 20 to 27, and 335 s on the Verilator
binary on average over the sweep. At the Verilator figure 200 seeds need
about 19 hours of run time, 9 to 10 hours with two jobs. The longest wait
of a host request was 11,721 to 14,894 cycles in host_victims, 13,587 to
16,445 in host_victims_poison and 1,437 to 2,024 in host_victims_tight
(seeds 24 to 49), against the 20,000 cycles of the host request watchdog.

A fourth sweep ran seeds 50 to 200 on the design with the hit claim, the
walker share and the read order of the retry queue, on the Verilator binary
(HOST_SEEDS_VERILATE=verilator), whose runs take about a fifth of the
simulator's processor time. The runs had the lowest scheduling priority,
six at a time on all eight cores, on a machine with a load average of 5
to 31 (the sweep's own runs included), and the sweep ran in chunks of 25
seeds with a deadline.

Each counter variant runs its base test from the test registry with the
same seed and adds only a tally of the bursts handed to the clients and
of the granted host requests, which draws no random number. Once the base
test has drained, the variant reads the event counters and OCC over APB
and compares them with the tally. A base test is therefore a strict subset
of its variant, with the same stimulus and the same checks. The logs of
seeds 50 to 59 of the four pairs agree: every line that a base test
printed appears in its variant's log in the same order, the only cover
count that differs is that of host.link_ready, which counts cycles, and
every variant ended exactly 2,508 cycles after its base test, the time of
its counter reads. The sweep therefore ran the four base tests with seeds
50 to 59 only and their variants with every seed.

All 1,550 runs passed, so no seed was added to the test list or the known
issues. Only the three victim tests print the longest wait of a host
request, sampled every 64 cycles from its queueing at the link. The
longest, 17,509 cycles in host_victims_poison with seed 51, came within
2,491 cycles of the 20,000 of the host request watchdog, and
host_victims_tight reached 2,415 cycles with seed 90.

.. list-table:: Fourth sweep, seeds 50 to 200
   :header-rows: 1
   :widths: 28 18 14 20 20

   * - Test
     - Seeds
     - Failing seeds
     - Wall time of a run, mean and longest, s
     - Longest wait of a host request, cycles
   * - host_rand_mix
     - 50 to 59
     - none
     - 33, 41
     - not printed
   * - host_rand_bp
     - 50 to 59
     - none
     - 37, 43
     - not printed
   * - host_rand_hot
     - 50 to 59
     - none
     - 41, 48
     - not printed
   * - host_rand_evict
     - 50 to 59
     - none
     - 41, 47
     - not printed
   * - host_rand_mix_counters
     - 50 to 200
     - none
     - 23, 52
     - not printed
   * - host_rand_bp_counters
     - 50 to 200
     - none
     - 26, 58
     - not printed
   * - host_rand_hot_counters
     - 50 to 200
     - none
     - 28, 60
     - not printed
   * - host_rand_evict_counters
     - 50 to 200
     - none
     - 28, 63
     - not printed
   * - host_reset_mid
     - 50 to 200
     - none
     - 10, 24
     - not printed
   * - host_part_map
     - 50 to 200
     - none
     - 19, 41
     - not printed
   * - host_victims
     - 50 to 200
     - none
     - 39, 73
     - 11,295 to 15,241
   * - host_victims_tight
     - 50 to 200
     - none
     - 22, 46
     - 1,315 to 2,415
   * - host_victims_poison
     - 50 to 200
     - none
     - 41, 84
     - 13,524 to 17,509
   * - maint_host
     - 50 to 200
     - none
     - 31, 63
     - not printed

The wall times above were taken at the lowest priority on a loaded machine,
so they are longer than the processor time of a run. The time command
measured the processor time of each chunk, the user and system time of
every run in it:

.. list-table:: Processor time of the fourth sweep
   :header-rows: 1
   :widths: 40 30 30

   * - Seeds and tests
     - Processor time, s
     - Per seed, s
   * - 50 to 59, the four base tests
     - 520
     - 52
   * - 50 to 74, the other ten tests
     - 3,398
     - 136
   * - 75 to 99, the ten tests
     - 3,092
     - 124
   * - 100 to 124, the ten tests
     - 3,109
     - 124
   * - 125 to 149, the ten tests
     - 2,810
     - 112
   * - 150 to 174, the ten tests
     - 3,461
     - 138
   * - 175 to 200, the ten tests
     - 3,794
     - 146

One seed of the ten tests thus took 112 to 146 s of processor time on the
Verilator binary, and one seed of all fourteen 164 to 198 s. Because a
base test is a strict subset of its variant, later sweeps can drop the
four base tests (SWEEP_TESTS), which saves nearly 30% of the processor time.

The harness's generator starts seed n + 1 one draw after seed n, so
neighbouring seeds give related runs, and a claim stress test gave the same
run for seeds 507 to 509. The sweeps above therefore hold fewer independent
runs than seeds. A fifth sweep spaced its seeds apart with
``SEED_STRIDE=10000019`` (50 seeds from 10,000,019 to 500,000,950) and ran
the ten tests on the design with the turn of the clients, before the
write-data lanes took turns at the pool's cap, on plain Verilator at the
lowest priority with five jobs. All 500 runs passed in 1,896 s of wall
time. The longest host request waits were 12,500 to 14,913 cycles in
host_victims, 13,830 to 16,796 in host_victims_poison and 1,362 to 1,976
in host_victims_tight.

With the turn holding its line while an access of it sleeps on a lock, a
sweep with the simulator at the same stride (eight seeds from 1 to
70,000,134, two jobs) ran 16 tests: host_claim_turn, host_turn_lines,
host_turn_lines_idle, host_turn_two_lines, host_turn_two_lines_set,
host_turn_go_lock, host_turn_hold_churn, host_turn_slow_fill,
claim_stress_line, claim_stress_writes, claim_stress_set,
host_hit_claim_turns, host_hit_wait_snoop, host_rand_hot,
host_victims_tight and maint_host. All 128 runs passed in 711 s of wall
time. The longest host request waits in host_victims_tight were 1,396 to
1,765 cycles, claim_stress_line saw at most 40 grants of its line during
one access, within its check, and host_hit_claim_turns gave the same run
at every seed. host_turn_snoop_lock and host_turn_wb_lock were not part of
the sweep.

Maintenance tests
~~~~~~~~~~~~~~~~~

The 19 maintenance tests below from maint_clean_range to maint_rerequest_bound,
with maint_drain_multi and maint_clean_rdown_after_walk (see Stash
hand-over, victims and occupancy under traffic), are in their own file of
the test folder, and maint_smoke is in a file of
its own. The slice unit test has maintenance cases of its own as well,
among them ``maint_drain`` for DR8. The 19 tests drive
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
       lines at full rate, within the walk of Maintenance operations,
       (WalkShare + 3) x SetsPerSlice + 64 cycles. Prints the cycles a set
   * - maint_saturated_writes
     - 210
     - All eight ports write half lines of, and read, four resident lines
       of every set of slice 0, as fast as the ports take them, so slice 0
       gets more passes than its pipeline can take, while CLEAN_INV walks a
       range that holds no line. DONE within the same walk plus the mean
       write time under the load for the drain, and at least WalkShare - 1
       cycles a set, without which the load did not saturate the slice or
       the walker took more than its share. Prints the cycles a set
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
       for again after every back-invalidate. DONE within (WalkShare + 3) x
       SetsPerSlice + 64 cycles plus, per line of the busiest slice, two
       revisits of 15 cycles and three host round trips (measured in the
       test), plus two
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

The two saturated tests rely on one walker pass per set when nothing is
written back, which Maintenance operations states (one pass per set, and
revisits only for sets with work).

With the walker's share of one slot in four, maint_saturated took 898
cycles against its bound of 1,856 (3.51 cycles a set), while the ports read
2.72 lines a cycle. maint_saturated_writes took 1,021 cycles against 1,936
(3.99 cycles a set), with 0.35 half-line writes and 0.36 line reads a cycle
completing and a mean write time of 80 cycles. Both were run on the reduced
build with the simulator of record. In maint_saturated_writes the walk of
slice 0 took one slot in four almost exactly, so its load saturated that
slice. Whole-line writes alone reached 0.5 lines a cycle and half-line
writes alone 0.39, and the walk then took 2.36 and 1.94 cycles a set, so
writes alone do not saturate a slice and the test adds reads.

The shares of S0 are also checked on the arbiter alone, by the unit
testbench ``slice_arb`` (and ``slice_arb_sets16``). Every source offers a
pass in every cycle, to 4 sets (16 in the second entry), so the set gate
meets the shares far more often than in the block. The run of 100,000
cycles fails on any assertion of the arbiter, when the walker gets more
than one slot in four or fewer than one in seven, or waits 7 cycles or
more. The walker got one slot in 4.22 with 4 sets and one in 4.08 with 16,
and waited at most 6 cycles. We applied three deliberate test bugs to
copies of the arbiter, outside the tree. The earlier share of one slot in
64 fails ``MaintSlotWithin7``, a share of one in three fails
``MaintShareOneInFour``, and the host request boosted after 12 cycles
instead of 8 fails ``HostRequestSlotWithin16`` 28 times.

Bounded waits
~~~~~~~~~~~~~

Five tests in a file of their own drive the worst case of a wait that the
specification bounds and fail when the bound is missed. Each computes its
bound from the specification's rule with the figures it measures in the
same run (the spacing of a write stream, a host round trip, the grant time
of a plain host miss), and prints a ``MEASURED`` line. The bound of a
maintenance operation counts the walk of (WalkShare + 3) x SetsPerSlice +
64 cycles, two revisits of 15 cycles, the transactions that can hold the
way (see Maintenance operations in the specification) and two memory
latencies for the drain.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Seed
     - What it drives and checks
   * - maint_write_stream_bound
     - 201
     - Sixteen dirty lines, one of which all eight ports write as fast as
       the slice takes the writes, before and during CLEAN_INV over the
       sixteen. DONE within the bound with two write times (the spacing of
       the stream) for the transactions that hold the way, writes of the
       stream completing during the operation, and the fifteen other lines
       gone at DONE
   * - maint_agents_bound
     - 202
     - Agents 0 and 1 take a modified line from each other with RdOwn, each
       asking again as soon as it has lost it, before and during CLEAN_INV
       over eight lines. DONE within the bound with three host round trips
       for the request in flight and the walker's own back-invalidate, the
       seven other lines gone at DONE, single writer and copies checked
   * - host_at_max_wait_bound
     - 203
     - An agent's partition holds one dirty line, its maximum, in the set
       of its RdShared, while all eight ports write that line. The grant
       must come within the grant time of a request that replaces its
       partition's one dirty line in a quiet set, one write time, one nap of
       15 cycles and 8 cycles for a pass, without an override, and OCC
       stays 1
   * - host_at_max_excess
     - 204
     - The agents' partition has a maximum of zero. One RdShared into each
       of the 4 x SetsPerSlice sets must leave OCC at exactly 4 x
       SetsPerSlice with as many overrides, and a second round into the
       same sets must replace the partition's own lines with no override
       and no growth. OCC, read every 256 cycles, must stay within the
       maximum plus 7 plus 4 x SetsPerSlice
   * - host_go_stream
     - 205
     - Eight agents ask for 192 resident lines of one slice with RdShared,
       with 63 DRSP and DDAT credits. Completed grants of one slice must be
       at least five cycles apart, and one every five cycles in the middle
       half of the stream. The same for 192 lines spread over the four
       slices must reach one grant every two cycles, the rate of the DDAT
       channel

The guard band part of the excess (up to 7 lines from allocations in
flight in four slices) is not driven to its limit, because
host_at_max_excess starts at the maximum, so only the per-set part is
reached.

We ran the five tests on the design with the walker lock and the host claim
and, with the same test file, on the design before them. Seeds 301 and 302
gave the same figures as the listed seeds. The traffic of these tests does
not depend on the seed.

.. list-table::
   :header-rows: 1
   :widths: 24 28 18 30

   * - Test
     - Measured
     - Bound
     - Design before the lock and the claim
   * - maint_write_stream_bound
     - DONE after 409 cycles, one write of the stream every 14 cycles
     - 2,004 cycles (838 with the walk of the idle bound and revisits of
       72 cycles, which the earlier runs used)
     - No DONE within 16,760 cycles while 1,197 writes of the stream
       completed, so the test fails
   * - maint_agents_bound
     - DONE after 343 cycles, host round trip 12 cycles
     - 2,012 cycles (846 before, as above)
     - 427 cycles, passes
   * - host_at_max_wait_bound
     - Granted after 84 cycles, 74 for the control request
     - 111 cycles
     - 84 cycles, passes
   * - host_at_max_excess
     - OCC 1,024 after each round, 1,024 overrides in the first and none in
       the second, peak 1,024
     - exactly 1,024, at most 1,031
     - The same, passes
   * - host_go_stream
     - One slice one GO every 5.00 cycles (closest 5), four slices one
       every 2.00
     - 5 and 2 cycles
     - The same, passes

Only maint_write_stream_bound shows an unbounded wait on the design before
the lock. In maint_agents_bound the two agents asked only 9 times in 400
cycles, so the walker found the line free between two grants, and in
host_at_max_wait_bound the waiting request won the way after one write. The
claim is therefore not shown to be needed by a test.

Progress beside a full tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

progress_full_tracker (seed 206, in a file of its own) drives the wait of a
maintenance write-back and of a host request for a tracker entry, which
client misses could extend without limit before the progress rules of the
microarchitecture note. The memory of slice 2 answers reads after 600 cycles
and writes after 30, and all eight ports stream read misses of new lines
into sets 64 and up of that slice, eight reads outstanding per port. Before
the operation the test checks the load over 2,000 cycles: at least 24.8
fills outstanding on average (four fifths of the 31 unreserved entries) and
ports held back on AR. It then starts CLEAN over eight dirty lines, one in
each of sets 8 to 15 of the slice, and agent 0 asks for a line of set 31
that is not resident, while the stream goes on. In the listed run 29.9
fills were outstanding on average and a quiet read miss of the slice took
619 cycles, so the longest transaction was taken as 715 cycles.

The test takes the longest transaction in flight as a quiet read miss of the
slice plus three cycles per tracker entry, for the AR and the two R beats of
every other fill that can go first. DONE must come within the walk of
(WalkShare + 3) x SetsPerSlice + 64 cycles that Maintenance operations
gives, plus, for each of the eight write-backs, that transaction and 54
cycles, plus one more transaction for the drain. The grant must come within
a quiet grant of the same slice, three cycles per entry for its own fill
under load, that transaction and 54 cycles. At DONE each line must have
been written to memory. After the stream has drained the lines must be
resident and clean, and after an INVAL of the range reads of them must
return the data written before the operation, so memory held it.

.. list-table::
   :header-rows: 1
   :widths: 24 28 18 30

   * - Figure
     - Measured
     - Bound
     - Design before the progress rules
   * - CLEAN of eight dirty lines
     - DONE after 1,252 cycles with the walker's share of one slot in
       four (1,840 with one slot in 64)
     - 8,723 cycles (7,899 with the walk of the idle bound and 111 cycles
       for each owed write-back)
     - DONE after 13,675 cycles, so the test fails
   * - RdShared of a line that is not resident
     - Granted after 1,161 cycles, 629 for the quiet request
     - 1,494 cycles (1,551 with a walker revisit of 72 cycles)
     - Granted after 10,485 cycles

Stress of the progress bounds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Ten tests in a file of their own drive the worst cases of two waits: a host
request whose line is locked by client transactions, which claims the line
(see Slice actions under Host coherence port in the specification), and a
maintenance operation under a saturating load, for which the walker has a
share of one pipeline slot in WalkShare = 4 (see Maintenance operations).
Each test computes its bound from the specification's rule with figures it
measures in the same run, prints a ``MEASURED`` line and stops at a wait of
ten times its bound, so a design without the bound fails in a short run.

In the hit-wait tests three agents take turns asking for one line while the
client ports keep it busy. Each request is sent once the one before it has
been granted and at least two client accesses have completed since, so it
finds the line busy. We time it from the request handed to its agent to the
GO with both data beats. The specification bounds the wait from the request
reaching its slice to the decision of its granting pass by T + 52 cycles, or
T + R + 86 when the request must snoop. To that we add the quiet grant of
the same kind (a RdShared that hits, or a RdOwn that snoops an owner), which
holds the link, the GO and, for a snoop, the quiet R. T is taken as the
longest client transaction that can be in flight at the first pass: a write
(the spacing of a write-only stream on the line) with a host round trip for
its back-invalidate, or a fill with one write merged into it. A snooping
request gets 16 cycles more, for the slot of the pass that takes the answer
under load. A request that overlaps a CLEAN of its line also gets the
walker's work on the set: 7 cycles for the walker's slot, two revisits of 15
cycles, the transaction in flight, a host round trip and the memory latency
of the write-back's response.

In the walker tests the range is sixteen lines of one tag in sets 8 to 11 of
every slice, and the scope partition adds sixteen lines of the next tag in
the same sets. Before each operation the even lines are written and the odd
ones read, three agents take lines of the loaded slice (in M, or in S of
clean lines before INVAL), and then all eight ports load one slice, a
different one for each operation. The agents keep asking for half of the
scope meanwhile, so the other half of the other slices stays untouched, with RdShared and RdOwn, stores and evictions, and only
RdShared of clean lines while INVAL runs, because INVAL may drop dirty data.
The bound of each operation is (WalkShare + 3) x SetsPerSlice + 64 cycles,
plus two revisits of 15 cycles for each way with work in the loaded slice,
the longest transaction and a host round trip for each set with work, the
owed wait (the longest transaction and 54 cycles) for each dirty or
host-held line, and the drain (the longest transaction and a memory
latency). The longest transaction is the largest of a read miss under load
(a quiet miss and 3 cycles per tracker entry, as in progress_full_tracker),
a write with its back-invalidate and a quiet snooping grant. Memory is read
by backdoor at DONE and checked as in the maintenance tests, and once the
block is quiet the untouched lines of the scope must be clean or absent
after CLEAN and absent after INVAL and CLEAN_INV, with no agent holding them
as owner, or at all. After INVAL the untouched lines are rebased to memory.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Seed
     - What it drives and checks
   * - host_hit_wait_writes
     - 231
     - All eight ports write a dirty line with full-line writes while agents
       0, 1 and 2 ask for it in turn with RdShared and RdOwn, 24 grants
   * - host_hit_wait_partial
     - 232
     - The same with 60% partial writes of 8 bytes, which the slice merges,
       and two agents
   * - host_hit_wait_mixed
     - 233
     - Half reads and half writes (30% of them partial), agents 3, 4 and 5,
       30 grants
   * - host_hit_wait_snoop
     - 240
     - Reads only and RdOwn only, with owners keeping a shared copy when a
       read downgrades them, so that at least 20 of the 30 requests must
       snoop the agent granted before
   * - host_hit_wait_fill
     - 234
     - Eight rounds on lines that are not resident. A client read starts the
       fill from a memory of 300 cycles, seven ports start writing the line
       and a request follows 4 to 23 cycles later
   * - host_hit_wait_walk
     - 235
     - Three CLEANs of sixteen dirty lines, one after the other, while eight
       ports write one of them and agents take turns asking for it. DONE
       must also meet the operation's bound
   * - maint_load_read_miss
     - 236
     - CLEAN by range, CLEAN_INV by partition, INVAL by range, CLEAN by
       partition, CLEAN_INV by range and INVAL by partition, while all eight
       ports stream read misses of new lines into one slice
   * - maint_load_write_hit
     - 237
     - The same six operations while all eight ports write resident lines
       of the slice (60% partial), a quarter of them lines of the scope in
       that slice except during INVAL
   * - maint_load_stash
     - 238
     - The same while ports 0 and 1 stash new lines into the slice and
       ports 2 to 7 write resident lines
   * - host_at_max_claim_busy
     - 239
     - Three rounds, each in a set where the agent's partition is at its
       maximum with four lines: two dirty lines and two whose fills from a
       memory of 250 cycles are in flight, all of them written by the eight
       ports. The grant must come within the time of a request that replaces
       its partition's one dirty line in a quiet set, a fill with a write
       merged into it, the nap, the slot and one pass. OCC must not grow, no
       override is counted and the line is allocated to the partition

We ran the ten tests on the design of this tree, on the latest design with
the walker's slot share alone, on the latest design with the claim on hits
alone, and on both changes together (the four slice files of the two
changes do not overlap, so they were combined file by file). Each figure is
the longest of its test, in cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 20 20 20 18

   * - Test
     - This tree
     - Walker share
     - Claim on hits
     - Both
   * - host_hit_wait_writes
     - Not granted in 911, bound 91
     - The same
     - 43, bound 91
     - 38
   * - host_hit_wait_partial
     - Not granted in 921, bound 92
     - 138, bound 92
     - 43, bound 92
     - 36
   * - host_hit_wait_mixed
     - 170, bound 91
     - 154, bound 91
     - 46, bound 91
     - 41
   * - host_hit_wait_snoop
     - 49, bound 180, passes
     - 41
     - 49
     - 41
   * - host_hit_wait_fill
     - 321, bound 398, passes
     - The same
     - 321
     - 321
   * - host_hit_wait_walk
     - Not granted in 2,121, bound 212
     - 320, bound 212
     - 43, bound 212, CLEAN 430 of 2,222
     - 49, CLEAN 439
   * - maint_load_read_miss
     - CLEAN 15,928, bound 3,725
     - 1,207 at most, bound 3,725 to 4,457
     - As this tree
     - 1,207 at most
   * - maint_load_write_hit
     - CLEAN 4,303, bound 3,725
     - 1,132 at most, bound 3,309 to 4,701
     - CLEAN_INV 5,737, bound 4,701
     - 1,063 at most
   * - maint_load_stash
     - CLEAN 6,691, bound 3,725
     - 1,102 at most, bound 3,309 to 4,701
     - CLEAN 11,110, bound 3,725
     - 1,111 at most
   * - host_at_max_claim_busy
     - 569, bound 619, passes
     - 577
     - 295
     - 305

On this tree the reads of host_hit_wait_snoop and the fill of
host_hit_wait_fill do not keep the line locked long enough to hold the
request past its bound, so those two tests pass there, and
host_at_max_claim_busy passes because the claim of a request at its
maximum was already in place. Seeds 301 to 303 of the hit-wait and
at-maximum tests passed on the design with the claim as it stood just
before its commit, and those of the walker tests on the design with the
walker share. The walker runs of those seeds came before the last change to
the write-hit load, which raised its partial writes from 30% to 60% and let
it hit every line of the scope in its slice, because with the earlier load
the walker of this tree met its bound (1,729 cycles for the first CLEAN).

The claim turns the old wait around. In a probe outside the suite, on the
design with the claim, three agents asked for a line one after another, each
0 to 7 cycles after the grant before it, while eight ports wrote the line.
The 24 grants took 750 cycles, in which 3 client writes completed, the
longest gap between two of them being 250 cycles. The specification gives a
client access behind claims no bound, so host agents that keep asking for a
line can hold its client writes back for as long as they go on. The suite's
hit-wait tests wait for two client accesses after every grant and do not
measure this.

Client turns on hot lines
~~~~~~~~~~~~~~~~~~~~~~~~~

Three randomized tests in a file of their own put host agents and all eight
client ports on the same lines and check both sides of the client turn (see
Slice actions under Host coherence port in the specification). Each port
keeps four accesses queued or in flight at all times: full-line reads,
full-line and 8-byte writes, and on ports 0 and 1 full-line stashes. A
chain of agents asks for the hot lines in turn with RdShared and RdOwn. The next agent asks
0 to 10 cycles after the previous grant or after its GOAck, an agent that
holds the line in E or M gives it up first, and agents that are not asking
give up their copies now and then with DirtyEvict, CleanEvict or a silent
drop. Every read beat and every GO is checked against the golden model as
usual, and once the block is quiet the directory, the agents' copies, the
hot lines and a recount of occupancy are checked.

We time each host request from its HREQ to its GO at the pins and each
client access from its address handshake to its last R beat or its B. The
bounds are built from the specification's rules and figures of the same
run:

- G is the longest time from a GO to its GOAck at the pins, and S is a quiet
  RdShared hit (a trip through the slice) plus the longest time an agent
  held a back-invalidate, which includes answers held behind a writeback.
- T is taken as G + S + 60 for the turn that the previous grant may have
  begun, a replay of 34 cycles to the claiming pass, and the write spacing
  of eight ports plus S for the last client access that started before it.
  The W of the turn's bound is taken as zero, because the pins do not show
  it, although agents store into the lines and their answers return dirty
  data. The bounds below are therefore tighter than the specification's.
- A host request must be granted within the quiet grant of a hit plus
  T + 149 cycles, or T + R + 183 with a pass slot of 16 cycles more when it
  must snoop. R is the quiet snooping grant's excess over the quiet hit
  plus the longest back-invalidate hold. With two chains a request may wait
  in its slice for the other chain's request, so the bound is twice the
  snooping bound.
- A client access must respond within its quiet time plus n + 2 host
  bounds and n + 1 turns of G + S + 60 cycles, W again taken as zero.
  Because the pins do not show which accesses wait in the slice, n counts
  every access of the line that was outstanding at its handshake or that
  completed before it though handshaken later.
- An access may see at most 15 + 2 grants of its line while it waits in
  the slice, and before it enters the slice at most one grant for each
  access that the round robin of the ports lets in ahead of it, eight for
  it and for each older access of its own port. Two more are allowed for
  the window between handshake and response.
- While an access waits, the grants of its line may exceed the other
  accesses of the line that complete by at most three (one grant between
  two starts, one before the first start and one on each edge of the
  window at the pins).

The second bound allows tens of thousands of cycles with 32 accesses in
flight, so the last two checks are the ones that catch a line whose
clients are held back.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seed
     - What it drives
   * - claim_stress_line
     - 401
     - One dirty line, agents 0, 1 and 2, the full client mix, 150 grants
   * - claim_stress_writes
     - 402
     - The same with writes and stashes only, agents 3, 4 and 5, in another
       slice
   * - claim_stress_set
     - 403, 511
     - Four lines of one set, two chains (agents 0 to 2 and 4 to 6) side by
       side, 200 grants

We ran the tests with the simulator on this tree and on the design with the
client turn as its RTL was first committed. Figures are in cycles.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - This tree
     - With the client turn
   * - claim_stress_line
     - Fails: 55 client accesses during 150 grants, an access waited
       6,325 through all 150 grants, 1,435 without a completion. Grants
       at most 65 (bound 444)
     - Passes: 220 accesses, longest 2,016 (bound 25,108) through 38
       grants. Grants at most 75 (bound 447)
   * - claim_stress_writes
     - Fails: 44 accesses, longest 6,540 through 150 grants. Grants at most
       63 (bound 447)
     - Fails: two stashes of port 0 waited 8,629 and 8,635 through 150 and
       149 grants (at most 43 and 51) while 159 and 155 later accesses of
       the line completed. Grants at most 76 (bound 435)
   * - claim_stress_set
     - Fails: a write waited through 6 grants of its line while 2 other
       accesses of it completed. Longest access 789, grants at most 98
       (bound 884). Seed 511 passes (661, grants at most 116, bound 860)
     - Passes: 723 accesses, longest 730 (bound 10,220) through 11 grants.
       Grants at most 177 (bound 824)

Seeds 501 to 504 of each test gave the same verdicts on the design with the
client turn. claim_stress_line took 1,570 to 2,693 for its longest access
and 79 to 97 for its longest grant, and claim_stress_set 560 to 681 and 125
to 168. In claim_stress_writes a write, partial write or stash of port 0
waited through all 150 grants in every seed, for 8,655 to 8,953 cycles,
and started only when the agents stopped. No later access of port 0
completed meanwhile, while the other seven ports went on. In probes outside
the suite on seed 402 port 0 was held back in the same way with stashes
left out and with partial writes left out too. With port 0 idle, port 4
was held back instead. With three, two or one accesses queued per port on
all eight ports, or four on ports 0 to 3 alone, no access waited more than
1,376 cycles.

A probe of seed 402 that printed the slice's ingress, its passes and the
write-data lanes found the cause outside the retry queue. The accesses of
the line that reached the slice started in age order, but a write reaches
its slice only after its data has a pool entry. Eight ports with four
writes each outrun the client share of 24 entries, and at the cap lane 0
took every entry given back. Port 0's line waited on lane 1 from cycle 1441
to 9729, and its later writes waited behind it. The lanes now take turns
at the cap. With that change, run with the simulator, claim_stress_writes
passes on seeds 402 (longest access 1,852 cycles against a bound of 17,473,
at most 32 grants during one access) and 501 to 504, and claim_stress_line
seed 6089 and claim_stress_set seeds 403, 511 and 4057 pass too. The slice
then kept the record of waiting client passes for the line of its last host
request pass only, so seeds 511 and 4057 passed because the timing of the
run changed. The turn now follows the client accesses waiting in the slice
(see One grant between two client starts below).

Seeds 505 to 512 of claim_stress_line and claim_stress_set gave five
distinct runs of each test, because the testbench's generator started from
seed *n* + 1 is the one from seed *n* advanced by one draw, and 507 to 509
and 511 and 512 gave the same runs. claim_stress_line passed in all of them
(longest access 1,727 to 2,790, longest grant 73 to 92). claim_stress_set
failed on seed 511. A read of port 5 with its AR at cycle 7151 and its data
at 7406 waited through five grants of its line, and four of them were
RdShared GOs (at 7276, 7330, 7356 and 7384) while no client access of the
line completed from cycle 7147 to 7406, though seven ports had accesses of
it waiting. The same seed passes on this tree and is in the suite. The
record of waiting client passes was then kept for the line of the slice's
last host request pass only, so the two chains' requests for other lines
of the set could clear it before these grants.

Eight more seeds far apart (1013, 2029, 3041, 4057, 5077, 6089, 7103 and
8117) of the same two tests gave two more failures and 14 passes.
claim_stress_set seed 4057 shows the pattern of seed 511: a read of port 0
waited from cycle 6048 to 6269 through four grants of its line while no
other access of it completed. In claim_stress_line seed 6089 a stash of
port 1 waited 2,879 cycles (1850 to 4729) through 52 grants of its line,
one more than its three older accesses of port 1 allow, while 22 later
accesses of the line completed. These two seeds are not in the suite.

One grant between two client starts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests check the rule of Slice actions that at most one host request
of a line is granted between two starts of client accesses of the line
while they wait, with the slice's host requests moving between lines.
Every word of a client write carries the write's serial, so the data of
each GO names the newest write ordered before its grant. Two consecutive
grants of a line that carry the same write fail when a write of the line,
accepted before the GO of the grant ahead of them and carried by no GO up
to the first of them, still had no B at the second GO. The first pair of a
run is not judged, because its writes may not yet have reached the slice,
unless the test gives its first grant a cycle of its own by which the
writes count as waiting, as host_turn_go_lock does.
Each write must also see at most k + 4 grants of its line between its AW
and its B, the k + 2 of Slice actions plus one grant on each edge of the
window, where k counts the other writes of the line outstanding at its AW
and the later ones that completed before it, at most 15. Agents answer
back-invalidates 1 to 6 cycles after them and send GOAck 1 to 4 cycles
after the second beat of the GO, and the driven phase lasts 12,000 cycles.
The golden model checks every GO, and at the end the test checks the
single writer, the agents' copies, a read-back of the lines and the error
counters.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Seed
     - What it drives
   * - host_turn_lines
     - 611, 612
     - Line L in set 77 of slice 2. Each port keeps two full-line writes of
       L in flight (IDs 0 to 3, partition 1). Agents 0 to 2 send RdOwn of L
       with 20% a cycle when they neither hold it nor have anything
       outstanding on it, and CleanEvict with 5% when they hold it in E.
       Agents 3 to 5 send, at 3% a cycle each, RdShared or RdOwn of one of
       three other lines of the set or the writeback of what they hold
   * - host_turn_lines_idle
     - 613
     - The same with agents 3 to 5 idle
   * - host_turn_two_lines
     - 621
     - Lines L in set 77 and M in set 141 of slice 2. Ports 0 to 3 keep two
       writes of L in flight and ports 4 to 7 two of M. Agents 0 to 2 take
       L and agents 3 to 5 take M as agents 0 to 2 do above, and both
       lines are judged. It fails as an invalid load with fewer than 100
       grants or writes of a line or fewer than 50 grants near a grant of
       the other line
   * - host_turn_two_lines_set
     - 622
     - The same with M in set 77 too
   * - host_turn_go_lock
     - 701, 702, and 701 of the full build
     - Lines L and M of host_turn_two_lines in six rounds, each begun with
       no agent holding either line. From the start of a round ports 0 to
       3 keep two writes of L in flight and ports 4 to 7 two of M. Agent 3
       sends RdShared of M at once and its GOAck 130 to 260 cycles after
       the GO, and agent 0 sends RdOwn of L 30 cycles in and its GOAck 350
       to 700 cycles after the GO. In the cycle after agent 0's GO and data
       arrive, agent 2 sends RdShared of M and then agent 1 RdOwn of L.
       Agents answer back-invalidates 1 to 4 cycles after them and send
       the other GOAcks 1 to 4 cycles after the second beat
   * - host_turn_slow_fill
     - 711, 712, and 711 of the full build
     - Line L of slice 1 in three rounds, each with a new L (sets 20 to 22)
       and a new set X (sets 40 to 42). L is written by a client and held
       modified by agent 2, and agents 4 to 7 hold 48 other lines of the
       slice modified. From cycle 0 of the round the slice's memory port
       answers reads 500 to 520 cycles after AR, and ports 2 to 7 read 43
       missing lines of X (partition 3). Agent 0 sends RdShared of L at
       cycle 100, agent 2 answers its BISnpData 40 cycles later, and port 0
       reads L in the cycle after that BISnpData. In the cycle after agent
       0's GO data agent 1 sends RdOwn of L and stores into its copy once
       granted. From cycle 100 one of agents 4 to 7 sends a DirtyEvict every
       8 cycles. Other answers and GOAcks come 1 to 4 cycles after the
       message they answer

In ``make test`` of the merged tree host_turn_lines had 218 and 212
grants of L, no failing pair and at most 15 and 16 grants during one
write, and the control 265. The two-line tests had 141 and 140 grants of
L and M (seed 621) and 123 and 123 (seed 622), no failing pair and no
write over its bound, and consecutive grants switched line in 187 of 280
and 163 of 245. The deliberate bugs ``no_turn`` (no turn begins) and
``one_turn`` (a turn holds off only its own line) of
``dv/top/host_faults.sh`` apply the two faults to a copy of the design.
Run on this tree, no_turn failed host_claim_turn (grant 2 with no client
start since grant 1) and host_turn_lines (20 errors), and one_turn failed
host_turn_two_lines and host_turn_two_lines_set (14 and 19 errors), each
first on the test's own check. The deliberate bug ``count_in_hold`` lets
the count run under the line's host hold once a held-off request of
another line has passed. Run on this tree, it failed host_turn_go_lock
seed 701 with 6 errors, first on the test's own check. The deliberate bug
``turn_age_order`` makes the retry queue replay its woken entries in age
order only, without the preference for the turn's line and without that
preference's assertion. Run on this tree, it failed host_turn_slow_fill
seed 711 (9 errors, the read of L of round 1 had its first beat at cycle
640 and returned agent 1's store) and host_turn_hold_churn seed 721 (6
errors, first beat at 556), each first on the test's own check. The
deliberate bug ``turn_lock_count`` lets a pass that finds the turn's line
locked start the count and leaves out the slots that sleep on a lock. Run
on this tree, it failed host_turn_snoop_lock seed 731 (9 errors, first R
of round 1 at 604 with agent 3's store) and host_turn_wb_lock seed 741 (16
errors, start at 601 with agent 3's store), each first on the test's own
check. count_in_hold, whose edits now follow the turn's held condition,
and turn_age_order were run again on this tree with the same results as
above.

host_turn_go_lock judges the first pair of grants of L in each of its
rounds, which the rule above leaves out. A write of L accepted before
agent 0's request was sent counts as waiting at agent 0's grant, so the
request's own way to its GO stands in for the grant ahead. When writes of
M had reached the slice at agent 3's grant, that grant begins a turn of M
and agent 0 is granted only after a write of M starts. The writes of L
known to wait may then all have started, and that round is not judged.
The run fails as an invalid load when fewer than three of its six rounds
had a write of L waiting at agent 0's grant. The writes of M start with
agent 3's request, so no write of M is known to wait at its grant and M's
pairs cannot fail here. M is held to the k + 2 bound only. The host model
takes a GOAck delay range for each agent for this case.

On the design before the turn's count followed the line's holds (Slice
actions), every seed tried failed on the test's own check. Under
Verilator seeds 701 to 710 of the reduced build failed 3 to 6 of their
six pairs, and seeds 701 to 706 of the full build 2 to 4. In each of the
65 failing pairs agent 1 was granted 18 to 34 cycles after agent 0's
GOAck, and its GO of L carried the same newest write as agent 0's, while
seven writes of L had waited since before agent 0's request. In one round
of full seed 703 agent 0 was granted only at cycle 275 of the round, after
agent 3's GOAck of M, and that round was not judged. With the count following the
holds, all 16 runs pass, with a client write of L starting between agent
0's and agent 1's grants in each of the 96 rounds, and agent 1 was granted
64 to 112 cycles after agent 0's GOAck. The suite's three rows gave the
same errors before the change, and passed after it, under the simulator
as under Verilator. We measured these with ``dv/top/run.sh``, the script of ``make test``, on
lists of these rows.

Replays behind writes that wait for a hold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

host_turn_hold_churn checks the bound of a turn of the clients (Slice
actions) while older client writes wait for a host hold and releases keep
coming. Every round runs on fresh lines of slice 1. Agent 3 holds L
modified, so agent 0's RdShared of L sends BISnpData to agent 3, and the
read of L that port 0 sends meanwhile waits on that snoop. Agent 0's grant
therefore begins a turn of L, and after it L is held only in S, so the
read is a hit that needs no tracker entry, buffer or hold of its own. The
snoop of L and seven client writes of lines that agents 4 to 7 share fill
the slice's eight holds, and twelve writes of shared lines of one set,
accepted before the read, wait for a hold.

The test fails a round in three cases:

- The read returns other data than agent 0's GO data, which is the line
  before agent 1's store.
- Its first beat comes more than G + 60 + 14 cycles after agent 0's GO at
  the port. G is agent 0's GO to GOAck at the port, S and W are 0, and the
  14 cycles are the hit latency target (Performance targets), which
  contains the read's path from its start to its first beat. The GO leaves at least
  4 cycles after the granting pass, so counting from the GO gives the
  design 4 cycles more than the specification.
- More than one GO of L reaches the port between the read's AR and its
  first beat. Agent 1 must invalidate agent 0 before its grant, so a GO of
  agent 1 ordered after the read's start would need its answers and a
  replay within the read's path to the first beat to be counted.

The holds are shown at the pins. A line of the slice with a back-invalidate
unanswered or a GO without its GOAck holds one, and a waiting write waits
from its AW to the first back-invalidate of its line. A round is an
invalid load when the read's AR is not at least 14 cycles before agent 3's
answer, when the pins show no eight holds before the read's AR, or when no
write waits at agent 0's GOAck. The test's own checks are made after the
fourth round, so every run reports all its rounds. The host model takes
answer delays for each agent for this case and then keeps the order of
back-invalidates per agent only, so the slow agents hold up no other, and
the link grants 32 DBI credits.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Seed
     - What it drives
   * - host_turn_hold_churn
     - 721, 722, and 721 of the full build
     - Four rounds. Agent 3 takes L with RdOwn and stores into it, two of
       agents 4 to 7 take each of 19 lines with RdShared, and agents 4 to 7
       take 80 lines with RdOwn and store into them. Agent 0 then sends
       RdShared of L. Once the BISnpData of L is at the pins, ports 1 to 7
       write the seven lines of one set, and once eight holds show at the
       pins, the twelve lines of another set. Port 0 reads L 8 cycles
       after the last of their AWs. Agent 3 answers back-invalidates 110
       to 130 cycles after them and agents 4 to 7 150 to 300 cycles, the
       others 1 to 4. From the round's start one of agents 4 to 7 sends a
       DirtyEvict every 8 cycles until the read has its data and agent 1
       has stored. Agent 1 sends RdOwn of L in the cycle after agent 0's GO
       data and stores into its copy once its GOAck has left

With the replay of the turn's line first, all three runs pass. In each of
the 12 rounds the read's first beat came 12 to 14 cycles after agent 0's
GOAck with 60 to 62 cycles to its bound, it returned agent 0's GO data, and
one grant of L came during its wait. Agent 1 was granted 88 to 286 cycles
after agent 0's GOAck, later than the read's start. Eight holds showed at
the pins from cycle 38 to 42 of each round until agent 3's answer, all
twelve writes waited at agent 0's GOAck, and 2 to 4 answers, GOAcks and
WbCmps that could wake them reached the pins within G + 60 cycles of the
GO.

On the tree before that change every run failed on the test's own checks,
in 7 of its 12 rounds. Eight holds showed at the pins without a break from cycle 38 to 42
of each round until agent 3's answer at 119 to 138. Agent 0's GO came 147
to 176 cycles into the round, and its GOAck 4 to 6 cycles later. At that
GOAck all twelve writes waited, and each waited 121 to 611 cycles from its
AW to its first back-invalidate, which came at most 25 cycles after a hold
ended at the pins. In each failing round the read's first beat came 356
to 483 cycles after agent 0's GOAck (bound exceeded by 282 to 409 cycles),
after agent 1's grant, and it returned agent 1's store. Within G + 60
cycles of agent 0's GO, 9 or 10 answers, GOAcks and WbCmps reached the pins
in the failing rounds and 3 to 5 in the passing ones, where the first beat
came 18 to 33 cycles after the GOAck.

.. list-table::
   :header-rows: 1
   :widths: 22 14 32 32

   * - Run
     - Rounds that fail
     - Read's first beat after agent 0's GOAck, rounds 1 to 4
     - Agent 1's GO after agent 0's GOAck, rounds 1 to 4
   * - reduced 721
     - 1, 2
     - 401, 386, 20, 33
     - 247, 157, 296, 255
   * - reduced 722
     - 1, 3, 4
     - 356, 19, 480, 475
     - 173, 258, 223, 193
   * - full 721
     - 1, 2
     - 479, 483, 18, 20
     - 276, 435, 282, 118

Verilator and the simulator gave the same figures on the tree before. A
run took 7 to 9 s of processor time under Verilator and 17 to 19 s under
the simulator. We measured these with ``dv/top/run.sh`` on a list of the
three rows, and the runs after the change under the simulator.

host_turn_slow_fill holds one read to the start bound of Slice actions
while slow fills keep the slice's tracker busy. The read of L waits through
agent 0's grant, which therefore begins a turn of L, and a read hit of a
line that agents hold only in S needs no tracker entry, buffer or hold
entry, so the fills do not lift the bound. Each round is judged at the pins
after the third round has run:

- The read returns agent 0's GO data, which is agent 2's store, and not
  agent 1's later store. The golden model alone accepts either, because the
  read's window covers agent 1's store, so the test compares the line itself.
- The read's first R beat comes within G + 60 + 14 cycles of agent 0's GO,
  where G runs from that GO to its GOAck and S and W are zero. The 14
  cycles are the hit target of Performance targets, which covers the
  read's way from its start to the port. That target is set on an idle
  block, and nothing else uses port 0's R channel or the slice's read data
  in that stretch.
- At most one grant of L reaches the port after the read's AR and more than
  14 cycles before its first R beat.

A round whose read is not accepted while agent 2's snoop is open, which has
no fill outstanding at agent 0's GO, or in which agent 0 or agent 1 is not
granted, fails as an invalid load. The memory model takes a read latency
and spread of its own and the host model a delay range per agent for its
answers to BISnpData for this case.

With the replay of the turn's line first, all three runs pass under the
simulator. In each of the nine rounds the read of L returned agent 2's
store with its first beat at cycle 201 to 204, 17 to 20 cycles after agent
0's GO and 61 cycles inside its bound, while 31 fills were outstanding.
The slice sent BISnpInv to agent 0 at 211 or 212 and granted agent 1 at
226 to 230, after the read's start, so one grant of L came during the
read's wait.

On the tree before that change all three runs failed on the test's own
checks in every round, nine in all, with the same figures under Verilator
and under the simulator. Agent 0's GO left at cycle 184 of the round with 31 fills outstanding,
and its GOAck 5 to 7 cycles later. Agent 1's RdOwn followed at 188, the slice
sent BISnpInv to agent 0 at 267 and GO_E to agent 1 at 281 to 285. The read
of L, accepted at 109, returns agent 1's store with its first beat at 629 to
640, against a bound of 263 to 265, and two grants of L came while it
waited. In a probe outside the suite with the fills answered after 45
cycles, and the check of outstanding fills left out, the same runs passed:
the read returned agent 2's store 14 to 21 cycles after agent 0's GO, 59 to
62 cycles inside its bound, and agent 1's GO followed 11 to 22 cycles after
the read's first beat.

Replays that meet the write of returned data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

host_turn_snoop_lock and host_turn_wb_lock hold a client access to the
start bound of Slice actions when the access must snoop the agent whose
grant began the turn, so that its replay after the snoop finds the line
locked by the write of that agent's data. Both use the load of
host_turn_slow_fill: L of slice 1 held modified by agent 2, 48 other lines
of the slice held modified by agents 4 to 7, memory that answers reads 500
to 520 cycles after AR, and read misses of a set X from ports 2 to 7 that
keep the client tracker entries, while one of agents 4 to 7 sends a
DirtyEvict every 8 cycles from cycle 100. Every release therefore wakes
older passes that fail again at once.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Seed
     - What it drives
   * - host_turn_snoop_lock
     - 731, 732, and 731 of the full build
     - Three rounds. Agent 0 takes L from agent 2 with RdShared and port 0
       reads L meanwhile, as in host_turn_slow_fill. Agent 1 sends RdOwn of
       L after agent 0's GO data, agent 0 answers its BISnpInv 20 cycles
       later, and port 1 reads L in the cycle after that BISnpInv, so the
       read waits through agent 1's grant, which begins a turn of L. Agent
       1 stores into its copy once its GOAck has left, and agent 3 sends
       RdOwn of L in the cycle after agent 1's GO. Port 1's read must
       snoop agent 1, which answers with its data 1 to 4 cycles later.
       DirtyEvicts come every 2 cycles from cycle 170 to 240
   * - host_turn_snoop_lock_write
     - 733, and 733 of the full build
     - The same with a full-line write of L from port 1 and 30 reads of X,
       which leave one client tracker entry for the write. A write takes
       an entry at its start, and the bound assumes the resources that
       the access needs
   * - host_turn_wb_lock
     - 741, 742, and 741 of the full build
     - Four rounds. Agent 1 sends RdOwn of L at cycle 100, agent 2 answers
       its BISnpInv 40 cycles later, and port 1 reads L in the cycle after
       that BISnpInv, so the read waits through agent 1's grant. Agent 1
       stores into its copy once its GOAck has left and gives L back with
       DirtyEvict 0 to 6 cycles later, and agent 3 sends RdOwn of L in the
       cycle after agent 1's GO data. An answer of agent 1 to the read's
       BISnpData waits for its WbCmp

A round fails in these cases:

- The access starts too late. G runs from agent 1's GO to its GOAck and S
  from the access's back-invalidate of agent 1 to its answer, both at the
  pins. host_turn_snoop_lock checks the read's first R beat against
  G + S + 60 cycles from agent 1's GO plus the 14-cycle hit target, and
  the write's B against G + S + 60 plus the AW to B of an idle write hit
  of L that the run measures ahead of each round (13 cycles).
  host_turn_wb_lock checks the read's start, taken at the slice by the
  testbench's probe of the watched line, against G + S + 60 cycles from
  agent 1's GO, and its first beat against that bound plus 14 cycles.
- The read returns other data than agent 1's store.
- Two grants of L come while the access waits. In host_turn_snoop_lock
  this shows as a BISnpData of the read to agent 3, or as agent 3's GO
  data without port 1's write, and in host_turn_wb_lock as agent 3's GO
  before the read's start.

At the end of a run every error counter must be zero, the single writer,
the agents' copies and a read-back of the lines are checked, and in
host_turn_wb_lock every writeback must have had its WbCmp.

Both tests take the W of Slice actions as zero, because the pins do not
show the write of agent 1's data, so their bound is tighter than the
specification's.

A round in which the access does not wait through agent 1's grant, no
fill is outstanding at that grant or the snoop of agent 1 returns no data
(host_turn_snoop_lock) fails as an invalid load.

With the turn holding its line while an access of it sleeps on a lock,
every run passes. In host_turn_snoop_lock the read's first beat came 23 to
35 cycles inside its bound with agent 1's store, and the write's B 23 to
36 cycles inside, with port 1's write in agent 3's GO. In
host_turn_wb_lock the read started 37 or 38 cycles inside its bound and 12
cycles after agent 1's answer reached the pins (S 105 to 108 cycles,
because the answer waits for the WbCmp), and returned agent 1's store. A
run of host_turn_snoop_lock takes about 13,000 cycles and one of
host_turn_wb_lock about 17,400.

On the design before that change, all three runs of host_turn_snoop_lock
failed in every round, with the read's first beat 594 to 610 cycles into
the round, after agent 3's grant, and agent 3's store.
host_turn_snoop_lock_write passes on both designs, so it guards the turn
without reproducing the fault. All three runs of host_turn_wb_lock failed
in every round, with the read's start 590 to 609 cycles into the round,
234 to 253 cycles over its bound, and agent 3's store. In all 24 rounds of
host_turn_wb_lock on the two designs the read snooped agent 1 before the
slice took the DirtyEvict, so its snoop absorbed the writeback (see Not
yet tested). We measured these with ``dv/top/run.sh`` on lists of the
rows.

The assertion ``NoCountWhileAsleep`` of ``ia_slice_pipe_turn`` checks that
the count is loaded again after every cycle in which a slot of the turn's
line sleeps, and the cover property ``CoverTurnAsleepOnLock`` marks a turn
whose line is held only by such a slot. Whether ``make coverage`` reaches
it has not been measured on this tree.

Ageing of replacement candidates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests drive one access at a time into one set of one slice, chosen
from the seed, and keep a reference of that set: line, partition,
re-reference value, spare bit and host hold of every way, under the rules
of Replacement and of Partitions and quotas. An invalid way keeps the value
of its last line, so the reference also predicts which invalid way a miss
takes. After every step we compare the whole tag row by backdoor with the
reference. The lines written to memory in that step must be exactly the
reference's dirty victim, with data that the golden model gives. Each case
fails if ageing raises a line that must not move.

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Test
     - Build and seed
     - What it drives and checks
   * - repl_age_header
     - reduced 611, full 614
     - Four lines of partition 9 and eleven of partition 10 fill the set
       around a stashed header of partition 10. The lines of 9 are hit and
       the header is read once, which puts it at 3. With QUOTA_MAX[9] at
       4 a miss of 10 takes a way of partition 9 and ages nothing. With
       QUOTA_MIN[9] = 64 the next miss of 10 must write back the header
   * - repl_age_holder
     - reduced 612
     - Six lines held by agents through RdShared, at 0 from their grants,
       and ten client lines hit to 0. A miss ages all sixteen to 3 and
       takes the lowest way that no host holds. After the client lines are
       hit again, the next miss must take the new line at 2 ahead of the
       held lines at 3 and leave the client lines at 0
   * - repl_age_invalid
     - reduced 613
     - Eight lines hit to 0 and eight at 2 fill the set through invalid
       ways with nothing aged. CLEAN_INV of a line at 0 and a line at 2
       must write both to memory. The next two misses must take the
       invalid way at 2 and then the one at 0 without ageing, and a third
       miss must age the full set by one and take the lowest way at 3

The model of checks_stash_full_set ages only the candidates of the first
class, which the Replacement rules no longer say. That test never puts a
partition at its maximum, so its outcome does not depend on it, and its
model was left as it is.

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
request the slice accepts and every host request it grants must give
exactly one HIT or MISS event in the cycle after the pass that decides it. A
retried or replayed pass gives none, and a host request is a miss when one
of its passes allocated the line. A directed case adds a write that meets
the line's pending fill and is retried until the install, and expects one
hit and one miss from the pair. Another sends a RdShared at its partition's
maximum and flips two bits of its pending tag entry during the fill, so the
request allocates twice before its grant, and expects one QUOTA_OVERRIDE.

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

The victim tests crowd six sets of every slice with 22 host lines each
(host_victims_tight one set with 32), so host requests and client accesses
keep evicting lines that agents hold. Agents read shared and owned, store,
give up lines and, in the poison test, corrupt one half of an owned copy
before it leaves. An agent that gets a line in E writes it in half of the
grants, once its GOAck has gone. At the quiet point after each round every
line not in the tag arrays is held by no agent, so
memory must hold its newest data. Each byte of such a line must equal the
last write of the golden memory, and each half must carry poison exactly
when the golden memory knows it poisoned. Halves whose poison is uncertain
and bytes that poison may have destroyed are left out. The run ends by
reading every host line back through the client ports, which back-invalidates
owners and scores data and SLVERR. A victim is recorded when a
back-invalidate reaches an agent for a line that is no longer in the tag
arrays, and the tests fail below 50 victims, or without a victim held by
two agents or more, or without one held modified. Each test prints the
longest wait of a host request from its queueing at the link (sampled every
64 cycles) and the most HREQ credits the block held at once.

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
     - 93, 101
     - Four rounds of 200 bursts per port over one crowded set per slice
       with one to three outbound credits per channel, a slow link and
       memory ready half of the cycles. The agents act in the first 150
       cycles of every 3,000, a GO_S brings a second reader in half of the
       grants, and the block must hold at least seven HREQ credits at once
   * - host_victims_poison
     - 94
     - host_victims with agents that poison a half of an owned copy in 25%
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

Checks under traffic and stashed lines in full sets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests are in their own file of the test folder.

The stash tests above keep one header in each set. checks_stash_full_set
fills a set with twelve lines of a filler partition, two of them hit again,
and four stashed headers, and reads the headers there. The test keeps a
model of the set (line, partition, re-reference value and spare bit of each
way) under the rules of the specification's Replacement and Partitions and
quotas sections, drives one access at a time, and compares the whole row by
backdoor after each step. While the set still has invalid ways the model
takes the way from the row, and it checks the values of every way. After
that it predicts the victim of each miss: the candidates of the first
class, then the highest value, then the lowest way, with all candidates
aged in the same write when none is at 3. Ways of a protected partition are
no candidates of a client miss, so they neither go nor age.

We take the occupancy recount of a partition under traffic only where no
pass in flight can change that partition. A protected partition without
traffic of its own is one: client requests never take a way of a protected
partition, a first read moves no line out of one, and the test runs no
host agent, maintenance operation or error injection. The traffic stops
once when two partitions are frozen, so that the passes decided with the
old flags drain, and then runs on for the whole window. The partitions that
take traffic are compared with the recount at quiet points only. Their
counters and tag entries change in different cycles, and the specification
gives no bound on the delay between the two, so a recount under traffic
would have to guess which passes have reached the arrays.

A held victim's data waits in the line buffer pool, which the backdoor does
not reach, and the specification gives no bound on when it is written to
memory. Before a quiet point the checker cannot tell a victim whose data is
still in the block from one that lost it, so memory is compared with the
golden memory at quiet points only. What can be checked under traffic is
the order at the memory port. When an agent answers a back-invalidate of a
line that is no longer in the tag arrays with its modified data, memory
must receive exactly that data before any read of the line, because that
read would otherwise return stale data. A victim whose data is only the
block's own copy is not checked this way, because the checker does not know
that copy.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Seed
     - What it checks
   * - checks_sharer_kept
     - 12
     - Eight lines are owned by one agent (half of them modified) and read
       shared by another, and the owner keeps a shared copy on BISnpData.
       Nothing then touches the lines for 4,000 cycles, so the per-cycle
       inclusion check is the only check of the directory in that time.
       After it, each line must have both sharer bits and no owner flag,
       and a RdOwn of a third agent must invalidate both copies
   * - checks_stash_full_set
     - 13
     - Three full sets, each read in a different case. With the reader at
       its maximum the read header stays in the header partition at value
       3 and is the next victim without ageing, and the miss after it ages
       the whole set by one. With room the header moves to the reader
       (both OCC registers change) and is the next victim. With the header
       partition protected the header stays, and three misses of the filler
       age and evict only the filler's ways. Once the minimum is cleared,
       the read headers at 3 compete again
   * - checks_occupancy_frozen
     - 14
     - Six partitions on their own regions with stashes. In six rounds two
       of them get QUOTA_MIN 0x3FFFF and no traffic. Over 2,400 cycles of
       traffic of the other four their recount and OCC are compared every
       600 cycles, and both must agree and stay unchanged. The recounts
       must add up to 1,000 lines and the other partitions' OCC must change
       by 100 lines during the windows, or the check saw nothing (48
       recounts of 128,308 lines and 970 lines of change in the last run)
   * - checks_victim_forward
     - 15
     - 24 host lines in each of two sets per slice, held by agents that
       seldom give them up and mostly store, while the clients miss on
       eight other lines of the same sets. Misses then find every way held,
       and evictions find lines modified. Forwarded data of each held victim
       must reach memory before any read of the line, and by the quiet
       point at the end of each of two rounds. At most one write of the
       line, the block's own write-back of the victim, may land before it.
       At least 20 such victims must land (61 in the last run)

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
   * - All-hit read throughput, 8 ports, over 20,000 cycles
     - 3.0 lines per cycle
     - 3.099 lines per cycle, 61,988 lines in cycles 2,278 to 22,278 of
       the run, no miss (seed 102)
     - perf_window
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

perf_window measures the same traffic over a window long enough to leave the
ramp and the tail out. The window is fixed in cycles, not in reads, so the
ports are kept fed until its end and drained afterwards. In seed 102 it ran
from cycle 2,278 to cycle 22,278 of the run, each port took between 0.384
and 0.391 lines per cycle, and none of the 65,585 reads went to memory. The
test simulates 22,459 cycles and took 23 seconds of wall time (12 seconds
of processor time) on a loaded machine. It was run by ``dv/top/run.sh`` from
its row of the test list, as ``make test`` runs it.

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
over 516,074 reads under 524,288 aggressor write misses in 473,655 cycles)
in 510,356 cycles, with partition 1 holding 8,192 lines at the end. The run
took 6,715 s of wall time on a machine with a load average of 10 to 29.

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
       required), and by all eight ports together (1.9 lines per cycle
       required)
     - Alone, 0.500 lines per cycle on every port. All eight ports together
       at AW, 1.850 (seed 40, missed), and 1.829 to 1.954 over seeds 41 to
       45 (42 and 45 missed)
     - write_stream
   * - Eight ports writing together, from the first AW to the last B,
       against the slice bound
     - 1,673 to 1,748 cycles against bounds of 1,617 to 1,709 (1.831 to
       1.913 lines per cycle against floors of 1.872 to 1.979), seeds 40
       to 45, every seed missing its bound
     - write_stream

The interface specification (Performance targets) states that each slice
writes at most one full line into its data array every two cycles, so the
four slices take at most 2.0 lines per cycle and eight ports cannot all
write at 0.5. It also sets 1.9 lines per cycle for the eight ports together,
and write_stream keeps that check on the sum of the port rates. The sum
adds each port's rate over its own middle span, so it overstates the rate
of the eight ports together when they progress unevenly (seed 44 sums to
1.912, while the span that all eight ports share got 1.880).

The run of the eight ports is also held to a bound derived from the slice
limit and the test's own addresses:

- The test counts the writes of the run that go to each slice, by the slice
  hash of the specification (Address mapping) applied to each address it
  issues.
- The busiest slice, with *n* writes, needs at least 2 *n* cycles at 0.5
  lines per cycle, and no run can be shorter.
- One idle AW-to-B time is allowed on top, for the first write to reach its
  slice and the last B to come back. It is taken from the first write of
  port 0 alone, on an idle block, in the same run (13 or 14 cycles).
- The run, from the first AW handshake of any port to the last B, fails when
  it is longer than 2 *n* plus that time. The floor printed with it is the
  number of writes over the bound.

The bound assumes that the busiest slice is never without a write to take.
It fails in all six seeds measured (40 to 45), by 34 to 81 cycles, and seed
40 of the suite is listed as a known issue on this check and on the
eight-port rate. From the handshake records of those runs, a port whose next
line goes to a full slice holds every W beat behind it, because W beats
leave in AW order, and that costs 2 to 5% against the busiest slice's cap.
At seeds 40 and 45 the busiest slice takes 848 and 846 of the 3,200 writes,
which caps the run at 1.872 and 1.877 lines per cycle even with no loss in
the front end.

Synthesis
~~~~~~~~~

``make synth`` on the full build of the current design gave the figures
below. Flops are counted outside the RAM macros, and the slack is the
synthesis estimate of the placed design. Synthesis spends all the time a
path does not need on area, so its worst slack stays close to zero whatever
the RTL. ``make synth SYNTH_SETUP_MARGIN=278`` takes a tenth of the period
off every path, and its slack shows how far the paths really reach.

.. list-table::
   :header-rows: 1
   :widths: 46 18 36

   * - Measure
     - Limit
     - Measured
   * - Flops per slice
     - 20,000
     - 19,926 in each slice
   * - Flops of the front end, host port and configuration unit together
     - 20,000 (plan budget)
     - 19,909 (14,483, 1,449 and 3,977)
   * - Worst setup slack at 360 MHz
     - 0 ps
     - +34.1 ps, S2 tag row of slice 1 into its retry queue's ready bits
   * - Worst setup slack beyond a margin of 278 ps
     - 0 ps
     - +27.5 ps, reorder buffer bank register of a client port to RRESP

The margin run used a copy of the constraints with the same uncertainty
line that the option adds, before the option existed. We also tried a
reorder buffer that checks each bank's output before the bank choice, so
that RRESP follows a one-bit choice. It took every R path above +81.7 ps
beyond the margin, but it cost about 17,000 cells, and the worst path
beyond the margin moved to a client port's W ready (+17.2 ps), which waits
for the write crossbar's choice among the eight ports. The block's margin
did not grow, so the change was not kept.

A tag array that sent every row write through a write buffer of three rows,
to take the check-bit encoder off the path from the pipe's row decision,
gave 20,071 flops per slice in the same run and was not kept.

The memory interface and the data array were split into two modules each
without a change of behaviour. ``make synth-unit`` at the reduced size gives
the same flops and cells before and after the split: 4,780 flops and 42,365
cells for ``ia_mem_if``, and 1,598 flops and 28,788 cells for
``ia_data_array``. With ``UNIT_KEEP`` naming the new modules,
``ia_pool_fill`` holds 605 of the memory interface's flops and
``ia_data_sched`` 223 of the data array's. Each new RTL was also proved equal
to the netlist of its module before the split, synthesized alone at the
reduced size with the register policy of the trial block, by jobs with the
settings of the trial block's equivalence step. The memory interface passed
as it is. The data array passed once the registers of ``ia_data_sched`` in
the reference had lost their instance prefix, which changes no logic. Without
that renaming the checker found no relation between the registers within
900 s and gave no answer.

Removed dead logic
~~~~~~~~~~~~~~~~~~

Two pieces of logic that the coverage work had excluded as unreachable were
taken out of the RTL:

- The parity starvation of the client read side (``starve_q``, its
  ``refused_q`` and the cover ``ParityStarved``). A line is refused only
  while a half held from the cycle before takes its parity, a half is held
  only by a line taken in that cycle, and a refused line is not taken, so
  a parity is never refused in two cycles in a row and ``starve_q`` stayed
  zero. The assertion ``HoldOnlyAfterTake`` now checks the premise.
- The locked and the no-sharer arms of the directory engine's eviction
  decision. Only the eviction instance gets the DirEvict pass, its input
  has no hold and no client lock, and it is valid only for a resident
  victim with sharers. The assertion ``EvictOfSharedVictim`` states this.

``tools/eq_revision.sh`` proves a unit of one commit against the netlist of
the same unit at the commit before, synthesized alone at the reduced size
with the register policy of the trial block, in mode ``replace`` with the
settings of the trial block's jobs and no box. A unit that holds both the
change and the logic that makes it dead has to be taken whole, since a box
would free the inputs that the argument relies on.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Change
     - Unit proved
     - Result
   * - Eviction arms
     - ``ia_slice_pipe`` (51,321 cells, 7,328 registers), which holds the
       decision stage that drives the eviction engine
     - Equivalent, in 355 s. The reference names an x constant, so the
       job let the netlist take any value there (``golden_x: dont_care``)
   * - Parity starvation
     - ``ia_fe_rd`` with its reorder buffer (7,784 cells, 561 registers,
       13 RAM macros compared at their pins), because the held half that
       the argument needs lives there
     - Equivalent, in 813 s, with the stages of the netlist's synthesis as
       hints. Without them the job was undecided after 1,127 s (exit 2),
       with no relation found that keeps the four removed registers at zero

Both jobs ran with two threads on the shared machine and a wall budget of
1,200 s (900 s for the slice pipeline), as ``bash tools/eq_revision.sh
--unit ia_slice_pipe --rev OLD --new-rev NEW --param SliceId=0 --param
SetsPerSlice=256 --param PaWidth=37`` and ``bash tools/eq_revision.sh
--unit ia_fe_rd --rev OLD --new-rev NEW --param PaWidth=37``, with the
commits before and after each change. ``eq_revision.sh`` passes the stages
as hints whenever the job has no box.

Tests add to the proofs. On the new RTL the bounded read-order proof of
``ia_fe_rd`` and the proof
of ``ia_fe_rob`` pass (``make formal``), and so do the unit tests
``fe_port``, ``fe_port_seed2`` and ``props`` and the top-level tests smoke,
bursts, rand_rw (seed 3), rand_bp, exclusive, hit_latency, throughput,
wrap_poison, read_order, error_buffers, perf_window, fe_err_all_ports,
wrap_read_once and cov_read_queue_full, in the simulator. perf_window
(seed 102) and throughput (seed 15) gave the same figures on the RTL before
and after the change: 61,780 lines in the steady window (3.089 a cycle) in
22,457 cycles, and 3.13 lines a cycle over 1,942 cycles in 3,366 cycles.

The eviction change was also run in the unit tests ``dir_engine``,
``dir_engine_seed2``, ``dir_host_err``, ``slice`` and ``slice_seed2`` and
in 70 top-level runs of the host side, all of which pass. These are every
run of the reduced build's list whose name begins with ``host_``, with
maint_host, checks_sharer_kept, checks_victim_forward, cov_host_messages,
cov_victims_no_credit, cov_tag_lost_snooped, cov_clean_wb_evicted,
cov_locked_line, cov_claim_wait and cov_request_lost_snooped. The rest of
the list and the full-build tests were not run on this tree. The engine's
testbench and its proof harness no longer try an eviction pass of a line
without sharers, which the slice never makes, and evict such a line without
one. Three mutant rows point into the changed files of the slice (M053,
M054 and M058). Their lines were moved to where their text now stands, and
``dv/mutants/run_all.sh`` killed all three.

Layout of the trial block
~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr`` lays out the trial block ``ia_llc_pnr_top`` through the stock
OpenROAD-flow-scripts flow on ASAP7 at 360 MHz. The block is the whole cache
at the reduced size (256 sets, 37-bit physical address) with one slice
placed. The client front end, the host port, the configuration unit, the
quota unit and slice 0 (256 KiB) are laid out, and slices 1 to 3 and memory
ports 1 to 3 are left out, so every unit of the design is laid out once.
The block has the ports of ``ia_llc_top`` with a single memory port.

The block serves lines of slice 0 only. A client access to a line of
another slice stalls at its port, and each host message to an absent slice
keeps one credit of its channel. The absent slices report init done and
maintenance done with slice 0, so STATUS.INIT_DONE reads 0xF and the
configuration unit's operations finish. ``make lint`` and ``make elab``
check the block as a third build (``trial``) beside the full and the
reduced build.

The flow's settings are ``syn/pnr/config.mk`` and its constraints are
``syn/ia_llc.sdc``, the same file that synthesis reads. The timing repairs
after the clock tree and after global routing are enabled. Synthesis keeps
the five units of the top and the five parts of the front end (port engine,
read side, write side, reorder buffer and crossbar) as modules of their own
with the ports of the RTL, and the layout keeps them as modules, so that
the equivalence proof can take them one at a time. The tools that run each
step are listed in the tools folder.

The sign-off script ``syn/pnr/report.tcl`` runs on the last stage and fails
on any of the checks below, and also when a figure cannot be found (no
parasitics of the final stage, no router DRC report, no signal net, or a
corner without a timed path).

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Check
     - Limit
   * - Signal nets without a routed wire
     - 0
   * - Opens and dead ends of the routed metal
     - 0
   * - Router DRC violations
     - 0
   * - Ports without both a minimum and a maximum delay
     - 0
   * - Worst setup slack at WC and at BC, recovery of the reset pins included
     - 0 ps or more
   * - Worst hold slack at WC and at BC, removal of the reset pins included
     - 0 ps or more

The floorplan turns the recovery and removal checks off until the reset
tree is built, and the constraints that the flow writes for every later
stage keep them off, so the sign-off script turns them on again. A net whose
metal misses one of its pins still has a wire, so the opens are counted by a
separate check of the routed metal.

The gate-level step runs two testbenches with the kit's TT cell models and
the macro models. The reset testbench ``syn/gate/ia_gate_reset_tb.sv``
starts the synthesized and the routed netlist from unknown flops and macro
contents, with every input known. It fails unless:

- every valid, ready and credit output, ``host_link_ready_o``, PREADY and
  the interrupt are low while ``rst_ni`` is low, and every such output is
  known in every cycle after its release,
- a read of STATUS over APB shows INIT_DONE set within SetsPerSlice/8 + 16
  cycles of the release (48 cycles), with no PSLVERR,
- every client port takes a one-beat read of line 0 within the same bound,
- ``host_link_ready_o`` is high after init, and the block has given exactly
  its initial credits (8 HREQ, 8 HWB, 8 HRSP and 16 HDAT pulses).

The C++ top-level testbench is also built on the synthesized netlist,
through a wrapper that gives the block the ports of the top with its memory
port on memory port 0, and runs ``trial_smoke`` seed 1, which must print
its pass line.

Port timing
^^^^^^^^^^^

In the chip a neighbour of the block sits on the same balanced clock tree
and sees about the same insertion delay at every corner. Every input and
output delay therefore counts from the arrival of ``clk_i`` at one flop of
the block (``-reference_pin`` on the second stage of the reset
synchronizer), and each port keeps its own minimum and maximum delay. Before
the tree is built the clock is ideal and the reference sees the plain edge.
After it, the reference follows the tree at WC and at BC alike, which a
virtual clock with one fixed latency cannot do. The last layout with such a
virtual clock (925 ps) missed output hold by 104.3 ps at WC and 452.3 ps at
BC. Register-to-register paths are timed on ``clk_i`` alone and are not
eased. Synthesis reads the reference as the clock at that flop, which is the
same budget, and a unit synthesized alone puts its ports on a virtual clock
counted from the edge at its registers.

Equivalence
^^^^^^^^^^^

The block is too large for one proof, so each unit is proved against the
RTL in a run of its own, on the synthesized and on the routed netlist. A
unit of the top is proved inside the top, whose RTL is the reference with
the other kept modules as black boxes, and the same modules are boxed in a
copy of the netlist. A part of the front end is proved alone, once for each
set of parameters that synthesis builds it with, and its kept submodules
are boxed. A last run takes the whole block with no box. Only a proof
counts as a pass. An undecided run fails.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Unit
     - Reference and candidate
     - Boxed
   * - glue
     - top module with the reset synchronizer and the ties of the slices
       left out
     - front end, slice, host port, configuration unit and quota unit
   * - fe
     - top module with the client front end
     - port engines, crossbar and the other four units of the top
   * - slice
     - top module with the placed slice and its macros
     - the other four units of the top
   * - host
     - top module with the host port
     - the other four units of the top
   * - cfg
     - top module with the configuration unit and its counter macros
     - the other four units of the top
   * - quota
     - top module with the quota unit
     - the other four units of the top
   * - fe_port
     - port engine, one run for each port
     - read side and write side
   * - fe_rd
     - read side, one run for each port
     - reorder buffer
   * - fe_wr
     - write side, one run for each port
     - none
   * - fe_rob
     - reorder buffer, one run for each set of parameters (one in this
       synthesis)
     - none
   * - fe_xbar
     - crossbar
     - none
   * - block
     - the whole top, with the stages of synthesis as hints
     - none

Where the reference holds an x that the RTL leaves open, the job lets the
netlist take any value there, and the checker's pass line says so. The
references of the slice and the block name four (among them the read index
of the pool output stage's waiter lists), and that of the configuration
unit one constant. Elsewhere the netlist must agree with every value of an
x.

The floorplan starts by removing logic without a load. An input of a kept
module that nothing inside the module reads leaves its driver without a
load, so the removal took the driver out, and the checker refuses a net
without a source that it compares at a box pin (``candidate-undriven-net``,
exit 3). Before the floorplan, a hook of the layout's settings
(``syn/pnr/floorplan_pre.tcl``) therefore marks every net that reaches only
unread inputs of kept modules ``dont_touch``, which keeps its driver. The
nets have no sink, so nothing is timed or buffered on them.

Results of this state
^^^^^^^^^^^^^^^^^^^^^

The front end's 104 macros are placed by ``syn/pnr/fe_macros.tcl`` (a
``MACRO_PLACEMENT_TCL`` script) in a column of one tile per client port
beside the pins, each bank's pin edge facing a street shared with its pair.
The script finds them whether the port engines and read sides are kept
modules or flattened. The slice's 110 macros and the configuration unit's
20 counter macros (ten of 64x28 and ten of 64x20) are fenced into the left
560 um of the 860 x 780 um die and placed by the macro placer. The pins
sit on the right edge and on the top and bottom edges from x = 590 um.
From the clock tree on, ``syn/pnr/cts_pre.tcl`` turns the recovery and
removal checks on, so the repairs time and mend the release of the reset.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Measure (``make pnr``)
     - Result
   * - Synthesized trial block (step synth)
     - 382,778 cells, 40,456 registers; the synthesis estimate of the
       layout misses 360 MHz by 1 ps, on paths into the pins of kept
       units, which the layout buffers
   * - Floorplan hook
     - 370 nets that reach only unread inputs of kept modules marked
       ``dont_touch``
   * - Cells of the layout
     - 561,729 standard cells before fill, 92,102 of them tap cells, and
       234 macros, 42% utilization
   * - Global routing
     - 31,031 tracks over the derated capacity before the repair of
       timing
   * - Detailed routing and sign-off script
     - 0 unrouted of 505,196 signal nets, 0 router DRC violations, 0 opens
       and dead ends of the routed metal, every port with a minimum and a
       maximum delay; verdict "sign-off met"
   * - Setup slack with extracted parasitics, recovery included
     - +141.3 ps at WC, +933.8 ps at BC
   * - Hold slack with extracted parasitics, removal included
     - +10.6 ps at WC, +8.5 ps at BC
   * - Reset check from X (step gatesim)
     - passes on the synthesized and on the routed netlist, INIT_DONE read
       35 cycles after reset
   * - ``trial_smoke`` seed 1 on the synthesized netlist (step gatesim)
     - passes in 1,239 cycles, after a build of 16 s
   * - Equivalence of the synthesized netlist
     - all 33 jobs proved: fe_rob 2 s, fe_rd 2 to 4 s for each of the 8
       ports, fe_wr 5 to 6 s, fe_port 1 to 2 s, fe_xbar 4 s, fe 1 s,
       slice 150 s, host 1 s, cfg 4 s, quota 1 s, glue 1 s, and the block
       in 147 s (9.9 GB)
   * - Equivalence of the routed netlist
     - block proved in 189 s (10.0 GB); the six jobs of the top refused
       (exit 3, a net without a source that is compared) and the 26 jobs
       of the front end's parts without a reference, so the step fails

Every step ran in one ``make pnr`` on four threads, which took 32.4
minutes: 45 s of synthesis, 18 minutes of layout (placement 4, clock tree
2.5, global routing 4 and detailed routing 3), under a minute of sign-off
script, about 10 minutes of equivalence and 3 minutes of gate-level runs.
The peak was 9.6 GB in detailed routing and 10.0 GB in the routed block's
equivalence job. The layout before this one was run in parts, with the
stages from the clock tree on run again from an earlier placement.

The routed netlist is proved equal to the RTL as a whole, but not unit by
unit. The layout's later steps give every kept module ports that the RTL
lacks (clock tree and repair nets), so the wrapper of a front-end part,
which connects every port of the netlist module, has no reference, and they
leave nets without a source at the pins of the units of the top, which the
checker refuses where it compares them. In the synthesized netlist the
slice reads all 64 quota flag bits, and in an earlier routed netlist
nothing inside the slice read 20 of them after the repairs, so the quota
unit's outputs for those bits were unconnected.

Three layouts tried to keep the modules' ports with ``set_opt_config
-keep_module_ports 1 -share_modules 1`` set before the floorplan:

- On the 860 x 780 um die, the absent slices' outputs first came from tie
  cells, which the layout neither splits across a kept port nor buffers.
  Four ties held 1,852 to 14,876 pins, and global routing stayed over
  535,000 tracks over capacity after the repair. With those outputs driven
  from a register that holds zero (and synthesis keeping constant
  registers), the first routes were 1.5 million tracks over capacity and
  the iterations still over 52,000 when the run was stopped.
- On a 920 x 840 um die with a placement density of 0.55, the layout
  routed (23,495 tracks over after global routing, 0 unrouted of 539,240
  nets, 0 opens) and met setup (+100.0 ps at WC, +1,145.0 ps at BC) and
  hold at WC (+5.4 ps), but missed hold at BC by 0.7 ps (TNS -3.9 ps) on
  port 5's write data inputs. The wrappers of the front end's parts could
  be written there: the reorder buffer's job and six of the eight write
  sides' jobs passed on the routed netlist. The other jobs were refused
  for outputs of kept modules that nothing outside reads, whose drivers the
  removal of dead logic took out.
- The same die with the hook extended to unread outputs (2,299 nets) and a
  hold repair margin of 20 ps missed setup after global routing (-75.1 ps
  at the end of its repair, on a reorder buffer's hold register of port 7)
  and was stopped in detailed routing.

The trial block before this one held the client front end and one slice,
with the queue table, the slice settings and the quota flags as inputs, so
the host port, the configuration unit and the quota unit were never laid
out. It met sign-off too, without recovery timed, but its synthesis kept
only the front end and the slice, so the five front-end unit jobs could
not pass, and the checker refused every routed job with boxes.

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

``make formal`` runs SymbiYosys on ten harnesses and is part of CI. Nine
proofs are unbounded, seven with the abc pdr engine and two (the pool
allocator and the host holds) by k-induction with the bitwuzla solver. The
read side of a client port is checked by bounded model checking with abc
bmc3 to a depth of 10 cycles, the first in reset. Each harness is a module of its own in ``dv/formal``.
All ten took 100 to 106 s of wall time in two runs of ``make formal`` on
the shared eight-core machine, each proof on one core. The five added for
the directory engine and holds, the retry queue and the client port's read
side took 87 s of the last run.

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
   * - ia_dir_engine
     - Exclusive ownership on one line with three host agents: no GO_E
       while another agent keeps a copy, no GO while a lock or a
       back-invalidate is open, no back-invalidate to the requester or to
       an agent whose grant is on its way, at most one open
       back-invalidate per agent and line
     - proof, unbounded
     - ``ia_dir_engine_props.sv``
   * - ia_dir_hold
     - Each back-invalidate decided is sent once, to its agent, for its
       line and of its kind, and nothing else is offered. The watch of a
       line is set exactly while the line has a hold other than a held
       victim or an end not yet announced (Entries 2)
     - proof, unbounded
     - ``ia_dir_hold_props.sv``
   * - ia_retry_queue
     - The offered head is the oldest woken request of the turn's line when
       one is woken, else the oldest woken request, unchanged, woken
       exactly when its event comes. The oldest waiting request is offered
       within 16 cycles (2^(TimerBits+1)) without a woken request of the
       turn's line, event or not. turn_busy_o is set exactly when a request
       of the turn's line is woken or in flight, and turn_asleep_o exactly
       when one waits for a release of its line or a write of its set.
       Slots are neither lost nor handed out twice (Entries 4, TimerBits 3)
     - proof, unbounded
     - ``ia_retry_queue_props.sv``
   * - ia_fe_rob
     - A beat read back is the half last written to its slot, including a
       half held back for a cycle
     - proof, unbounded
     - ``ia_fe_rob_props.sv``
   * - ia_fe_rd
     - R beats leave in AR order with their ID and LAST on beat len+1, each
       from the half its address gives. Two tracked lines leave whole, in
       their own burst, in request order and before their burst ends
     - bounded, depth 10
     - ``ia_fe_rd_props.sv``

Each property is also written as concurrent SVA in the same harness, and the
``props`` line of the unit suite runs every harness in the simulator with
random stimulus. The formal form is an immediate assertion on one
expression, checked in the cycle it describes. In the simulator the
testbench keeps to the assumptions of each harness, and it ends with an
error when a harness saw too little traffic.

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

Directory engine and holds
~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine decides one pass at a time and holds no state, so the harness
keeps the state of one line as the slice pipeline commits it: the tag
entry's resident bit, sharers, owner flag and dirty bit, and the line's host
hold. Beside it sit three host agents that follow the agent rules of the
specification. Each agent holds I, S, E or M, has at most one request or
writeback outstanding, answers a back-invalidate at once unless its
writeback is still open, may drop a clean copy silently and may dirty an E
copy. In each cycle the environment picks one agent action and one pass
(host request, writeback, answer or GOAck, client read, client write or
eviction). A choice the rules do not allow is no action at all, so the
harness needs no assumption beyond the first cycle's reset. The harness
counts an agent as keeping a copy from the moment its GO is decided, and a
back-invalidate as open from its decision until the pass that takes its
answer.

Two restrictions come from the slice around the engine. An eviction is
picked only for a resident line with no host hold and no client lock, and
it is given neither, as the replacement and the slice's eviction engine do.
It is a pass of the engine only when the line has sharers, as in the slice,
and a line without sharers leaves the tag row without one.
A client fill of the line happens only while no host hold is open, because
the address of a held victim stays locked. The client lock itself is free
in every cycle.

The harness leaves out the timing of the pipeline (a pass and its effect
are one step, and messages are delivered when decided, so no
back-invalidate is ever unsent), decisions that are
not committed because a queue is full (they are replayed unchanged, which
is the same as no pass), the loss of a tag entry to an uncorrectable error,
which drops directory information by design, and every agent beyond the
third. The proof took 3 to 4 s in ``make formal``, and 12 s in its last
run beside other jobs.

The decision only records which back-invalidates are owed. They are sent
later, one a cycle, by the sender in ``ia_dir_hold``, which is proved on
its own with two entries and all eight agents. The harness keeps, per
entry, the line, the hold and the back-invalidates owed. It opens an entry
only where the slice would (a free entry, a lock, a line without an entry
of its own), takes an answer only from an agent whose back-invalidate was
sent, and grants or ends a hold only once every answer is in. Every
message offered and every message sent must be owed by the live entry of
its line, with its kind, and a message sent is no longer owed. The
back-invalidates of a live entry that the engine reads as unsent must be
exactly those the model still owes, because the engine logs and drops an
answer to any of them. The proof
is by k-induction of depth 8, with the model's agreement with the entries
as a helping invariant. The depth is set so that the base case, rather
than a failed induction step, shows each test bug below.

The watch port tells the turn of the clients whether its line is held. For
it the model also keeps each entry's way and whether the entry's release
is still to be announced. An end sets that flag, and so does the last
answer to a request's snoop hold, and the announcement clears it, lowest
entry first. The watch output must be set exactly when an entry of the
watched set and of a watched way has a live hold that is not a held
victim, or an end that is not yet announced. The watched set and ways are
free in every cycle of the proof. The ``props`` simulation ties them to
zero, as it does the lookup inputs, so there the watch property only sees
a line with no way watched, and the proof alone checks the port.

The lookup, the GO message and the line that the release announcement
carries are not checked. An answer that comes before its back-invalidate
was sent is checked at the top level by host_early_answer. The proof took
4 s in ``make formal``, and 10 s with the unsent-read property in a run
beside other jobs. With the watch property it took 8 s in the last run of
``make formal``, two jobs at a time.

Retry queue
~~~~~~~~~~~

The harness runs the queue at Entries 4, SetBits 2 and TimerBits 3 beside a
reference that keeps each slot as free, in flight, waiting or woken, with
its age as a rank and its request. The reference wakes a waiting slot on
the events it asked for, on the end of the slot it waits behind, or on the
second tick of the stale timer, and wakes a failing pass at once when its
event already came while it was in flight. The pipeline's side is kept by
passing on only allocations into a free slot, takes of an offered head and
outcomes of passes in flight. Releases, pool frees, row writes and the
outcome of every pass are free. The passes of the real pipeline end within
three cycles and keep same-line order, which the harness does not need.

The reference also marks the slots of the turn's line. A slot is marked in
a cycle when, in the cycle before, it was in use, the turn input was set,
and the set and tag of its line were those of the turn. The turn input, set
and tag are free in every cycle. When a marked slot is woken, the offered
head must be the oldest woken marked slot, and otherwise the oldest woken
slot. turn_busy_o must be set exactly when a marked slot is woken or in
flight. turn_asleep_o (property ``TurnAsleepExact``) must be set in the
same cycle exactly when a slot in use whose line has the turn's set and
tag waits for a release of its line or a write of its set, whether or not
the turn input is set, and a cover shows it set with the turn input low.

With free turns the oldest request can wait without bound, because the
turn's line goes first for as long as its slots keep being woken. The wait
bound therefore counts only the cycles in which no marked slot is woken,
and the oldest request may be passed in the others. We chose this over an
assumption that the turn ends, because the queue's input gives no such
bound: the turn's count is loaded again whenever its line is held. The
bound is still exact, since with 15 cycles the proof fails. In three runs
of the job alone (``dv/formal/ia_retry_queue.sby``, as ``make formal`` runs
it) the unbounded proof took 22 to 31 s on the shared machine. The earlier
harness, without the turn, took 39 to 57 s in ``make formal``. With
TurnAsleepExact the unbounded proof took 25 s in its last run.

The ``props`` simulation moves the turn about every 16 cycles, three times
in four onto the line of a slot in use, over six lines in four sets. In
seed 1 a request of the turn's line was replayed ahead of the woken oldest
request 248 times, and the testbench fails a run with fewer than 100.

The unit testbench (``retry_queue`` in ``dv/suite.txt``) runs the queue at
its design size of 16 entries beside a slot model with the same marks and
head rule, and checks turn_busy_o in every cycle. A directed case puts two
requests in the queue, an older one of one line and a younger one of
another line in the same set, whose tag the turn names. While the younger
one waits for its line, the older one is offered and turn_busy_o is low.
Once both are woken the younger one must be offered first. turn_busy_o
must stay high through its two cycles in flight, drop after its success
and rise again when the turn moves to the older one's line. The random part
moves the turn too. The run counts the cycles in which the turn's line went
ahead of an older woken request (1,021 in seed 1) and fails if there are
none. On copies of the RTL in
which the head ignores the marks, turn_busy_o leaves out requests in
flight, or the compare leaves out the tag, the test failed in the directed
case.

The slot model also keeps the event that each waiting request waits for,
and the testbench compares turn_asleep_o with it in every cycle. In the
directed case it must be high while the younger request sleeps on its
line and low once that request is woken. The random part must reach the
output high for a request asleep on a line wake, for one asleep on a set
wake alone and while no turn runs, and low while a request of the line
waits for another event only, or the run fails. Seed 1 gave 4,587, 2,601,
1,738 and 5,219 cycles of these. In probes outside the suite, on seven
copies of the RTL that left out the set wake or the line wake, counted
requests in flight, woken requests or free slots as asleep, gated the
output with the turn input or took the registered marks for the compare,
the test failed on its check of turn_asleep_o in each, and the proof
failed on TurnAsleepExact in the six of them that it was run on (all but
free slots, which ``dv/formal/bugs.sh`` holds).

Read side of a client port
~~~~~~~~~~~~~~~~~~~~~~~~~~

The reorder buffer's storage is proved alone. A tracked slot and half must
read back the bit last written there. The harness assumes what the read
side guarantees: a line is never refused in both halves, a read keeps off
the bank of a held half, and a slot is never read in the cycle its line is
written, since a slot is read only while present and written only while
absent. The proof took 12 s in ``make formal``.

The whole read side (burst queue, splitter, reorder slots, buffer and R
stream) is checked by bounded model checking to 10 cycles from reset, the
first in reset, at the design's sizes (64 slots, a 64-entry burst queue).
Within the bound a burst enters the queue macro in cycle 3, the first R
beat leaves in cycle 5, and a burst of two lines ends in cycle 6, with its
two lines tracked. AR
follows AXI4 and the bursts the specification allows (INCR of 1 to 256
beats, WRAP of 2, 4, 8 or 16 beats aligned to their size, FIXED of up to 16
beats, sizes of 1 to 32 bytes), and stays unchanged until taken. The
crossbar answers each line request once, in any order, and offers a refused
answer again later. Initialization ends once. Two line requests are
tracked, and their answers carry a mark. Every answer carries its half in
bit 0 of each half.

Two cut points keep the check small. The buffer's SECDED coders are
replaced by a pass-through, and the RAM wrapper by a behavioural RAM with
its read timing, which keeps only the low three bits of words wider than
64 bits. The rest of the data is zero, because no control decision reads
it. ECC is checked by the secded and ram unit testbenches and by the
front-end testbench.

The check is bounded because the solvers' time grows about threefold with
each cycle past the eighth. A depth of 11 took 5 minutes. The bound leaves
out the wrap of the 64-slot ring, bursts longer than a few beats, and every
state that needs more than 10 cycles. A stall is not seen by a bounded
safety check at all, so the harness does not claim that a beat is never
lost, only that no beat is skipped, repeated or misplaced before the bound.
The concurrent form of the same properties runs in the ``props``
simulation over 20,000 cycles and about 1,900 bursts, with 100 or more
pairs of tracked lines. There the stall among the test bugs below was
caught by the RTL's own FreeInRingOrder assertion, and the testbench also
fails a run with too few bursts. The check took 23 to 28 s in ``make
formal``.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

``bash dv/formal/bugs.sh BUILD_FOLDER [JOB]`` applies each deliberate test
bug to a copy of one RTL file, runs the job's proof on the copy and
expects it to fail. The tree is not changed. It also checks that the
covers of the unbounded harnesses are reached, by a bounded cover run of
each. The script is not part of CI. The table gives the last run. The
retry queue's part (its cover run and eight copies) last ran with
TurnAsleepExact in the harness and gave 9 of 9 as expected in 55 s.

.. list-table:: Deliberate test bugs of the formal proofs
   :header-rows: 1
   :widths: 16 54 30

   * - Proof
     - Change in the copy
     - Outcome
   * - ia_dir_engine
     - ``ia_dir_engine.sv``: a snooped request is granted before its answers
       are taken (``req_waits`` ignores ``bi_out``)
     - Fails in 2 s (OneSnoopPerAgent)
   * - ia_dir_engine
     - A RdOwn sends BISnpInv to every sharer, its requester included
     - Fails in 4 s (RequesterNotSnooped)
   * - ia_dir_engine
     - A client write ignores the host hold of its line
     - Fails in 2 s (RequesterNotSnooped, which also forbids a
       back-invalidate to an agent whose grant is on its way)
   * - ia_dir_engine
     - A RdOwn leaves the owner out of its invalidation
     - Fails in 3 s (ExclusiveGrant)
   * - ia_dir_hold
     - ``ia_dir_hold.sv``: a back-invalidate sent is not struck from its
       entry
     - Fails in the base case in 3 s, on ModelMatches, the helping invariant,
       before the second send reaches the pins
   * - ia_dir_hold
     - The next pick does not leave out the message on offer
     - Fails in the base case in 2 s (OfferOwed and ModelMatches)
   * - ia_dir_hold
     - The message carries the line of the next pick
     - Fails in the base case in 3 s (OfferOwed)
   * - ia_dir_hold
     - The engine is told of no back-invalidate still to send
       (``rd_unsent_o`` tied to zero)
     - Fails in the base case in 1 s (UnsentRead)
   * - ia_dir_hold
     - The watch lets an ended hold go before its release is announced
     - Fails in the base case in 2 s (WatchExact). The harness without
       that property proves the copy
   * - ia_retry_queue
     - ``ia_retry_queue.sv``: a waiting entry is never woken by the stale
       timer
     - Fails in 16 s (HeadExact)
   * - ia_retry_queue
     - A replayed entry stays offered while its pass is in flight
     - Fails in 2 s (HeadExact)
   * - ia_retry_queue
     - The youngest woken entry is offered first
     - Fails in 3 s (HeadExact)
   * - ia_retry_queue
     - The head ignores the turn's line
     - Fails in 4 s (HeadExact)
   * - ia_retry_queue
     - turn_busy_o leaves out the entries of the line in flight
     - Fails in 2 s (TurnBusyExact)
   * - ia_retry_queue
     - Entries of the turn's set are marked whatever their tag
     - Fails in 2 s (TurnBusyExact)
   * - ia_retry_queue
     - Free slots are marked by the line they last held, in the compare
       that feeds both the marks and turn_asleep_o
     - Fails in 1 s (TurnBusyExact)
   * - ia_retry_queue
     - Not a bug: the harness's wait bound one cycle shorter (15)
     - Fails in 24 s (OldestBounded), so the bound of 16 is exact
   * - ia_fe_rob
     - ``ia_fe_rob.sv``: a held half is written at the address of the line
       arriving in that cycle
     - Fails in 3 s (ReadBack)
   * - ia_fe_rob
     - The held half keeps the data of the other half
     - Fails in 2 s (ReadBack)
   * - ia_fe_rob
     - A half whose bank is busy is written anyway
     - Fails in 2 s (ReadBack)
   * - ia_fe_rd
     - ``ia_fe_rd.sv``: LAST is sent one beat early
     - Fails within the bound (11 s)
   * - ia_fe_rd
     - The R stream skips a line of its burst
     - Fails within the bound (11 s)
   * - ia_fe_rd
     - Beats are read from the half that address bit 4 gives
     - Fails within the bound (8 s)
   * - ia_fe_rd
     - A burst read back from the queue macro is replaced by the AR of that
       cycle
     - Fails within the bound (9 s)
   * - ia_fe_rd, in the simulator
     - Every burst starts its R stream at slot 0, so the port stalls
     - Passes the bounded check, as a stall must. The ``props`` simulation
       fails on the RTL's FreeInRingOrder assertion

A run stops at the first failed property, which the table names. abc
bmc3 does not name it, so the read side's rows give none. The cover runs reached every cover of
the directory engine within 24 cycles, of the holds within 12, of the
retry queue within 16 (a full queue whose oldest entry still waits while a
younger one is woken, and a younger entry of the turn's line woken beside
the woken oldest entry of another line), of the reorder buffer within 12 (a read of the
tracked beat while a half is held) and of the read side within 10. The
simulation test bug runs only when ``SIM_RUN`` names the simulator command,
as the Makefile sets it, and the script counts it as missed otherwise. The
whole script took 3 minutes. The rows of ia_dir_hold come from a later run
of that job alone, after the watch property was added, in which its cover
run also reached the two covers of the watch (a line held only by an end
not yet announced, and a watched held victim) within 12 cycles. The rows of
ia_retry_queue come from a run of that job alone after the turn's
properties were added, which took 62 s.

Protocol models
---------------

``make model`` checks the host protocol and the slice pipeline with two
Murphi models and rumur, and the sharing of a slice's tracker entries with a
third, outside CI. The models, their properties, what they leave out and
every run are described in ``dv/model/README.rst``. Every default run must
finish within five minutes on a two-core machine. The script therefore runs
one checker thread and stops a run at 300 s, and each run is kept to well
under 150 s of one core, so that it stays under five minutes on a loaded
machine. Translating and compiling a model takes another 25 to 35 s.

The runs were cut as follows, and the list says what each cut leaves out.

- In ``host.m`` an agent drops an S or E line silently only in a step in
  which the slice can see it, that is when it answers a BISnpData or sends a
  request. This leaves nothing out, because an agent that has dropped acts
  as one that has not until then and every property holds for it at least
  as easily. Memory of a line that is dirty in the way or the victim record,
  the data of a clean victim and the request kind of a granted entry are
  left undefined, which merges states that no later step tells apart.
- The maintenance runs of ``host.m`` keep one host or NIC operation
  outstanding besides the walker (``MAX_OUT=1``). An operation therefore
  never meets two of them at once, and the walker lock and the host claim,
  which needs a host request and a NIC access outstanding, are not checked
  together. ``host MAINT_OP=1`` with two outstanding checks them together
  and found no error in 3,703,616 states, but took 296 s of search, so it
  is run by hand and only for CLEAN. One more run keeps two
  host operations outstanding during a CLEAN but no NIC access
  (``NIC_OPS=false``). INVAL and CLEAN_INV are not run in this way.
- The default ``pipe`` runs send no CleanEvict (``CLEAN_EVICT=false``). They
  still drop S and E lines silently and write back a stored line with
  DirtyEvict. Left out are a writeback from a shared copy, which removes one
  sharer of a line that other agents keep, and a clean writeback that meets
  a held victim with other sharers. ``host.m`` keeps CleanEvict in every run,
  and ``pipe CLEAN_EVICT=true`` makes the full run by hand (4,438,793 states,
  218 s to 322 s with one thread under load).
- ``pipe AT_MAX=true`` keeps one operation outstanding, because with two it
  was stopped at 480 s without an error.

``host.m`` now has the walker lock and the host claim of the slice
(Maintenance operations, Replacement), and ``trk.m`` the rule that a walker
write-back or host allocation that finds no tracker entry is owed the next
one. Each rule can be switched off with a model constant. The models count
the transactions that take a way while the walker or a host miss waits for
it, and the client passes that take the entry or the turn of a waiting
walker or host pass. Two such transactions fail the run, because each can
be followed by another in the same way. With each rule off the run stops on
its wait check within 500 states, and with the rules on no run finds a wait,
a deadlock or an ownership or data error. The traces with the rules off are
a stream of client writes to the walker's line, client stashes and reads
that take the only way ahead of a host miss, and client misses that take
every freed entry ahead of a host allocation. The owed pass must not be
stopped by the client withhold: with ``OWED_WITHHOLD=true`` the model
deadlocks after 158 states, with a client pass that withholds waiting for
the owed pass and the owed pass waiting for the withholder.

With ``HIT_WAIT=true`` the model counts the same way for a host request that
hits a line locked by client transactions, from the pass at which the
request claims the line's way. With the claim honoured (``HIT_CLAIM``, on by
default) it finds no error in 551,847 states with the turn (353,061
without it). With ``HIT_CLAIM=false`` it stops after 375 states (359
without the turn) with client writes to the line following one another,
the wait that the design had before the claim.

The turn of the clients (``TURN``, on by default) is a fix of a starvation
of client accesses, which no model run can show: the model has no NIC
access that waits, and a wait that other steps keep going around is not a
deadlock. ``host.m`` takes every start of a host request that had claimed
its line as one that held a NIC access back, and then lets no host request
claim and no request of the line start until a NIC access of the line is
accepted, the way changes or a step finds the line free, which stands for
the turn's count. With the turn the runs check that the rule breaks no
invariant, adds no deadlock and keeps the host request's count of late
NIC transactions (with ``HIT_WAIT=true``), and the two runs that must stop
still stop. The client's bound of the specification is checked only by the
top-level test host_claim_turn. Each trace is kept
as a case file
(``model_walker_lock``, ``model_host_claim``, ``model_host_hit_wait`` and
``model_tracker_owed``), and each is replayed by a top-level test
(host_case_walker_lock, host_case_host_claim, host_case_hit_wait and
host_case_tracker_owed, see Host coherence tests).

We ran every default run separately with ``MODEL_THREADS=1`` under
``taskset -c 2-7`` and ``/usr/bin/time``, while other jobs kept the load
average between 17 and 26. The processor time includes the translation and
compilation. The runs marked "must stop" pass when they stop on the wait
check. The ``host`` rows were measured again with the turn of the clients,
in one run of the whole default list under ``taskset -c 2-7`` with
``MODEL_THREADS=1`` (829 s of wall time and 651 s of user time for all 16
runs), so their search times are those that ``run.sh`` reports and their
processor times were not taken one by one. The turn adds its flag to the
state, which raises the state counts. With ``TURN=false`` the ``host`` and
``host HIT_WAIT=true`` runs give the 353,061 states of before. The ``pipe``
and ``trk`` rows are from earlier runs, and the run with the turn gave the
same states for them. The run used ``-t 1500`` because ``host MAINT_OP=1
NIC_OPS=false`` once ran past the 300 s limit of ``run.sh`` under load. It
took 72 s this time.

.. list-table::
   :header-rows: 1
   :widths: 34 12 12 10 10 22

   * - Run
     - States
     - Rules fired
     - Search
     - Processor
     - Verdict
   * - ``host``
     - 551,847
     - 2,001,674
     - 22 s
     - not taken
     - No error
   * - ``host HOST_CLAIM=false``
     - 398
     - 959
     - 1 s
     - not taken
     - Must stop: stopped on the host request wait
   * - ``host HIT_WAIT=true``
     - 551,847
     - 2,001,674
     - 23 s
     - not taken
     - No error
   * - ``host HIT_WAIT=true HIT_CLAIM=false``
     - 375
     - 902
     - 0 s
     - not taken
     - Must stop: stopped on the wait of a host request that hits
   * - ``host MAINT_OP=1 MAX_OUT=1`` (CLEAN)
     - 1,148,052
     - 3,763,813
     - 73 s
     - not taken
     - No error
   * - ``host MAINT_OP=2 MAX_OUT=1`` (INVAL)
     - 1,325,861
     - 4,532,296
     - 64 s
     - not taken
     - No error
   * - ``host MAINT_OP=3 MAX_OUT=1`` (CLEAN_INV)
     - 1,325,861
     - 4,304,734
     - 98 s
     - not taken
     - No error
   * - ``host MAINT_OP=1 NIC_OPS=false``
     - 2,093,256
     - 8,363,973
     - 72 s
     - not taken
     - No error
   * - ``host MAINT_OP=1 MAX_OUT=1 WALK_LOCK=false``
     - 495
     - 1,330
     - 0 s
     - not taken
     - Must stop: stopped on the walker wait
   * - ``host AT_MAX=true``
     - 1,103,694
     - 5,107,042
     - 59 s
     - not taken
     - No error
   * - ``pipe``
     - 1,520,818
     - 3,942,059
     - 81 s
     - 106 s
     - No error
   * - ``pipe AT_MAX=true MAX_OUT=1``
     - 130,944
     - 419,894
     - 9 s
     - 40 s
     - No error
   * - ``trk``
     - 124
     - 590
     - 0 s
     - 2 s
     - No error
   * - ``trk TRK_OWED=false``
     - 82
     - 243
     - 1 s
     - 2 s
     - Must stop: stopped on the entry wait
   * - ``trk OWED_WITHHOLD=true``
     - 158
     - 656
     - 0 s
     - 2 s
     - Must stop: deadlock

The processor time is what a run needs on an idle core, and the largest is
115 s (``host MAINT_OP=1 NIC_OPS=false``). The whole ``make model`` took
785 s (575 s of processor time) at a load average of 21 to 23, with every
run as wanted and exit status 0, and none of its searches took longer than
103 s. ``host AT_MAX=true`` runs with two operations outstanding again.
With one it explores 102,692 states in 6 s (32 s of processor time).
The runs before the cut, on the models as they were before the walker lock
and the host claim were added and with the same thread count and machine
load, were:

.. list-table::
   :header-rows: 1
   :widths: 34 12 12 10 10 22

   * - Run
     - States
     - Rules fired
     - Search
     - Processor
     - Verdict
   * - ``host``
     - 1,533,921
     - 6,396,971
     - 76 s
     - 99 s
     - No error
   * - ``host MAINT_OP=1 MAX_OUT=1`` (CLEAN)
     - 2,260,076
     - 8,611,141
     - 126 s
     - 134 s
     - No error
   * - ``host MAINT_OP=2 MAX_OUT=1`` (INVAL)
     - 2,721,974
     - 10,663,049
     - 176 s
     - 158 s
     - No error
   * - ``host MAINT_OP=3 MAX_OUT=1`` (CLEAN_INV)
     - 2,721,974
     - 10,417,752
     - 185 s
     - 157 s
     - No error
   * - ``host AT_MAX=true MAX_OUT=1``
     - 598,346
     - 2,768,482
     - 48 s
     - 61 s
     - No error
   * - ``pipe``
     - 1,520,818
     - 3,942,059
     - 93 s
     - 103 s
     - No error
   * - ``pipe AT_MAX=true MAX_OUT=1``
     - 130,944
     - 419,894
     - 9 s
     - 42 s
     - No error

The first maintenance run found that a host RdOwn ordered after the start of
a CLEAN can be granted after the walker has passed its line, so the
requester owns the line when DONE is set, which the specification then
forbade. The specification now allows it (Maintenance operations), and the
model checks the rule as amended. Its case file is ``model_clean_rdown``,
replayed by host_case_clean_rdown.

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
35 minutes. M027 and M055 were run later, one at a time, with a load
average between 20 and 30.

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
     - 47 s, 234 s
     - proved (abc pdr, every other register cut)
   * - M030
     - reset value of ``b_wait_q`` in the data array
     - 1294 s
     - proved (abc pdr)
   * - M055
     - way loop of the stash engine one way long
     - 15 s
     - proved (eqy)

Seven rows are proved and none is a known survivor. The proof of M027 on the
whole memory interface stopped at its 35-minute limit once the error
gatherer had joined the module. It now cuts every register with a reset
except the mutated flag, and the mutant reads the design's fill-valid flag
while the miter compares the two, which leaves the copies different only
where the flag is read. These cuts can only make the proof fail where the
module has no difference, so the proof still covers the whole module from
reset with its neighbours cut at their ports. Before the proofs could run,
the scripts had to follow three changes of the design: a new parameter of
``ia_ram``, the error gatherer inside the data array and the memory
interface, and a reader-order process in the memory interface that Yosys
reads as a combinational loop. Each is described in
``dv/mutants/eqy/README.rst``.

M048, the other survivor of the last run of ``make mutants``, is now killed
by the unit testbench ``maint_pass``, which checks the walker's per-set pass
rule pass by pass. One extra pass in a set is far inside every bound that a
top-level test can measure, so the rule is checked where the pass is
decided. The last draw added M055 to M059 for the stash engine, the
configuration counters, the walker sequencer, the directory engine and the
host store. Four are killed by their tests and M055 is proved. The rows per
part are given in ``dv/mutants/README.rst``. The last ``make mutants``, with
``MUTANT_JOBS=2`` and a row time limit of 1500 s on the loaded machine, ran
all 48 rows (28 in control logic) in 1116 s: 41 killed, 7 proved equivalent,
none surviving, waived, unbuilt or undecided.

The data array's queues, write entries and bank arbitration then moved to
``ia_data_sched.sv``, and the fill stage, victim rows and host beat row of
the memory interface to ``ia_pool_fill.sv``. Five rows moved with their
lines and keep their text: M019, M030 and M040 are now in
``ia_data_sched.sv`` and M027 and M039 in ``ia_pool_fill.sv``. The proof
scripts of M019, M020, M027 and M030 read the new files, and M027's probe is
bound into ``ia_pool_fill``, where its two flags now live. The five rows were
run again with ``dv/mutants/run_all.sh``, the script of ``make mutants``:
M039 and M040 are killed by their unit tests, and M019, M027 and M030
survive them and are proved equivalent. The proofs of M019, M020, M027 and
M030 were run again with ``dv/mutants/eqy/run.sh``, the script of ``make
mutant-proofs``, and all four passed (M019 in 723 s, M020 in 210 s, M027 in
79 s and M030 in 664 s, one at a time on the shared machine).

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
Verilator's line and user coverage, runs the reduced-build tests that
``dv/coverage_tests.tsv`` selects (see Test set), merges the results and
reports them per unit folder of ``rtl/``. A point is counted once per source
position, so the parameter variants of a module and the two builds share it.
``make ci`` starts it first, beside the other checks. It fails when, after the
exclusions below, fewer than 90% of the line points or fewer than 90% of the
branch points of ``rtl/`` are hit, when a cover point of
``dv/top/cover_points.list`` is not hit, and when a tool or a file is missing,
a line of the coverage data does not parse, a test that is not a known issue
fails, or a test writes no coverage file. SV cover properties are reported but
not judged. The build and the run each print their wall and processor time.
``make coverage-full`` adds the full-build tests and runs outside CI.

The script leaves the annotated sources, the points not hit
(``uncovered.txt``) and the excluded points (``excluded.txt``) in
``build/coverage``. ``COVERAGE_STAGE=report`` reads the data of the last run
again, for example after a change to the exclusions. ``COVERAGE_STAGE=resume``
keeps the models and the finished runs in the folder, runs only the tests
that have no result there and then reports, so that a run that was stopped
can be finished, or runs made in another folder on the same model can be
added.

Test set
~~~~~~~~

``make coverage`` runs a selection of the reduced-build tests, not the whole
list, so its figures are those of the points that the selected runs hit.
Every test of ``dv/top/tests.list`` still runs in ``make test``, where its
checks and its plan cover points count as before. ``dv/coverage_tests.tsv``
holds the selection. It has a row for each reduced-build test that has been
judged, marked ``run`` or ``skip`` with its reason, and is generated by
``dv/coverage_select.py`` through ``make coverage-select``.

The selection is a greedy set cover of the points that the runs of one
coverage folder hit:

- the line, branch and cover property points of ``rtl/``, excluded ones
  included, by source position as the report counts them;
- the plan cover points of ``dv/top/cover_points.list``.

The script takes the run that hits the most points not yet hit, the shorter
one on a tie, until every point is hit. It then drops each kept run, longest
first, whose points the other kept runs all hit. It also prints how many
runs are the only run to hit some point. Every cover must contain those
runs, so a selection of no more runs than that is the smallest there is.

``make coverage-select`` runs every reduced-build test under coverage
(``COVERAGE_SELECT=none``, into ``build/coverage-all``) and chooses from
that run. With ``COVERAGE_RUN=FOLDER`` it chooses within the runs of an
earlier coverage folder instead, such as the ``build/coverage`` of a CI run,
and keeps the rows of the tests that the folder did not run. Points move
between tests when tests or the RTL change, so the selection is made again
by this target whenever tests are added, changed or removed, and when the
figures of ``make coverage`` drop. Until then:

- A test added to ``dv/top/tests.list`` has no row. ``make coverage`` runs
  it and names it on the console, so a new test counts from its first run,
  and the next selection judges it.
- A row that names a test no longer in the list fails the run.

The harness counts more events than the plan lists, such as the burst type
and size classes and the ``host.case.*`` counters of the model cases (34
names in the last CI run). They are not points of the selection. A test whose
only points of its own are such counters is skipped, and ``make coverage``
no longer counts them. ``make test`` still does.

The selection in the tree was chosen with ``COVERAGE_RUN`` within the 76
runs of the last CI run, on the same sources. They hit 2,387
points (795 line, 1,389 branch and 71 cover property points, and 132 plan
cover points). 50 runs are each the only run to hit at least one of them,
and those 50 hit them all, so the greedy cover is also the smallest. It
kept 566,727 of the 1,418,693 simulated cycles and 2,429 of the 5,387 s of
run time of that run. Of the 26 runs left out, 14 hit no point that no
other run hits, whatever is counted: host_fixed_read_own,
maint_saturated_writes, cov_tag_lost_snooped, host_victims_tight seed 37,
host_at_max_claim_busy, the six host_hit_wait tests and the three
maint_load tests. The other 12 were the only runs to hit some harness
counters outside the plan: bursts (the burst type and size classes), the
seven model case tests (host_case_walker_lock, host_case_host_claim,
host_case_hit_wait, host_case_tracker_owed, host_case_clean_rdown,
host_hit_claim_eight and host_hit_claim_turns), checks_sharer_kept,
checks_stash_full_set, checks_occupancy_frozen and checks_victim_forward.
Keeping those counters too would take 62 runs and 4,700 s of the run time.
The 82 rows from earlier selections keep their skip
and were not judged again, because that needs a run of the whole list.
``COVERAGE_STAGE=report`` on the data of the 50 runs gave the figures of the
76, and the same points not hit and the same excluded points (see Coverage
step under CI time).

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.tsv`` names source lines whose points cannot be hit
by design or cannot be counted by the tool, and cover properties that only a
unit testbench reaches, each with its reason. A row gives the file, the lines
(a number, a range, a regular expression, or a block from one expression to
the next) and the reason, and every point on those lines leaves the figures.
The script prints the number of excluded points, and a row that names no
point fails the run, so that a stale row is noticed when the RTL moves. The
rows cover:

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
- The taken arms of three early returns in module functions of the crossbar
  (``rr_pick``, ``rr_next_mask``) and the data array's scheduler
  (``pick_second`` in ``ia_data_sched``).
  Verilator does not count such an arm. In a trial of ``rr_pick`` alone,
  built with the options of the coverage run, the arm read zero while the
  function returned from it in 175 of 257 calls, and the arm after it was
  counted.
- Cover properties that only a unit testbench reaches, where that
  testbench now fails without them: a half-full counter accumulator
  (``ia_cfg_tb``, whose largest-first flush adversary fills one to 24 and
  fails below 16) and a read and a write of one data array line queued
  behind each other (``tb_ia_data_array``, whose order test queues 150 of
  each and checks their data). At the top level the slices spread at most
  four events a cycle over the partitions, and ``cov_counter_busy`` saw at
  most 6 in one accumulator. A tracker keeps its line locked in the
  pipeline until the data array reports its write done, and writes a way
  only after its own victim read, so a read and a write of one set and way
  do not meet at the data array. That is an argument from the tracker and
  the pipeline, not a proof.
- The data array's cover of a port A read accepted without the hint
  (``ReadWithoutHint``). Since the bank of a hit is read on a hint from the
  S2 registers, the CI set has not reached it: the row stage hints every
  read it may issue, so a read comes without the hint only if the late
  decision reads where S2 did not foresee it. That is an observation of one
  run and the architecture, not a proof. ``tb_ia_data_array`` offers reads
  without the hint in its two random tests, counts them (828 to 892 a test
  with seeds 1 and 2) and fails without them.

Two rows for logic that could never run have left the table together with
that logic: the parity starvation of the client read side and the locked
and no-sharer arms of the directory engine's eviction decision (see
Removed dead logic). The table now has 15 rows. ``make coverage`` has not
been run since, so the figures below are those of the tree before.

Figures
~~~~~~~

The whole CI set takes about an hour of wall time under coverage with two
jobs, and the machine was shared with a load average of 20 to 29 on its
eight cores, so this tree was measured in parts, on reduced coverage
models built from the same sources with the options of ``make coverage``:

- The CI set by ``make coverage``, run in a clean clone of the commit this
  work starts from, on the same machine beside this work. We read its
  results and did not run it ourselves. Its build took 991 s and its 63 runs
  2,915 s of wall time. 61 passed, and host_case_hit_wait and
  host_case_tracker_owed failed as known issues.
- The thirteen ``cov_*`` tests of the list, cov_request_lost_snooped
  included, on the reduced model built by the build phase of
  ``make coverage-full``, run by ``dv/coverage.sh`` with a test list of
  their own and every test run. All passed.
- The runs of both merged and reported by ``dv/coverage.sh`` with
  ``COVERAGE_STAGE=resume`` on one folder that holds them, which is the
  figure of the CI set with the new test and the two new exclusion rows.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 17 17

   * - Run
     - Line points
     - Branch points
     - SV cover properties
     - Plan cover points
   * - CI set, commit before this work, 15 exclusion rows
     - 789 of 790 (99.9%)
     - 1,373 of 1,376 (99.8%)
     - 70 of 71
     - 132 of 132
   * - The thirteen ``cov_*`` tests alone, 17 rows
     - 774 of 789 (98.1%)
     - 1,294 of 1,372 (94.3%)
     - 38 of 70
     - 31 of 132
   * - Both merged, 17 rows
     - 789 of 789 (100.0%)
     - 1,372 of 1,372 (100.0%)
     - 70 of 70
     - 132 of 132

The 17 rows remove 67 line points, 54 branch points and 5 of the 75 cover
properties, and no point is left unhit in the merged figure.

The README's earlier figure of 60 of 70 cover properties came from a tree
before the ``cov_props`` tests and the last exclusions. Its ten misses
stand as follows on this tree:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover property
     - Status
   * - ``CounterReadWaits``, ``ReadWaits``, ``ClearDuringFlush``
     - Hit, aimed at by cov_counter_busy
   * - ``DoneAndClearMeet``
     - Hit, aimed at by cov_maint_done_clear
   * - ``QueueAtSlotLimit``
     - Hit, aimed at by cov_read_queue_full
   * - ``CoverClaimWait``
     - Hit, aimed at by cov_claim_wait
   * - ``ParityStarved``
     - Removed with the starvation logic (see Removed dead logic)
   * - ``AccumulatorHalfFull``
     - Excluded, reached by ``ia_cfg_tb`` (largest accumulator 24 with
       seed 1 in the simulator)
   * - ``ReadWaitsForWrite``, ``WriteWaitsForRead``
     - Excluded, reached by ``tb_ia_data_array`` (150 of each with seed 1)

The six that are hit were hit in the run of the thirteen tests, which
printed the counts of their own checks as before (57 reads with two wait
states, 2 operations meeting a clear, 65 of 80 reads taken, and six
requests at the maximum granted within 106 cycles). The CI set missed one
more, ``ReadWithoutHint``, which is now excluded.

Cost of the full-build model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran ``make coverage-full`` with two jobs under ``taskset -c 2-7`` and
measured what its build costs. Verilator's step and each compile unit were
sampled every two to five seconds, so the peaks below are sampled values.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - Reduced build
     - Full build
   * - Verilator, processor time on 2 threads
     - 188 s
     - 276 s
   * - Verilator, wall time on the loaded machine
     - 423 s
     - 1,352 s
   * - Verilator, memory
     - 4.74 GB
     - 4.86 GB
   * - Generated C++ files
     - 520
     - 538
   * - Largest compile unit at ``-O1``
     - 7.5 MB of C++, 0.46 GB
     - 57 MB of C++, 1.9 GB, 782 s of processor time
   * - Whole build, wall time with two jobs on the loaded machine
     - 2,239 s
     - 4,416 s
   * - A small compile unit with the precompiled header
     - 0.4 to 0.5 s, 0.15 GB
     - the same

Memory does not limit the build. Verilator exits before make compiles, and
two compile units at ``-O1`` take at most about 3 GB together. Most of the full
build's files cost what they cost in the reduced build. Three do not: the
data backdoor tasks of the testbench (``tb_data_read``, ``tb_data_write``
and ``tb_data_flip``) unroll every call of the RAM wrapper's backdoor over
the data array's macro tiles, which grow with the sets, so their files are
33, 21 and 57 MB against 4.4, 2.7 and 7.5 MB in the reduced build. At
``-O1`` they took 152, 115 and 782 s of processor time and 1.2, 0.8 and
1.9 GB, and the last was the build's final unit by 40 minutes of wall time.
Compiled by hand with the build's own flags at ``-O0``, the second took
23 s and 1.6 GB and the third 72 s and 4.1 GB. So ``-O0`` for these three
files would save about 15 processor-minutes, at the price of more memory
per unit. We did not make that change in ``dv/coverage.sh``, because the
build fits in memory and ends without it, and the change needs the three
files compiled apart from the generated makefile's precompiled header.

What makes the run long on this machine is the share of processor time:
with a load average of 20 to 29 the compile units and the tests got 20 to
25% of a core each. We therefore stopped the script after its build phase
had started, let the builds finish, and put the runs of the merged set
above (the CI set and cov_request_lost_snooped) into its folder. Then
``COVERAGE_BUILDS="reduced full" COVERAGE_STAGE=resume dv/coverage.sh``
ran the six full-build tests, which all passed in 181 s with two jobs, and
made the report of all 70 runs:

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 17 17

   * - Run, 17 exclusion rows
     - Line points
     - Branch points
     - SV cover properties
     - Plan cover points
   * - ``make coverage-full``: merged set and the six full-build tests
     - 789 of 789 (100.0%)
     - 1,372 of 1,372 (100.0%)
     - 70 of 70
     - 132 of 132
   * - The six full-build tests alone
     - 752 of 787 (95.6%)
     - 1,288 of 1,372 (93.9%)
     - 40 of 70
     - 61 of 132

68 of the 70 runs passed, and the two known issues failed as in the CI
set. Counted by source position, the full-build tests add no point to
``make coverage``, whose set already hits every point left after the
exclusions. What they add is the full build's parameter variants of the
same lines. Counted per module variant before exclusions, as
``verilator_coverage`` does, the 70 runs hit 2,527 of 3,000 line points,
4,977 of 5,398 branch points and 272 of 381 cover points. Two line points
of ``rtl/top`` exist only in the reduced build.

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

The points still missed after the two tests are reachable. They were
listed as test gaps:

- In the host directory engine: a host request or response for a line that
  was lost to a tag error while it was snooped, a clean orphan or illegal
  writeback, a clean writeback absorbed by an evicted line, an unexpected
  response that carries data, a client read that finds its line locked, and
  an eviction of a locked line or of one with no sharers.
- A miss whose victim is held by host agents while no host resources are
  free (slice decision stage), and an HRSP message dropped by the host port.
- Three branches of early returns in functions of the crossbar and the data
  array. A trial later confirmed that Verilator does not count the taken arm
  of such a return, and they are now excluded (see Exclusions).
- Twelve SV cover properties: counter reads that wait, a counter read beside
  a write, a half-full accumulator and a clear during a flush (counter
  unit), a status or capture clear that meets an event (error log), done
  meeting a clear (maintenance sequencer), parity starvation and a queue at
  its slot limit (read path), and a read and a write waiting for each other
  (data array).

The tests below, in ``dv/env/tests/cov_gaps.cpp``, were written from the
interface specification for the host points of the first two items and for
the two error log clears. The host tests check every read and every GO
against the golden model, run the host inclusion and directory checks of
the other host tests every cycle, and end with the agents' copies, the tag
recount and every host credit back. cov_errlog_clears checks the error log
registers as given below.
The points have no harness cover counter. The last column gives what each
test does to reach its points. How they stand in the coverage runs of this
tree (see Figures) is given after the table.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seed
     - Points aimed at, and what is checked
   * - cov_host_messages
     - 103
     - HRSP message dropped: an RspIFwdM message and an HDAT beat while the
       link level is low, which must log exactly two ErrHostProto.
       Unexpected responses with data: RspIFwdM to a resident line,
       RspSFwdM from an agent holding the line in S, and RspIFwdM to a line
       that is not resident, none of them answering a back-invalidate. Each
       must log one ErrHostProto, and the line must read back unchanged.
       Clean orphan and illegal writebacks: a CleanEvict of a line neither
       resident nor held (one ErrOrphanWb), CleanEvicts of a resident and of
       a shared line from agents that are not sharers, and a DirtyEvict of
       a shared line from a third agent (one ErrHostProto each). Every
       writeback gets its WbCmp and the sharers keep their copies
   * - cov_clean_wb_evicted
     - 104
     - Clean writeback absorbed by an evicted line. The line held in E and
       then in S is the only usable way of its set, and the agent's
       CleanEvict is sent from two cycles before to six after the client
       miss that evicts it. No host error may be logged, the CleanEvict
       gets exactly one WbCmp and the agent ends in I
   * - cov_locked_line
     - 105
     - Client read of a locked line and eviction of a locked line. A
       client write sends BISnpInv to the line's owner (clean in two
       rounds, modified in two), whose delivery the link holds back. A
       client read of the line and a client miss that must evict it (the
       line is the set's only usable way) arrive while it waits, and in
       two rounds a host RdShared of it too. The test prints whether the
       read was still waiting after 300 cycles (it was, in all four
       rounds). No host error may be logged and the owner ends in I
   * - cov_victims_no_credit
     - 106
     - Host-held victim with no host resources free. Agents hold every
       way of six sets, in S or M, and the link holds back every message to
       them. Eighteen client misses to those sets then choose host-held
       victims. The test prints the DBI credits left at the block while
       they wait (none, in seeds 106 and 206), which is not judged because
       the specification bounds the credits the block may use rather than
       the number it must use. No host error may be logged, and every miss
       and a share of the victims are read back
   * - cov_tag_lost_snooped
     - 107
     - Host request and response for a line lost while snooped. A client
       write sends BISnpInv to the agent holding the line in M, delivery is
       held back, and a double-bit error is put into the line's tag entry
       and found by a hit in the set. In the second round another agent
       sends RdShared for the line before the answer. The test requires one
       ErrTagUncorr, no ErrHostProto or ErrOrphanWb, the owner in I, and the
       line read back after the error-set table is cleared

   * - cov_errlog_clears
     - 108
     - Status and capture clears that meet an event (error log cover
       properties). Every memory write answers SLVERR while write misses
       over 30,000 lines evict a dirty line with nearly every write, and
       the status bit, the capture and the count of ErrMemWrite are cleared
       975 times among 13,616 events. The count after the last clear must
       lie between the errors the memory models answered after the clear
       and those answered from 20 cycles before it, the status bit must be
       set, the capture must hold an ErrMemWrite and no other kind may be
       set. The 20 cycles allow for the time from a memory write's last W
       beat to its logged event, with the models' B sent at once

All six pass with their seeds and with seeds 203 to 208. They simulate
1,732, 70,430, 17,202, 8,947, 2,537 and 21,421 cycles. The first five took
about two minutes of wall time together with two jobs, and cov_errlog_clears
took 11 seconds.

In the coverage runs of this tree the CI set hits every listed point of the
host port and of the slice decision stage, and every listed point of the
directory engine but four. Run alone under coverage, cov_locked_line
reaches neither the client read that finds its line locked nor the
eviction of a locked line, and the first is hit by other tests of the set.
cov_tag_lost_snooped reaches the response for a line lost while snooped
only with data, and not the request, because its snoop serves a client
write, so the other agent's RdShared is not the request the snoop is for.
The four missed points and what now covers them:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Point of the directory engine
     - Status
   * - A host request whose snooped line was lost to a tag error before
       its grant
     - Hit by cov_request_lost_snooped (below)
   * - The response without data for a line lost while snooped
     - Hit by cov_request_lost_snooped, round 0
   * - An eviction of a locked line
     - Excluded as unreachable (see Exclusions). cov_locked_line aims at
       it and does not reach it
   * - An eviction of a line with no sharers
     - Excluded as unreachable (see Exclusions)

cov_request_lost_snooped (seed 116) has agent 1 send RdShared for a line
that agent 0 owns, clean in round 0 and modified in round 1, so the block
snoops agent 0 for the request. The link holds agent 0's answer while a
double-bit error is put into the line's tag entry and found by a hit in
the set. The request must then be granted, with poisoned data, because
the set is listed in the error-set table and a host read of a miss there
gets poison (Tag errors in the interface specification). The test requires
one ErrTagUncorr and no ErrHostProto or ErrOrphanWb, agent 1 holding the
line and agent 0 no longer owning it, and after ERRSET_CLEAR a client read
of the line with SLVERR, because the line filled with poison stays
poisoned. It ends with the agents' copies, the tag recount and every host
credit back. It passes with seeds 116 and 216 in the simulator (2,410
cycles) and under the coverage build.

Four more tests, in ``dv/env/tests/cov_props.cpp``, reach six of the ten
SV cover properties outside the error log. Each was checked to reach its
points in a traced run of the simulator, from the signals of the cover
property, and then under the coverage build (see Figures). Two of them also require a harness cover
point of the plan, so the coverage run fails when they stop reaching their
case.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seed
     - Points aimed at, and what is checked
   * - cov_counter_busy
     - 112
     - A counter read that waits two cycles (``CounterReadWaits`` of the
       register block, ``ReadWaits`` of the counter unit) and a clear during
       a flush (``ClearDuringFlush``). Every port reads resident lines of
       one partition, so the partition's row is written back every other
       cycle. 150 reads of CNT_LO[HIT] under that load must each take one
       or two wait states (57 took two, plan point
       ``counter.read_two_waits``) and return a count between the reads that
       had their data before the setup phase and the reads whose AR came
       before the last two cycles of the access phase. CNT_HI must read
       zero. Then CNT_CLEAR is written 24 times under the same load. After
       the last clear, HIT must lie between the reads whose AR came after it
       and the reads that had no data before it, and MISS must read zero.
       Both bounds take a slice to count a line access after its AR and
       before its data
   * - cov_maint_done_clear
     - 113
     - Completion of a maintenance operation in the cycle of a clear of
       MAINT_STATUS.DONE (``DoneAndClearMeet``). Eight CLEAN operations on
       an idle block, with DONE cleared back to back from the start and the
       DONE interrupt enabled, every other one with the clears one cycle
       later. ``irq_o`` must rise in every operation, stay high through the
       first clear whose access phase ends after DONE is set and fall after
       it, and a clear that ends as the operation completes must leave DONE
       set. MAINT_STATUS must then read BUSY and DONE clear. Two of the
       eight operations met a clear (plan point ``maint.done_meets_clear``)
   * - cov_read_queue_full
     - 114
     - The read burst queue of a port at its slot limit
       (``QueueAtSlotLimit``). Port 0 holds RREADY low and issues 80
       two-beat reads of one line each. The port takes 65 of them before AR
       stops, and no R beat may be taken while RREADY is low. With RREADY
       high again all 80 must complete with the data of the golden model, and
       the response checker holds the reads of each ID to their order
   * - cov_claim_wait
     - 115
     - A client pass that hits a way claimed by a host request
       (``CoverClaimWait`` of the slice decision stage). The agent's
       partition is at its maximum of one line and all eight ports write
       that line, so a RdShared of another line of its set finds no usable
       way while a write holds the line, and claims its way. Six rounds, each
       with its own set, partition and phase of the request. Each request
       must be granted within 5,000 cycles (the longest took 125) and count
       no quota override, the host inclusion and directory checks run every
       cycle, and the written line, the agents' copies and the tag recount
       are checked at the end. In a traced run of seed 115 the claim was set
       for 76 cycles and 17 client passes met it

host_at_max_wait_bound builds the same case once, but in a traced run of
seed 203 its request found a usable way on its first pass, and every later
pass saw its own line pending in the set, which sets no claim.

CI time
-------

``bash .ci/run`` must finish within 60 minutes on a machine with two cores,
and we aim at half an hour on eight. It installs its packages and runs
``make ci``. Every step of ``make ci`` prints a ``time:`` line with its
start, wall time and processor time, and the scripts print the wall time of
each build and of each set of runs. We measure ``bash .ci/run`` on a clean
clone under ``/usr/bin/time -v``, pinned to two cores with ``taskset -c
0,1`` so that ``JOBS`` is 2. The other six cores of the machine were busy
with other work (load average 20 to 30), so the figures include some
contention for memory and caches. Processor time below is user and system
time.

Where the time goes
~~~~~~~~~~~~~~~~~~~

The latest two-core run, of the tree with the turn of the clients and
before the write-data lanes took turns, passed in 88.0 minutes with 175.0
processor-minutes (10,330 s user, 172 s system) and closed with "202
passed, 0 failed". ``make test`` took 6,911 s of user time and 80.5
minutes of wall time, ``make coverage`` 2,700 s of user time (a 1,059-s
build and 56 runs), ``make mutants`` 320 s and ``make formal`` 121 s. A
six-core run of the final tree took 34.4 minutes and 191.1
processor-minutes while the two-core run and a seed sweep shared the
machine. The table below is from the run before.

The last complete two-core run was made on the tree these changes start
from. It passed in 85.3 minutes (5,117 s) and used 162.7 processor-minutes
(9,574 s user, 188 s system). It closed with "178 passed, 0 failed", with
write_stream seed 40, host_case_hit_wait and host_case_tracker_owed failing
as known issues. Coverage reached 789 of 790 line points, 1,373 of 1,376
branch points, 70 of 71 cover properties and 132 of 132 plan cover points.
Its steps took the times below. The targets run side by side, so their
wall times overlap.

.. list-table::
   :header-rows: 1
   :widths: 12 48 20 20

   * - Target
     - Step
     - Processor time
     - Wall time
   * - lint
     - Verilator, full and reduced build
     - 85 s and 87 s
     - 86 s and 93 s
   * -
     - slang, full and reduced build
     - 10 s and 11 s
     - 10 s and 21 s
   * - elab
     - Full and reduced build
     - 6 s and 6 s
     - 13 s and 12 s
   * - formal
     - Ten proofs, two at a time
     - 102 s
     - 129 s
   * - coverage
     - Verilator and the C++ compile of the coverage model
     - 960 s
     - 991 s
   * -
     - 63 runs
     - 2,597 s
     - 2,919 s
   * - test
     - 33 unit testbenches, reduced and full top, 148 top-level runs
     - 5,663 s
     - 122 s, 87 s and 16 s, 4,515 s
   * - mutants
     - Unchanged top, then 48 rows (47 unit rows and M031)
     - 217 s
     - 17 s, then 189 s

The top-level runs of ``make test`` take 58% of the processor time and the
coverage target 36%, of which its runs are 43 processor-minutes and its
build 16. Lint, elaboration, the proofs and the mutants together take 6%.
The top-level runs alone need 94 processor-minutes, 47 minutes of two cores
even with no core idle, so the two-core limit is not met by this flow, and
the changes below do not close that gap (see What we left as it was).

By build, ``make ci`` makes these simulator builds:

- Four builds of the top in the simulator: reduced and full for ``make
  test``, the unchanged reduced top and the copy of M031 for ``make
  mutants``. The simulator compiles the design itself in about 10 s of
  processor time (a reduced build took 15 s of wall time and 11 s of
  processor time with the harness in the compiler cache, and 96 s from an
  empty cache). The rest is the harness, 37 C++ files at ``-O1``. The four
  builds share them through the compiler cache, which the run
  reported as 110 hits and 603 misses, most of the misses being the coverage
  build's files.
- One Verilator build of the top with coverage. Verilator runs on one core
  for about four minutes at 4.8 GB, and its C++ (520 files, 142 MB, with a
  precompiled header of 110 MB for each kind of file) then compiles with two
  jobs.
- 80 unit testbench builds, because the simulator compiles and runs a
  testbench in one command: the 33 lines of ``dv/suite.txt`` and the 47 unit
  rows of the mutant table. No unit row builds the top. Only M031 does,
  because its catching test is a top-level test.

The top-level runs simulated 2.75 million cycles, 83,000 of them in the six
full-build rows, and their run times added up to 9,030 s with four
processes sharing the two cores. A simulated cycle cost from 1.7 ms
(host_case_hit_wait) to 8.1 ms (stash_rate_steady) of wall time, depending
on how busy the design is, and 4 ms on the full build. The longest runs
were host_at_max_excess (582 s), stash_rate_steady (473 s),
host_case_host_claim (401 s), cov_clean_wb_evicted (361 s),
host_case_hit_wait (341 s, 204,024 cycles before it fails as a known issue)
and quota_guard (323 s). ``run_cycles.tsv`` in the build folder holds
every run's cycles and seconds. The 63 coverage runs simulated 1.22 million
cycles in 5,819 s of run time, led by host_case_hit_wait (871 s),
host_case_host_claim (496 s) and host_case_walker_lock (421 s).

We sampled the simulator's runs of rand_hot seed 5, host_rand_hot seed 43
and checks_occupancy_frozen seed 14 with ``perf record``, and the first 90
to 100 s of host_case_host_claim, host_at_max_excess and stash_rate_steady.
The simulator's engine took 61% to 72% of the samples and the design's
generated code 28% to 36%, and the harness's own functions took 2% to 6%.
Its largest item was the reading and driving of the pins (2.3% to 3.3%),
which went bit by bit. A short coverage run (cov_read_queue_full, 772
cycles, 9.7 s) spends about 70% of its time in the coverage runtime, which
registers every point at start and writes them at the end, so every
coverage run costs about 7 s on top of its cycles.

The simulator's build takes Verilator's options, but it compiles the design
itself, so ``OPT_FAST`` and ``OPT_SLOW`` reach only the harness. We built
the reduced top with ``-O0`` and ``-O3``, with ``--x-assign fast``, without
``--x-initial unique`` and without ``--assert``, and ran read_order seed 48
(7,886 cycles) twice on each. They took 14 to 21 s of processor time, and
four runs of the unchanged build 15 to 17 s, so on the loaded machine we
could not tell any of them from the unchanged build, and we kept the
options as they are. The random start of ``--x-initial unique`` is part of
the reset checks, and the only X value of the RTL is returned by a backdoor
function of the RAM wrapper.
The build has no trace and no coverage, and the verilate mode refuses the
simulator's option that drops cover statements.

What we changed
~~~~~~~~~~~~~~~

Each figure below compares the tree before and after the change on the same
test and the same cores (2 to 7, two jobs, on the shared machine).

.. list-table::
   :header-rows: 1
   :widths: 24 40 18 18

   * - Change
     - Measured on
     - Before
     - After
   * - The harness reads and drives its pin fields a 32-bit word at a time
       (``dv/env/ia_bits.h``)
     - rand_hot seed 5 in the simulator, both runs side by side under
       ``perf record``: share of samples in the pin functions; all samples
     - 2.25%; 55,252
     - 0.31%; 53,679
   * - The coverage model compiles in 32 units of each kind
       (``--output-groups 32``) instead of 520 files one by one
     - C++ compile of the model (its archive, without the harness), one job
       each, side by side, no compiler cache: processor time; wall time
     - 671 s; 1,477 s
     - 486 s; 1,124 s
   * - host_victims_tight seeds 8 and 101 and host_at_max_wait_bound join
       the coverage skip list
     - The 63 runs of the last two-core run: runs; points hit; run time
     - 63; 2,407; 5,819 s
     - 60; 2,407; 5,515 s

The pin change gave the same log, line for line, for rand_hot seed 5, and
2,000,000 random fields of 1 to 64 bits read and written by the old and the
new functions agreed. With the units, a whole coverage build on cores 2 to
7 took 1,030 s of wall time and 905 s of processor time, Verilator
included, and cov_read_queue_full seed 114 gave the same log and the same
5,707 coverage points and counts as the run of the old build. We chose the
coverage set again within the 63 runs of the two-core run, as Test set
under Line and branch coverage describes, and ``COVERAGE_STAGE=report`` on
the data of the 60 runs gave the same figures as the 63: 789 of 790 lines,
1,373 of 1,376 branches, 70 of 71 cover properties and 132 of 132 plan
cover points. The three tests still run in ``make test``.

We also refreshed ``dv/top/run_cycles.tsv`` from the two-core run, which
had the new case and coverage tests and the shorter host_victims_tight, and
the run script now takes a run's cycles from its verdict. It took the last
number before the word cycles before, which for a failure message that
counts cycles was none, so host_case_hit_wait had no count.

We have not timed ``make ci`` on this tree. A two-core run takes about an
hour and a half, and there were no free cores for it.

Coverage step
~~~~~~~~~~~~~

The coverage step is one Verilator build of the reduced top and its runs.
In ``make ci`` both share the two cores with the other targets, so we judge
its options by the processor time of the build and the runs together. The
runs are the selection of Test set under Line and branch coverage: 50 of
the 76 runs of the last CI run, with 40% of its simulated cycles.

We measured the build options on cores 2 to 7 of the shared machine (load
average 11 to 29). Verilator ran once with the options of ``make coverage``
(241 s of wall time, 217 s of processor time on two threads, 4.7 GB), and
copies of its C++ were compiled without the compiler cache
(``CCACHE_DISABLE=1``), ``-O1`` and ``-O0`` side by side with one job each
and ``-O2`` alone with two. The make flags reach only the C++ compile, so
every setting shares the Verilator step. Run times are the user time of the
test binary, which grows with the load of the machine, so only runs of one
series compare. In the second series each test ran on both builds at once.

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 16 16 16

   * - ``OPT_FAST``, ``OPT_SLOW``, ``OPT_GLOBAL``
     - C++ compile, processor time
     - Series
     - host_case_victim_merge seed 46 (68,140 cycles)
     - maint_drain_multi seed 96 (23,301 cycles)
     - cov_read_queue_full seed 114 (772 cycles)
   * - ``-O1``, ``-O0``, ``-O2`` (kept)
     - 715 s
     - first, load 20 to 29
     - 143 s
     - 55 s
     - 9.1 s
   * - ``-O0``, ``-O0``, ``-O2``
     - 544 s
     - first
     - 356 s
     - not run
     - not run
   * - ``-O2``, ``-O0``, ``-O2``
     - 934 s
     - own, load about 13
     - 116 s
     - 40 s
     - 10.1 s
   * - ``-O1``, ``-O0``, ``-O2`` (kept)
     - 715 s
     - second, load 11 to 14
     - 97 s
     - 43 s
     - 9.8 s
   * - ``-O2``, ``-O0``, ``-O2``
     - 934 s
     - second
     - 113 s
     - 75 s
     - 11.1 s

At ``-O0`` the compile saves 171 s, but the long run took 2.5 times as long.
Fitted to the first series, a run at ``-O1`` costs about 7.9 s plus 2.0 ms a
simulated cycle, within 4% of each run, and at ``-O0`` the cycles cost about
5.1 ms if the fixed part is the same. On the 566,727 cycles of the 50 runs
that is about 1,700 s more. ``-O2`` costs 219 s more in the compile, and
side by side with ``-O1`` it was slower in all three runs, so it saves
nothing in the runs that we could see. The same run differed by up to 1.9
times between series (maint_drain_multi at ``-O2``), so small differences
are not resolved here. We kept ``-O1``, ``-O0`` and ``-O2``,
and ``dv/top/run.sh`` is unchanged. By the fit, the 50 runs need about
1,500 s of processor time and the build about 930 s, against about 3,400 s
for the 76 runs. We did not measure another ``OPT_SLOW`` or ``OPT_GLOBAL``,
or another number of output groups, for lack of time.

We then ran ``make coverage`` with the selection, under ``taskset -c 2-7``
with ``JOBS=2`` and an empty compiler cache, on the shared machine (load
average 15 to 29). Its figures are those of the 76 runs, and the points hit
are the same 2,255 design points by source position, excluded ones
included. Counted per module variant before exclusions, as
``verilator_coverage`` does, 6 of the 3,290 branch points that the 76 runs
hit are not hit (3,020 against 3,026), because the report counts a point
once per source position. All 50 runs passed.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - Run
     - Line points
     - Branch points
     - SV cover properties
     - Plan cover points
     - Wall and processor time
   * - Last CI run, 76 runs
     - 790 of 790 (100.0%)
     - 1,380 of 1,382 (99.9%)
     - 71 of 71
     - 132 of 132
     - build 702 s and runs 901 s of wall time with six jobs, 3,687 s of
       user time
   * - The 50 selected runs of it, ``COVERAGE_STAGE=report``
     - 790 of 790 (100.0%)
     - 1,380 of 1,382 (99.9%)
     - 71 of 71
     - 132 of 132
     - no build or run
   * - ``make coverage`` with the selection
     - 790 of 790 (100.0%)
     - 1,380 of 1,382 (99.9%)
     - 71 of 71
     - 132 of 132
     - 1,936 s wall, 2,209 s processor time (build 917 s and 924 s,
       runs 1,014 s and 1,279 s)

The last two-core run of ``make ci`` that we timed in full (see Where the
time goes) spent 3,557 s of processor time on coverage, 960 s on the build
and 2,597 s on 63 runs. The selection takes the step to 2,209 s, about 22
processor-minutes less, and about 25 less than the 3,687 s of user time of
the last CI run. The runs are now 1,279 s of it and the build, which
no selection changes, 924 s.

How make ci runs
~~~~~~~~~~~~~~~~

- All targets run in one make pool of ``JOBS`` jobs, the coverage run first
  and then lint, elab, formal, test and mutants. Each target starts ``JOBS``
  processes of its own, so up to twice ``JOBS`` processes share the cores and
  no core waits for Verilator's serial step or for the last long test of
  another target. ``make test`` writes its output to a file, which is printed
  after the pool ends, so that its count stays the closing line. When only
  another target failed, a line saying so follows the count, and the run
  fails either way.
- The top-level runs start longest first, by the simulated cycles of an
  earlier run in ``dv/top/run_cycles.tsv``. A row that is not there starts
  ahead of them. Each run writes its cycles and seconds to
  ``run_cycles.tsv`` in its build folder, from which the table can be taken
  again. Because the targets share the cores, a run can take twice its time
  alone, so the wall-clock guard of a run is 30 minutes.
- Verilator writes the coverage model's C++ and exits before make compiles
  it, so its 4.8 GB are free during the compile. With ``--build`` it stayed
  in memory to the end, and in one two-core run on the shared machine it was
  killed for lack of memory.
- The runtime library of the coverage build is compiled at ``-O2``, which
  took apb from 14 to 9 s. The coverage data it writes are the same.
- The mutant scratch folder is an absolute path, so the unchanged top and
  the copy of M031 build at the same depth as ``make test`` and find its
  harness objects in the compiler cache. ``make ci`` prints the cache's hits
  and misses.
- The rows caught by a top-level test start first in the mutant target, and
  the simulator ends each unit simulation of a mutant row at its first error,
  because one error kills the mutant.

Cost of a simulated cycle
~~~~~~~~~~~~~~~~~~~~~~~~~

We timed the two halves of the harness's clock step in a scratch copy of
the tree over the first 6,000 cycles of three long tests in the simulator.
The rising edge is the model's clocked evaluation, and the falling edge is
its answer to the pin values the models drive after it. The rest of the
step is the harness.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Test and seed
     - Rising edge
     - Falling edge
     - Harness
   * - quota_guard 44
     - 95.3%
     - 2.1%
     - 2.6%
   * - host_case_host_claim 121
     - 96.1%
     - 2.4%
     - 1.5%
   * - stash_rate_steady 34
     - 92.2%
     - 4.3%
     - 3.4%

``perf record`` over the first 8,000 cycles of the same tests and of
checks_occupancy_frozen seed 14 agrees. The simulator's engine took 65% to
66% of the samples, the design's generated code 30% to 33%, and the
harness with the C and C++ libraries 1.2% to 2.9%, in which no function
took more than 0.25%. A cycle cost 1.9 ms (host_case_host_claim) to 4.0 ms
(checks_occupancy_frozen) of processor time at a load average of about 20.
With plain Verilator the model took 86% to 95% of 30 s of samples of each
test and the harness 3% to 11%. The ``+stop_cycle=N`` plusarg ends a run after N cycles, as a
failure, for such timings.

The build options reach only the harness. The simulator's makefile puts
``OPT_FAST`` on the harness's compile line ahead of its own ``-O1``, and the
runtime comes precompiled, so ``OPT_SLOW`` and ``OPT_GLOBAL`` act on
nothing. The verilate mode refuses the simulator's ``--check``,
``--no-cover`` and ``--profile``, and the model runs on one thread.
Cold reduced builds (``CCACHE_DISABLE=1``, two jobs, cores 2 to 7) took the
processor times below, and the harness's share was read from the four
sampled runs.

.. list-table::
   :header-rows: 1
   :widths: 28 24 48

   * - Harness level
     - Build, processor time
     - Harness samples of the four runs (32,000 cycles, about 1 ms each)
   * - ``-O1``
     - 101 to 133 s (four builds)
     - 2,559 ms
   * - ``-O2``
     - 154 s
     - not sampled
   * - ``-O3``
     - 165 s
     - 2,371 ms

``-O3`` saves about 6 µs a cycle, or 18 s over the 3.0 million cycles of
``make test``, while each of the three builds of the top in a CI run
(reduced, full and the mutant row) takes about 50 s more, so the harness
stays at ``-O1``. ``TB_OPTIMIZE`` sets another level for such trials. The
simulator's own ``-O0`` and ``-O3`` could not be told from the unchanged
build. In pairs of runs side by side at a load average of about 11, 6,000
cycles of quota_guard took 1.31 and 1.51 ms a cycle with ``-O0``, 1.54 ms
with ``-O3`` and 1.40 to 1.48 ms with unchanged builds, and a build with
the two harness changes below 1.41 ms. The same runs took about 2.9 ms a
cycle while the load average was 20 to 25, so the load of the shared
machine moves the cost of a cycle far more than any of these options.

Two harness changes take out per-cycle work seen in the samples. Wide
pin fields that start on a byte boundary (the data of the client, memory
and host channels) are copied as bytes, and a cover point named by a
literal is looked up without building a string on every hit. Five runs
(host_hdat_interleave 61, pool_bandwidth 24 and read_order 48 to their end,
quota_guard 44 to cycle 6,000 and stash_rate_steady 34 to cycle 4,000) gave
the same log, line for line, before and after each change. Together they
are worth at most the harness's 1.5% to 3.5%, so the cost of a cycle is
set by the model's evaluation in the simulator, and the two-core limit
stays out of reach of harness and build changes.

``taskset -c 2-7 make test JOBS=2`` on this tree took 3,946 s of wall time
and 5,683 s of processor time (5,633 s user), closing with "198 passed, 0
failed" and write_stream seed 40 failing as a known issue. Its builds
started from an empty compiler cache. The 164 top-level runs took 3,563 s
of wall time and 7,126 s of run time for 3,007,450 cycles, and the log of
every run was the same, line for line, as that of the last six-core CI run
of the tree before these changes, in which ``make test`` used 5,922 s of
user time. The 5% between the two is more than the harness changes can
give, and lies within the changing load of the machine.

What we left as it was
~~~~~~~~~~~~~~~~~~~~~~

- The two-core limit. The top-level runs in the simulator need 94
  processor-minutes and the coverage runs 43, and the changes above save a
  few processor-minutes of the 163. The coverage selection saves about 22
  more (see Coverage step), which still leaves about 140 processor-minutes,
  more than two cores give in an hour. Only fewer simulated cycles or a faster
  simulator can close the gap. The largest single item is
  host_case_hit_wait, which streams 1,800 writes to one line in each of its
  shifts (about 29,000 cycles a shift) and runs 204,024 cycles before it
  fails as a known issue, 341 s in the simulator and 871 s under coverage.
  The claim and walker-lock cases were cut to 100 writes a port for the
  same reason, and later host_case_hit_wait too (see the model cases).
- No row was moved from the full build to the reduced one. The six rows are
  the only runs of the full configuration (2,048 sets a slice and 40-bit
  addresses) in ``make ci``, and four of their tests also run on the reduced
  build with seeds of their own, so what a full row adds is its check of
  that configuration. Their outcome on the reduced build would not be the
  same check. The full rows took 352 s of run time and their build 16 s.
- The coverage build cannot reuse a test build, because the tests run in
  the simulator of record and coverage is measured in Verilator. Counting
  the verdicts of the 60 coverage runs instead of running those tests again
  in the simulator would save most of their simulator time, but their
  verdicts would then come from Verilator, which stands in for the
  simulator only for coverage, so we did not do it.
- The simulator's compile cache (``--cache``) took a second identical run
  of the slice testbench from 40 to 17 s of processor time, but the same
  testbench with seed 2 did not use it (42 s), and a clean clone starts
  with it empty, so it saves nothing in CI.
- The unchanged top of the mutant target took 17 s with the harness in the
  compiler cache. Without it, M031 would compile the harness itself when
  ``make test`` has not yet filled the cache, so we kept it.
- The coverage runtime's fixed cost of about 7 s a run lies in Verilator's
  own library, which we compile but did not change.

Known failures
--------------

These tests fail against the merged design and are listed in
``dv/top/known_issues.list``, so they do not fail the run.

- write_stream with seed 40 misses the slice bound and the eight-port
  rate. The eight ports took 1,743 cycles from the first AW to the last B
  for 3,200 writes, while the busiest slice's 848 writes at one every two
  cycles and an idle AW-to-B time of 13 cycles bound the run at 1,709
  cycles, and their rates summed to 1.850 lines per cycle at AW and 1.854
  at B against the 1.9 of the specification. Its two rows waive exactly
  these two errors.

host_victims_tight with seeds 93 and 101 stopped on its host request
watchdog before, and its cause, a rate bound of the test rather than a
stall of the block, is given under Host coherence tests. Both seeds now
pass.

Not yet tested
--------------

- An evicted host-held line that waits for its back-invalidates is accepted
  by the inclusion check on the strength of the back-invalidates at the
  pins. Its data in the block is not looked at, because the victim records
  are out of the backdoor's reach. The host_victims tests check the data of
  such victims once it reaches memory or is read back, at quiet points
  only. Under traffic, checks_victim_forward checks only that data an
  agent forwarded for such a victim reaches memory before any read of the
  line, and a victim whose data is the block's own copy is not checked
  before the next quiet point. The block writes its own dirty copy of an
  evicted line to memory as soon as the victim has been read, whether or
  not agents still hold the line, and data an agent forwards for the held
  victim is written after that write has been taken. The specification
  now states this order, and checks_victim_forward allows one write of the
  line before the forwarded data and no more (7 of the
  61 victims in the last run had it). The data of that first write
  is not compared with the golden memory. In host_rand_mix, host_rand_bp, host_rand_hot, host_rand_evict and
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
- The host checks were shown to fail with the deliberate test bugs of the
  harness and with one design fault in a copy of the tree, lost_sharer (see
  Host coherence tests), and with no other fault planted in the design.
  The per-cycle inclusion check was seen to fail first only with
  phantom_copy in host_victims and with lost_sharer in
  checks_sharer_kept, where the line is left untouched long enough for it.
  In the random tests a lost sharer bit is still caught first by the
  single-writer check or a residency check.
- An answer to a back-invalidate that was decided but not yet sent is
  driven only by host_early_answer, with one RspI to a client write's
  BISnpInv while the link holds the only DBI credit. An early RspIFwdM,
  whose data must be dropped, and an early answer to the back-invalidate
  of an evicted line or of a host request's snoop are not driven.
- The maintenance tests check lines touched during an operation only
  through memory and later reads, not through their tag state, because the
  block may handle such a line or leave it.
- progress_full_tracker keeps the tracker of one slice busy with read
  misses only. Write misses, which also hold client buffers, and a host
  request and a write-back that begin to wait in the same few cycles, so
  that one of them goes first, are not driven on purpose. The lock that a
  pass of the walker puts on a way, and
  the claim of a host request that waits for a usable way, are driven by
  the bound tests with one line each. A lock taken over by a pass of a
  lower set, whose waiting passes are then woken only by the retry queue's
  64-cycle timer, has not been seen in a test.
- A read of a turn's line that finds a writeback's data being written
  without a snoop of its own is not driven, because in every round of
  host_turn_wb_lock the read snooped agent 1 before the writeback was
  taken. No test measures the W of the client bound, which the pins do not
  show. A slot of the turn's line that sleeps on its set after a walker
  lock ends, and so keeps the turn up until the retry queue's stale timer
  wakes it, has not been seen in a test.
- The counter tests check sums and bounds under overlapping traffic. The
  split between hits and misses is exact only in part_counters.
- Of the maintenance tests only maint_clean_inv_range and
  maint_drain_multi run on the full build. The idle bound was not measured
  on the full build.
- The first read of a header in a full set is checked in three sets of one
  directed test, checks_stash_full_set, with a filler partition that is
  never at its maximum. A full set that holds lines of a partition at its
  maximum, or of a host agent, is not read there.
- The occupancy of a partition that takes traffic is compared with the
  recount at quiet points only, because the specification gives the
  counters no fixed delay against the tag arrays. Under traffic OCC is held
  to the maximum and minimum bounds, and only protected partitions without
  traffic of their own are recounted (checks_occupancy_frozen).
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
  byte by byte. Only wrap_read_once checks a line read for one version, on
  a WRAP burst that returns to its first line. The same-ID order check works on candidate writes per byte,
  so a value that an older and a newer write share hides an order fault in
  that byte.
- The victim tests' traffic minimums are not met by many seeds outside the
  test list (see Seed sweep of the random host tests). host_victims and
  host_victims_tight see no victim held modified with 12 of their first 40
  seeds, and host_victims_poison gets fewer than 4 poisoned halves into
  memory with 8 of its first 20 at a poison rate of 12%. After the host
  port's credit change seed 94 of the test list fell to 2 poisoned halves,
  so the rate was raised to 25% of an owner's actions, which keeps the
  test's checks and its minimum.
- The quota tests judge bounds, not each victim, because the partition model
  does not keep re-reference values and way numbers. part_counters is exact
  only because no set overflows and no two accesses to a line overlap, so
  hits on lines whose fill is in flight and misses that evict are not
  counted against the model.
