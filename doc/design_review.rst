Design review
=============

The architecture plan was reviewed before design work by reviewers who had
no part in it and worked from the requirements and the plan alone. They
worked concrete cases through the plan (operations that meet on the same
state, full queues, errors and resets in mid-operation), recomputed its
budgets and kept only faults they could show with a failing case. The plan
was fixed for each of them (DR1 to DR13). A second review of the fixed plan
found six more cases (R2-1 to R2-6), and their fixes are now part of the plan
and of the interface specification.

The first review recomputed the budgets and found them met. The hit latency
came to 10 of the allowed 14 cycles, all-hit reads to 3.3 to 3.5 lines per
cycle, tracker use to 26 of 31 unreserved entries at 0.5 misses per cycle,
and the slice to about 15,000 to 18,000 flops. These are estimates from the
plan, not measurements.

The Murphi models of the host protocol and the slice pipeline (``host.m``
and ``pipe.m``, see Model checking in the microarchitecture note) then found
four counterexamples in the plan, F1 to F4. Three of them are second-review
cases, which the models confirm, and their rows below name the model run.
F2 is new. Each fix is a switch in its model, on by default. ``make model``
runs both models with every fix on, and they explore 1.5 million
(``host.m``, which holds a host request at the head of HREQ until its GO as
the host port does) and 4.4 million (``pipe.m`` at two agents) states
without error. The run named in a row switches its fix off through
``run.sh``, the script behind ``make model``, and stops at the first error.
The number of states explored until then varies from run to run, because
the checker explores in several threads, so the table gives the range over
our runs of the current models. Each counterexample is also written as a
case file for the top-level testbench, which runs them as the
``host_case_*`` tests.

Every unit the cases need is now built, maintenance included, and every
unit and top-level test named below exists and passes against the merged
design, ``stash_rate_loaded`` (DR5) included. A case stays open only where
its row says so.

Row D1 was found during design work, from a wait that the interface
specification left unbounded, and was not part of the reviews.

.. list-table::
   :header-rows: 1
   :widths: 7 8 33 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR1
     - high
     - A host RdOwn and a client write to one line reach the pipeline a cycle
       apart. The write passes the tracker check before RdOwn has allocated,
       back-invalidates the agent while GO_E is on its way, and the agent
       then installs the line exclusive with old data beside the client's
       write. The same happens when a host-held victim is read again at once.
     - Every pass also compares its line with the line and victim addresses
       of older passes between the tracker check and allocation, and retries
       on a match.
     - Top-level test ``dr3_partial_pair``, whose second part issues a write
       and a read of one line from two ports one cycle apart (client half).
       Host half: unit test ``slice``, whose host case runs eight host
       agents and a client on 24 lines of one set and fails on a stale agent
       copy after a client write or a GO whose data is not the last write.
       The host holds add their ways to the excluded ways. Top-level test
       ``host_dr1``. Model ``pipe.m``.
   * - DR2
     - high
     - An aggressor streams full-line write misses into sets full of dirty
       lines. Client write data fills every unreserved pool entry, each write
       then waits for a victim buffer and nothing is ever freed.
     - Client write data may hold at most 24 of the 64 pool entries, enforced
       by the entries each slice lets the front end take. Fills and victims
       use the rest.
     - Top-level test ``dr2_write_aggressor``.
   * - DR3
     - high
     - Two partial writes hit one line in consecutive cycles. The second
       reads the line before the first merge is written back, so the first
       write is lost, and a host read in between sees stale data.
     - A line with a read-modify-write in flight is locked in a table checked
       with the tracker, and the data array never lets an access to a line
       overtake a queued write of it. In the RTL the write hit's tracker
       entry is that lock, and no separate table is built.
     - Top-level test ``dr3_partial_pair``. Unit test ``data_array``
       (ordering).
   * - DR4
     - high
     - A client read that finds no eligible way is served without
       allocation. A host RdShared to the same line joins that fill and gets
       GO_S, so the host holds a line that is neither resident nor held, and a
       later client write sends it no back-invalidate.
     - Host requests never join a fill in flight. They retry on the lock and
       allocate in their own pass.
     - Model ``host.m``. Host fills are a tracker kind of their own
       (``TrkHostFill``) that neither coalesces nor takes waiters. Unit test
       ``slice`` (host case) mixes host misses with client reads of the same
       lines. Top-level test ``host_no_join_fill``.
   * - DR5
     - medium
     - With the header partition at its maximum its lines per set stop
       changing, so a stash to a set holding none of them writes through. At
       a 256 KiB maximum about 60% of stashes fall back and the 95% hit target
       fails.
     - The stash target is measured with the header partition's maximum at 2
       MiB, and the write-through counters by reason show the fallbacks. A
       stashed line is marked in its tag entry until a client read hits it.
       That first read sets the re-reference value to 3 and moves the line
       to the reader's partition when the partitions differ, the reader's
       partition is below its maximum and the line's partition is not
       protected, so the header partition holds only unread headers.
     - Unit test ``stash_engine`` (write-through only without an eligible
       way, reason WtAtMax only at the maximum with no line of the partition
       in the set). Top-level tests ``stash_wt_reasons`` (each reason forced,
       and a stash at the maximum beside its partition's line replaces it)
       and ``stash_no_fallback`` (stashes behind full trackers and pools wait
       and none reaches memory), which both pass. Top-level test
       ``stash_rate_loaded`` sets the header partition's maximum to four
       lines a set, as 2 MiB is in the full build, and passes at 0.971
       lines per cycle with 100.0% of core reads hitting (seed 28). The
       header partition then holds only unread headers, so that test no
       longer runs at the header maximum, and no test covers the hand-over's
       cases in which the reader's partition is at its maximum or the
       line's partition is protected.
   * - DR6
     - high
     - A double-bit tag error cancels and replays the pass, the row cannot be
       corrected, and every later pass to that set replays forever, including
       the install of a pending way. The slice hangs.
     - The entry is rewritten with its disabled bit set and valid check bits.
       Lookup and replacement skip the way until reset.
     - Unit test ``tag_array`` (error injection). Top-level test
       ``tag_errors``.
   * - DR7
     - high
     - The tag entry of a dirty or host-held line is lost to an uncorrectable
       error. A core read then gets stale memory data with OKAY, the host's
       later DirtyEvict is dropped so the agent never gets WbCmp, and the
       occupancy counter drifts.
     - The set enters an error-set table and misses to it return poison
       until software clears it. An orphan writeback is written to memory
       and answered with WbCmp. The counter of the damaged entry's partition
       is decremented and a status bit marks the counters approximate until
       reset.
     - Unit test ``tag_array`` (error injection). Top-level test
       ``tag_errors``. Host half: unit test ``dir_engine`` checks the orphan
       writeback (data to memory, WbCmp, ErrOrphanWb) and forwarded data of a
       snooped line lost to a tag error (to memory). Unit test ``slice``
       loses the tag entry of a line an agent holds modified. Top-level test
       ``host_dr7``. Top-level test ``tag_multi_uncorr`` damages several
       entries of one tag row at once, and each must be disabled, logged and
       taken off its partition's counter.
   * - DR8
     - high
     - A clean by partition starts, and a client miss evicts a dirty line of
       that partition before the walker reaches its set. The write-back waits
       behind memory backpressure, the walker finds nothing and reports done
       while memory is still stale.
     - When the walk ends the slice takes a snapshot of its busy tracker
       entries and reports done only after they have drained. A write-back
       holds its entry until its write response.
     - Unit test ``slice`` (case ``maint_drain``): a dirty line of partition 5
       is evicted while write responses are held back, a clean of partition 5
       starts, and done must not come until the responses are released and
       the line is in memory. The walker's assertion ``DoneAfterDrain`` checks
       the rule in every run. Top-level tests ``maint_drain_aw`` (write-back
       held before AW and W) and ``maint_drain_b`` (held before B), which
       show the case at the pins.
   * - DR9
     - high
     - Every unlocked way of a set belongs to a partition at or below its
       minimum. A host request to that set can neither allocate under the
       minimum rule nor be refused, because inclusion needs the allocation.
     - The host request takes the best protected way and the override is
       counted. The specification states this as the only case in which a
       partition drops below its minimum. A request whose own partition is
       at its maximum and has no line in the set also overrides, preferring
       ways that are not protected, so its wait is bounded and its partition
       goes at most one line per set above its maximum beyond the guard
       band. A way per set reserved for host partitions would cost capacity
       in every set and was not taken.
     - Unit test ``part_repl`` (a host request below its maximum whose
       usable ways are all protected takes the best of them and raises the
       override, a host request at its maximum with no line in the set takes
       the best way that is not protected, or a protected one when no other
       is usable, and a client request in the same set does not). Top-level
       tests ``quota_override`` (a client read and write are refused the set,
       a host request takes a protected way and the override counter rises),
       ``host_override_at_max`` (the request at its maximum in a protected
       set overrides on its first pass) and ``host_at_max_bound`` (the
       request at its maximum takes a way of a partition at its maximum and
       a second request replaces its own line), which pass.
   * - DR10
     - high
     - A single-ported pool is touched four times per stash beat (ingress,
       install, victim in, victim out), which loads it to about 96%. The W
       channel stalls and 338 million stashes per second is missed. Read
       misses at 0.5 lines per cycle need the whole port as well.
     - The pool is stored a beat per row and interleaved by entry over four
       banks, and allocation steers to a free bank.
     - Unit tests ``miss_path`` (pool bank steering) and ``miss_throughput``
       (0.500 read misses per cycle per slice). Top-level test
       ``pool_bandwidth`` passed at 0.483 to 0.485 read misses per cycle per
       slice against 0.5 offered, measured before these changes. It first failed at 0.255, because each
       client port held only eight read bursts. The ports now have 64
       reorder slots with the burst queue in a RAM macro.
   * - DR11
     - high
     - Quotas checked per slice against a quarter of the quota make stashes
       fall back in one slice while the partition is 192 lines under its
       maximum, and let a victim partition exactly at its minimum, spread
       unevenly, lose lines in its fuller slice.
     - The quota unit adds the four slice counters and broadcasts
       at-maximum and protected flags per partition. Protection includes a
       guard band that covers the allocations made during the broadcast
       delay.
     - Unit test ``quota``, whose closed loop of four slices allocating a
       line each per cycle takes a victim partition down to exactly its
       minimum and an aggressor to exactly the band over its maximum, and
       never further. Unit test ``part_repl`` (eligibility with the flags).
       Top-level tests ``quota_guard`` (unevenly spread victim under a
       streaming aggressor) and ``quota_lower`` (a maximum lowered under
       fills in flight evicts nothing, and the excess goes first).
   * - DR12
     - high
     - Line registers at the crossbar, write data assembly in every port,
       output registers, queues and tables bring the front end to about
       20,000 flops before the host port, write response tracking, APB and
       counters are added.
     - Write beats stream into the slice pools, read lines go straight into
       reorder buffers in RAM macros with one bypass beat register, and wide
       counters are central registers fed by narrow increments.
     - ``make synth``, full build, measured before maintenance, the split
       pipeline, the exact error events and the host credit changes were
       added: 18,882 flops outside macros per slice against 20,000, and
       20,193 for the front end, host port and configuration unit against
       the plan's budget of 20,000, which is missed. The case stays open for
       that group, and the counts have not been taken again.
   * - DR13
     - medium
     - The 256 KiB build that is placed and routed has 256 sets, a 24-bit tag
       and a 49-bit entry, so its tag row needs a fourth macro and differs
       from the product's.
     - The reduced build narrows the physical address to 37 bits, which keeps
       the tag at 21 bits and the entry at 48.
     - Elaboration of the reduced build (``make lint``, ``make elab``).
   * - R2-1, F1
     - high
     - A host RdOwn hits line A, and in the next cycle a client read of B in
       the same set misses and picks A as its only eligible victim while GO_E
       for A is on its way. The host ends up owning A with no directory
       entry for it. The pipeline model finds the same gap with a RdShared
       hit, where GO_S installs a line that is neither resident nor held.
     - Victim choice leaves out every way of the set that an older pass, a
       tracker entry or a data merge uses (set and way compare). If only such
       ways remain, a host request retries and a client request is served
       without allocation.
     - Model ``pipe.m`` passes in ``make model``. ``run.sh pipe NA=2
       FIX_VICTIM=false`` fails with "victim line has a tracker entry" after
       1,197 to 2,605 states. Case file ``model_victim_older_pass``, run by
       top-level test ``host_case_victim_older_pass``.
   * - F2
     - high
     - A client partial write hits line A, which no host holds, and is
       ordered in S2 while its merge goes on in the data path. A host
       RdShared of B in the same set misses and evicts A, because only ways
       locked in the tracker are excluded. A is written to memory with its
       data from before the merge, the merge then writes into the way that
       now holds B, and the write to A is lost.
     - Victim choice also excludes every way with a merge in flight, as the
       fix of R2-1 already lists. The RTL does it through the tracker. A
       write hit takes a tracker entry whose way is in the set CAM's busy
       ways until the merged line is written.
     - Model ``pipe.m`` passes in ``make model``. ``run.sh pipe NA=2
       FIX_MERGE=false`` fails with "memory holds a stale line" after 3,591
       to 7,609 states. Case file ``model_victim_merge``, run by top-level
       test ``host_case_victim_merge``.
   * - R2-2, F3
     - high
     - A host DirtyEvict arrives one cycle behind a client miss that picked
       its line as the victim. It is handled as a writeback of a lost line,
       and the eviction later overwrites the host's newer data in memory.
       The pipeline model finds it with a replayed host RdShared as the miss
       and a CleanEvict as the writeback. The plan both retries a pass that
       matches an older one and never retries a host writeback, so the
       writeback falls through to the lost-line path.
     - A host writeback that matches an older pass in flight is held in
       lookup until that pass has allocated. The tracker check is then
       repeated and the entry absorbs the writeback. It never enters the
       retry queue.
     - Unit test ``dir_engine``, directed case: the writeback waits while
       its line is locked but neither resident nor held, and is then absorbed
       by the held victim, whose data reaches memory. Unit test ``slice``
       (host case) evicts host-held lines with writebacks in flight.
       Top-level tests ``host_wb_behind_miss`` and
       ``host_case_wb_behind_victim``. Model ``pipe.m`` passes in ``make
       model``. ``run.sh pipe NA=2 FIX_WB=false`` fails with "writeback
       finds its line neither resident nor held" after 3,865 to 13,775
       states. Model ``host.m`` passes. The case file
       ``model_writeback_behind_victim`` is the one the second top-level test
       runs.
   * - R2-3
     - high
     - With one write-data beat per slice per cycle, two stash ports that
       often target the same slice carry at most 0.875 lines per cycle,
       below the 0.939 lines per cycle that 338 million stashes per second
       need.
     - Every slice has two write-data lanes, so it accepts beats from both
       stash ports in the same cycle, and the pool entries of the two lanes
       are steered to different banks.
     - Top-level tests ``stash_rate`` and ``stash_rate_steady`` in ``make
       test``, which first failed at 0.645 lines per cycle because each port
       held only four bursts awaiting B. With 16 bursts awaiting B per port
       they pass at 0.994 lines per cycle while the cache fills and 0.977 in
       steady state, with every stash evicting a dirty line, figures
       measured before these changes. ``stash_rate_loaded``, with cores
       reading the headers on ports 4 to 7, passes at 0.971 (see DR5).
       Unit test ``miss_path`` (lane bank steering).
   * - R2-4, F4
     - high
     - Host credits granted just after reset are lost, because the block's
       credit counters are still held in reset, and the link can never send
       on that channel. In the message model either order of leaving reset
       loses the credits of one direction (outbound when the link is first,
       inbound when the block is first), and the agents' requests hang.
     - A link-ready level in each direction. Neither side sends credits or
       messages until both levels are high, and the block raises its level
       after tag initialization.
     - Unit test ``host_port``, which raises the link level before, with
       and after the block's. Top-level tests ``host_link_order`` and
       ``host_case_link_credits_reset`` (the case file). Model ``host.m``
       passes in ``make model``. ``run.sh host FIX_LINK=false`` deadlocks
       after 61 to 75 states.
   * - R2-5
     - medium
     - The oldest retry needs two buffers while entries are freed one at a
       time, and each freed entry is taken by a younger request first. The
       oldest retry can starve.
     - When the oldest retry fails for lack of a tracker or pool entry,
       freed entries of that kind are withheld from younger requests until it
       has allocated. Host-reserved entries are not affected.
     - Unit test ``retry_queue``.
   * - R2-6
     - high
     - Dirty data waiting in the line buffer pool, and read data in the
       reorder buffers, has no ECC, so a single-bit upset there corrupts data
       silently although every array is protected.
     - Eight check bits per 64-bit word are stored in the pool and the
       reorder buffers, and the data is corrected or poisoned on read.
     - Unit test ``miss_path`` (pool error injection). Unit test ``fe_port``
       (reorder buffer error injection).
   * - D1
     - high
     - Client misses keep every unreserved tracker entry of a slice busy, so
       each freed entry is taken by a miss that waits in the retry queue,
       and the oldest of them withholds freed entries from everyone else.
       A maintenance write-back and the slice's host request then find no
       entry at any pass, and a CLEAN and a host grant wait for as long as
       the misses go on, with the HREQ credits the request holds.
     - A write-back of the set the walker works on, and the host request,
       that find no entry or buffer are owed the next ones that free.
       Client passes take none meanwhile, host data takes its reserved
       entry first, and of the two the first to wait goes first. A host
       request that has waited 12 cycles for a pipeline slot goes ahead of
       replays. Each wait ends within the longest transaction in flight plus
       111 cycles.
     - Top-level test ``progress_full_tracker``, which failed before the
       fix with DONE after 13,675 cycles against a bound of 7,899 and the
       grant after 10,485 against 1,551, and passes with 1,843 and 1,161.
   * - D2
     - high
     - Three ports write the line of a dirty way that a CLEAN must write
       back. Each write takes the line before the walker's revisit, so the
       walker finds the way busy at every pass and the operation never
       reports done.
     - A way the walker still has work on is locked against new client
       accesses and host requests until the walker's work on it ends.
     - Model ``host.m`` with ``WALK_LOCK=false`` stops on the walker's wait.
       Top-level tests ``host_case_walker_lock`` (the model's case) and
       ``maint_write_stream_bound``.
   * - D3
     - high
     - A host request at its partition's maximum whose only lines in the
       set are pending or locked by client writes and stashes waits while
       each new client access takes the way again.
     - The request claims those ways, and client passes that meet a claimed
       way wait for the request.
     - Model ``host.m`` with ``HOST_CLAIM=false`` stops on the request's
       wait. Top-level tests ``host_case_host_claim`` and
       ``cov_claim_wait``, which catches the deliberate bug ``no_claim`` of
       the host fault script.
   * - D4
     - high
     - A host request that hits a line which client writes keep locked is
       retried when the lock ends, and a later client write can take the
       line first, so the request can wait for as long as the writes go on.
     - A host request whose line is resident or pending claims the line's
       way at every pass that does not grant it, until its grant. Client
       passes that hit the way wait and client misses do not evict it, so
       only the transactions in flight at the request's first pass hold
       the line. The specification bounds the wait by T + 52 cycles from
       the request reaching its slice, or T + R + 86 when it snoops.
     - Model ``host.m`` with ``HIT_WAIT=true`` finds no error in 353,061
       states and stops on the wait with ``HIT_CLAIM=false``. Top-level
       test ``host_case_hit_wait``, which was not granted within 1,000
       cycles at shift 1 before the fix, passes with every grant within 30
       cycles of sending. Top-level tests ``host_hit_claim_eight`` and
       ``host_hit_claim_turns`` check the bound and that no client
       transaction starts on the line after the claiming pass (the first
       pass, or the first after a turn of the clients, see D8), with every
       granting pass at least 27 and 22 cycles inside it before the turn
       and 27 and 30 with it. The deliberate
       bug ``no_hit_claim`` of the host fault script takes the claim out
       of a copy of the design for ``host_case_hit_wait`` and
       ``host_hit_claim_eight``. That fault run has not been made yet.
   * - D5
     - medium
     - A dirty victim held for its back-invalidates is written to memory
       when it is read, and an agent's forwarded data follows as a second
       write, so memory briefly holds the block's copy.
     - The specification states this order. The address lock keeps reads
       of the line out in between, so memory ends with the agent's data.
     - Top-level test ``checks_victim_forward``, which fails if more than
       one write of the line lands before the forwarded data.
   * - D6
     - medium
     - Read misses of all eight ports keep every pipeline slot of slice 0
       taken by client passes and installs, so each walker pass waits for
       the walker's share of one slot in 64. A CLEAN of one line reported
       DONE 15,677 cycles after its start (about 61 cycles a set), while
       Maintenance operations bounded an operation under a saturating load
       by 2 x SetsPerSlice + 64 cycles and the slot wait by 64 cycles, two
       statements that cannot both hold.
     - While a walk runs the walker has one slot in four. A pass that has
       waited 3 cycles goes ahead of every source but a due scrub read, so
       it gets a slot within 7 cycles. The specification states this share
       once and bounds an operation at any load by (WalkShare + 3) x
       SetsPerSlice + 64 cycles with revisits of 15 cycles. Clients and
       host requests lose at most one slot in four during a walk and
       nothing when no operation runs. With walker boosts every four
       cycles the set gate could cost a boosted host request more slots
       than its 16 cycles allowed, so the host request is now boosted after
       8 cycles instead of 12 (D1).
     - Top-level tests ``host_case_tracker_owed``, ``maint_saturated`` and
       ``maint_saturated_writes``. Assertions ``MaintSlotWithin7``,
       ``MaintShareOneInFour`` and ``HostRequestSlotWithin16`` in
       ``ia_slice_pipe_arb``.
   * - D7
     - high
     - A FIXED read burst reads a line whose fill data has arrived. A beat
       that comes before the install waits for it, the next beat arrives
       after the install and hits, and a RdOwn of the line is granted
       before the waiting beat's replay. The agent stores and gives the
       line back, so the waiting beat returns the agent's data and the
       beat after it the older data. Found by the host seed sweep
       (host_victims_tight, seed 37).
     - The retry queue's order check makes a read wait behind every older
       read of its own port and line, as a write already waits behind every
       older access of its line. Reads of one line from different ports
       still pass each other.
     - Top-level test ``host_fixed_read_own``, which sweeps the RdOwn across
       four same-ID FIXED bursts of one line. On the design before the fix
       the golden model stopped it in its 29th trial, and with
       ``+keep_going`` 9 of its 41 trials returned a beat of older data
       after a beat of the agent's data. It passes with the fix, and so does
       host_victims_tight with seed 37. Unit test ``retry_queue``, whose
       model now orders the reads of one port and line, fails on the design
       before the fix. The assertion ``SameLineAgeOrder`` of the retry queue
       covers reads of one port as well.
   * - D8
     - high
     - Host agents that ask for a line one after another keep it claimed.
       Each request reaches its slice while the previous grant's GO lock
       holds the line, claims its way at the first pass and is granted at
       the GOAck, so the clients that write the line wait for as long as
       the agents go on asking. A probe of the stress tests with three
       agents saw 24 grants and 3 client writes in 750 cycles.
     - A grant that made client accesses of its line wait begins a turn
       of the clients. Until a client access of the line starts, or the
       turn's count of 63 cycles runs out (it runs while the line is not
       held, from the replay of the accesses that the line's release
       woke), no host request claims and a host request of the line is neither
       granted nor snoops. The specification bounds a client access by
       k + 2 grants of its line and each turn by G + S + W + 60 cycles, and
       raises the host request's bound to T + 149 (T + R + 183 with a
       snoop) for a request that meets a turn.
     - Top-level test ``host_claim_turn``. On the design before the fix it
       saw 60 grants and no client write complete in 1,731 cycles, and
       every write waited all 60 grants. With the fix the same run
       completes 59 writes beside the 60 grants, the slowest write over 8
       grants. The deliberate bug ``no_turn`` of the host fault script
       takes the turn out of a copy of the design, and host_claim_turn
       fails on it at its second grant. Model ``host.m`` with ``TURN``
       keeps its invariants and the host request's wait check, but cannot
       show the client's wait (see Protocol models in the test plan).
       Top-level tests ``claim_stress_line`` (seed 401),
       ``claim_stress_writes`` (402) and ``claim_stress_set`` (403, 511)
       load the turn with eight ports. claim_stress_writes failed until
       the write-data lanes took turns at the pool's client cap, because
       the writes of one port never got a pool entry and so never reached
       the slice.
   * - D9
     - low
     - An agent answers a back-invalidate that its slice has decided but
       not yet sent, for example while the link holds back every DBI
       credit. The directory engine took the answer and cleared the
       agent's bit, so the hold could end while its BISnpInv was still
       offered on the DBI channel. Only an agent that breaks the agent
       rules can send such an answer. Found by reading the formal harness
       of the holds, which assumed the rule.
     - The hold store gives the engine the back-invalidates of the line's
       hold that are still to send, and an answer to one of them is
       unexpected. It is logged as ErrHostProto and dropped with its data,
       and the back-invalidate stays outstanding. The specification now
       says that a back-invalidate is outstanding from the cycle it is
       sent.
     - Top-level test ``host_early_answer``. On the design before the fix
       the hold sender's assertion ``DbiOfLiveEntry`` stopped it at cycle
       438 with no ErrHostProto logged. The hold proof checks that the
       engine reads exactly the back-invalidates still owed, and fails
       with the deliberate test bug that hides them.
   * - D10
     - high
     - Eight ports keep two writes each of line L in flight while three
       agents take L in turn with RdOwn and three more agents work on
       other lines of its set. The slice kept its record of waiting client
       passes for the line of its last host request pass only, so a host
       request of another line cleared it, and the next grant of L began
       no turn. Two or three grants of L came in a row with no client write
       of L starting between them, against the one grant that Slice
       actions allows. With one turn at a time, a grant of L while a turn
       of another hot line lasted began none either.
     - A grant begins a turn when the retry queue holds a client access of
       its line at the granting pass, which the queue's line compare
       already gives. Every client access holds a slot from its acceptance
       until it starts, so nothing in between can hide it. While a turn
       lasts, a host request of another resident line whose client
       accesses wait is held off as a request of the turn's line is, and
       it begins its own turn when it is granted after the turn ends. The
       specification counts the rest of that turn in the request's T.
     - Top-level tests ``host_turn_lines`` (seeds 611 and 612, with
       ``host_turn_lines_idle`` as the control) and
       ``host_turn_two_lines`` and ``host_turn_two_lines_set`` (621 and
       622), which fail two grants of a line with no client start between
       them while a write of the line waited. Assertions
       ``WaitingGrantBegins`` and ``OtherLineHeldOff`` in
       ``ia_slice_pipe_turn``. The deliberate bugs ``no_turn`` and
       ``one_turn`` of the host fault script.
   * - D11
     - medium
     - A set holds a read header at 3, lines of a partition at its
       maximum and younger lines at 0 to 2. A miss takes a way of the
       partition at its maximum, so its victim is not the oldest candidate,
       and every candidate was aged by the victim's distance to 3, which
       raised the younger lines to 3 beside the header. The next miss then
       took the lowest way at 3 instead of the header.
     - Every candidate that holds a line ages by 3 minus the highest value
       among them, so nothing moves while one is at 3, and taking an
       invalid way ages nothing. The specification says which ways are
       candidates.
     - Top-level tests ``repl_age_header`` (reduced and full build),
       ``repl_age_holder`` and ``repl_age_invalid``. Assertion
       ``AgeOldestToTop`` in ``ia_part_repl``, and the unit testbench of
       the unit.
   * - D12
     - high
     - Agent 3 holds line M under a GO lock for 130 to 260 cycles while
       ports 4 to 7 write M. Ports 0 to 3 write line L, and agent 0 is
       granted L with a GOAck 350 to 700 cycles late, so a turn of L
       begins. Agent 2 then asks for M and agent 1 for L. The held-off
       passes of agent 2's request started the turn's count, and the
       writes of L, asleep on agent 0's GO lock, made no pass to load it
       again. The turn ended under the lock, and agent 1 was granted L at
       agent 0's GOAck, ahead of the eight writes of L.
     - The count runs only in cycles in which the turn's line has no host
       hold and no walker lock, taken from a second compare of the host
       hold table against the line of the turn, and host request passes
       play no part in it. A turn that no access needs still ends 63 cycles after the
       line's last hold.
     - Top-level test ``host_turn_go_lock`` (reduced and full build).
       Assertion ``TurnBeginsHeld`` in ``ia_slice_pipe_turn``, the
       property ``WatchExact`` of the host hold proof, and the deliberate
       bug ``count_in_hold`` of the host fault script.
   * - D13
     - high
     - Memory answers reads of slice s 500 cycles late, and 43 read misses
       of one set X keep every client tracker entry, the rest waiting for
       one. Agents give lines back with DirtyEvict every 8 cycles. Agent 0
       is granted line L while a client read of L waits, so a turn of L
       begins, and agent 1 asks for L after agent 0's GO. Each release,
       including the host data entries of the DirtyEvicts, woke the
       waiting misses of set X, which failed again at once, and the retry
       queue replayed them in age order. From agent 0's GOAck to the end
       of the count, six of them took every replay slot, the read of L had
       no pass, and agent 1 was granted L ahead of it. A retry ranks below
       host answers and installs, so a replay slot had no bound under host
       traffic either.
     - Until the turn's count starts, the retry queue offers the woken
       accesses of the turn's line ahead of every other woken entry, and
       the arbiter puts that replay ahead of host messages, installs and
       new requests once it has waited 4 cycles. The count starts only
       after the line's woken accesses have had their replay, or once
       the line has been free for 23 cycles, so the turn ends within 86
       cycles of the line's last release. The host request bounds keep
       T + 149 and T + R + 183, with 10 cycles to spare.
     - Top-level tests ``host_turn_slow_fill`` (reduced and full build)
       and ``host_turn_hold_churn``. Assertions ``TurnLineFirst`` in
       ``ia_retry_queue`` and ``TurnReplaySlotWithin21`` in
       ``ia_slice_pipe_arb``, the properties ``HeadExact`` and
       ``TurnBusyExact`` of the retry queue proof with their deliberate
       test bugs, the unit tests of the queue and the arbiter, and the
       deliberate bug ``turn_age_order`` of the host fault script.
   * - D14
     - high
     - Port 1 reads line L while agent 1's RdOwn of L waits, so agent 1's
       grant begins a turn of L, and agent 3 asks for L right after agent
       1's GO. The read must snoop agent 1, whose answer brings back dirty
       data. Its replay after the snoop's release found L locked by the
       write of that data, and that pass started the turn's count. The read
       slept on the lock and, once woken, replayed in age order behind
       older passes that slow fills kept failing and every DirtyEvict woke
       again, so it had no pass before the count ran out. Agent 3 was
       granted L ahead of it, and the read returned agent 3's store. The
       same happens when agent 1 gives L back with DirtyEvict right after
       its GOAck, so that the read's snoop absorbs the writeback and finds
       its data being written into the line.
     - A pass that finds the line locked by a transaction, its fill
       pending or an older access of the line ahead no longer starts the
       count. The retry queue reports when a slot of the turn's line sleeps
       on a release of its line or a write of its set, from the slot
       compare it already has and with no flop added, and the turn counts
       the line as held while it does, so the count stays loaded and the
       replay after the release goes first again. Slice actions now counts
       such a sleep as a hold of the line and bounds the client access by
       G + S + W + 60, where W runs to the end of the write of the
       returned data.
     - Top-level tests ``host_turn_snoop_lock`` (reduced 731 and 732, full
       731) and ``host_turn_wb_lock`` (reduced 741 and 742, full 741), which
       failed in every round on the design before the fix and pass with it.
       ``host_turn_snoop_lock_write`` passes on both designs. Assertion
       ``NoCountWhileAsleep`` in ``ia_slice_pipe_turn``, the check of
       turn_asleep_o in the unit testbench of the retry queue, and the
       property ``TurnAsleepExact`` of the retry queue proof. A read that
       finds a writeback's data being written with no snoop of its own was
       not reached, because in every round of host_turn_wb_lock the read
       snooped agent 1 before the writeback was taken.

Two pieces of logic that could never run were taken out of the RTL after
the coverage work had excluded them. The client read side let a parity's
reads yield for a cycle after a line of that parity had been refused twice
in a row, which cannot happen, because a refusal needs a half held from a
line taken in the cycle before and a refused line is not taken. The
directory engine's eviction decision had a locked arm and a no-sharer arm,
although its only DirEvict input carries no hold and no client lock and is
valid only for a victim with sharers. Assertions now state both premises
(``HoldOnlyAfterTake`` in the read side, ``EvictOfSharedVictim`` in the
engine), and the test plan gives the equivalence results under Removed
dead logic.
