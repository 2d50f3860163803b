Intarsia-LLC microarchitecture
==============================

Intarsia-LLC is built from four identical slices behind a shared client front
end, a host port and a configuration unit. Everything runs on ``clk_i`` with
one asynchronous reset, whose release is synchronized once at the top and
distributed to every unit. This note describes the design as it is built.
What the ports do is specified in the interface specification; this note
only explains how.

.. code-block:: text

   client AXI x8 ──► ia_fe ─ ports x8 ─ request / write-data / response crossbars
                         │          │          │
                 ┌───────┴──┬───────┴──┬───────┴──┐
                 ▼          ▼          ▼          ▼
              ia_slice0  ia_slice1  ia_slice2  ia_slice3 ──► memory AXI x4
                 ▲          ▲          ▲          ▲
                 └───────── ia_host_port ─────────┘
   APB ──► ia_cfg (tables, quotas, logs, counters, interrupt) ──► slices, front end
   slice counters, quotas ──► ia_quota ──► quota flags to every slice

Units
-----

========================  =========  ==========================================
Unit                      Instances  Job
========================  =========  ==========================================
``ia_fe``                 1          eight client ports, crossbars, error merge
``ia_slice``              4          tag and data arrays, pipeline, tracker,
                                     line buffer pool, directory engine,
                                     maintenance walker, memory port
``ia_host_port``          1          host link credits, inbound stores,
                                     outbound channel choice
``ia_cfg``                1          APB registers, error log, event counters,
                                     maintenance sequencer
``ia_quota``              1          partition totals and quota flags
========================  =========  ==========================================

Address mapping
---------------

The line address LA is PA[39:6]. The slice is LA[1:0] XOR the fold of
LA[33:2] (the XOR of its sixteen two-bit groups). The set is the next
``SetBits`` bits above LA[1:0] and the tag the 21 bits above the set. LA[1:0]
is never stored, because it can be rebuilt from the slice number and the
fold. The reduced build has 256 sets per slice and a 37-bit physical address,
so its tag stays 21 bits and its entry 48 bits.

Read path
---------

A read hit with no contention takes the following cycles, counted from the
AR handshake.

=====  ==========================================================
Cycle  Work
=====  ==========================================================
1      port engine: split, hash, partition, reorder slot, VOQ write
2      slice ingress arbitration in the crossbar
3      pipeline arbitration (S0), tag macro address, tracker CAM
4      tag data, raw compare on 16 ways, syndromes, CAM result (S1)
5      decision (S2), data macro address, tag row registered
6      data macro output registered, tag row write
7      SECDED correction and poison
8      slice response register, response crossbar
9      reorder buffer write
10     reorder buffer read
11     first RVALID, R data straight from the buffer's decoder
=====  ==========================================================

The tag compare uses the raw stored bits. A nonzero syndrome anywhere in the
row cancels the pass, writes the corrected row and replays the pass through
the retry queue, so correction never sits on the hit path.

Client read side
----------------

Each port serves its read bursts in AR order, which the specification allows
because bursts with different IDs may complete in any order, and which keeps
same-ID order without any tracking per ID. The splitter cuts the oldest
unsplit burst into line requests and gives each line the next of the port's
64 reorder slots, in ring order. The slot number is the request's tag. A
slice answer is written into the reorder buffer at its slot, and the R cursor
reads the slots in the same ring order, so a burst needs no record of its
first slot and a slot is freed when its last beat is read.

A WRAP container of several lines that starts inside a line ends back in
that line. The splitter asks for each line of the container once, and the
burst keeps all of its slots until its last beat. The ring's oldest slot is
then the burst's first line, so the cursor returns to it for the last beats
without a record of its own, and the last beat frees all the burst's slots
at once. Its beats therefore come from one read of each line, with no extra
cycle on R and the same hit latency. A container holds at most eight lines,
so the slots held this way never stop the splitter on their own.

The attributes that the R stream needs (ID, offset in the line, size, burst
type and length, 27 bits) wait in a 64-entry queue in one 64x28 macro per
port. Only the two oldest entries are kept in flops, so that the cursor can
start a burst in the cycle after the previous one ends. A burst that arrives
at an empty queue goes straight to these flops. The macro has a single port,
so AR is held for one cycle whenever a read of the macro is due. Every
queued burst except the one being split holds at least one slot, so a port
holds at most 65 read bursts and the queue never overflows.

The reorder buffer is four single-port banks (half of the line by slot
parity) of 289-bit coded beats. The R data and response come from the
decoder at the bank output, with no R data register. A bank is read only when
the R beat on the bus is taken or there is none, because the macro output
holds until the next read of that bank. A line whose bank is being read
writes its other half at once and the blocked half a cycle later.

Corrected and uncorrectable reorder buffer errors are reported on ``err_o``
as ``ErrBufCorr`` and ``ErrBufUncorr`` events, which carry no line address.
Each port flags at most one beat a cycle, and an ``ia_err_gather`` (see
Error log) counts the flags of all eight ports by kind, so no event is lost
however fast the ports show damaged beats. Each kind is reported at most
two cycles after its first waiting event, which gives the bound of six
cycles from a beat on R to the log for all ports together.

The whole front end (eight ports, crossbars and error merge) synthesized to
14,464 flops and 104 macros in the full build (``make synth-unit UNIT=ia_fe
UNIT_SIZE=full``), against its share of 14,500 flops. That count was taken
before the error merge moved to ``ia_err_gather`` and has not been taken
again.

Write path
----------

A port assembles narrow beats into 32-byte beats with strobes and sends every
line as two beats, one for each half, over one of the two write-data lanes of
its slice. The slice allocates a pool entry on the first beat and returns its
index, and the port then sends the line request carrying it. Each lane ends
in a register at the slice's pool (``ia_pool_lanes``), which holds the beat
with its entry until the row is written. The register takes the next beat in
the cycle its row is written, so a lane still carries a beat every cycle, and
the front end's write registers reach no further than this register. Client data may
hold at most 24 of the 64 pool entries. At that cap lane 0 would take every
entry given back and the line offered on lane 1 would never start, so a
lane 1 that was refused a line while lane 0 started one, or while lane 0 was
idle, takes the next entry (``owed_q`` of ``ia_pool_alloc``). Two lanes per slice let both stash ports
write into one slice in the same cycle, because a single lane would cap the
two ports at 0.875 lines per cycle against the 0.939 the stash target needs.

A burst stays in the port's B queue from AW acceptance until its B is sent.
AW to B takes about 15 to 25 cycles for a full-line write, while such a burst
streams in two cycles, so every port keeps 16 bursts in that queue. The stash
ports also queue up to four line requests ahead of the crossbar, so a slice
that turns a request away while its pipeline is busy does not stop the W
channel.

The write-data offer toward the crossbar (valid, slice and beat) comes from
registers alone. Whether the next W beat merges into the assembled half or
goes to the other half of its line is worked out when the current beat is
taken, and the slice of the assembled line is hashed at the same time.

A WRAP burst whose container is one line and starts inside a half comes back
to that half after the other one. The port then sends the other half as a
middle beat and the rest of the first half as a third beat, which ends the
line. The pool takes a beat for a half that the open line has already written
as a merge into the stored row. It reads the row in one cycle and writes back
the row XOR the coded beat in the next. This is exact because the pool stores
bytes without a strobe as zero, a merge only adds bytes and the check bits are
linear in the data. The read waits until no fill or victim row is written to
the bank, which is then kept from every other source until the write. The
line request follows the last beat, so the line is still written by one
access.

A WRAP container of several lines that starts inside a line comes back to
that line at the end of the burst. The port parks that line on its lane
after the first visit: the last beat of the visit goes out without the last
flag, and the line's open state (pool entry, half sent first, strobe summary)
moves to a parking register. The other lines of the container pass on other
lanes, and the returning beats finish the parked line as in the one-line
case, so its request still follows its last beat and the line is written by
one access. The crossbar lets a port hold a parked lane and a second lane of
the same slice, which an eight-line container needs. Each slice holds at most
one lane reserved for parking, from the offer of that line's first beat, so
the other lane always frees up and two parked lines never wait for each
other.

Slice pipeline
--------------

Every operation on a line passes the slice pipeline, which is the single
point of order for that line. S0 arbitrates among host responses, host
writebacks, install passes, retries, host requests, client requests, the
maintenance walker and the patrol scrubber, in that order, with guaranteed
shares for clients, the walker and the scrubber, addresses the tag row and
makes every tracker lookup of the pass. S1 sees the tag row, the lookup
results and the pass decided in the cycle before, and S2 decides, allocates
and writes the row.

``ia_slice_pipe`` connects the stages, which are modules of their own:

==========================  ==============================================
Module                      Work
==========================  ==============================================
``ia_slice_pipe_arb``       S0 source arbitration, tag read, tracker lookup
``ia_slice_pipe_look``      S1 tag compare, lock checks, walker scope
``ia_slice_pipe_dec``       S2 victim choice, resources and decision
``ia_slice_pipe_row``       tag row write, hit data reads, write acks and
                            counter events
``ia_slice_pipe_maint``     S2 work of a walker pass
``ia_slice_pipe_host``      host side of S2 (see Directory engine)
``ia_slice_pipe_err``       tag error events, error-set table, scrub timer
``ia_slice_pipe_rsp``       read response queue, hit and GO data
==========================  ==============================================

Tracker lookups
~~~~~~~~~~~~~~~

All tracker lookups are made in S0 and registered for S1:

- The line CAM matches the line of every entry and the victim line of
  every entry that holds a dirty victim. A match retries the pass, or lets
  a read join a fill in flight.
- The set CAM returns the ways of the set that entries hold, as a mask. It
  contains the way in P of a miss waiting for its fill and the way of a
  write hit whose merge is in flight, and an entry keeps its way in the mask
  until it is released.

The tracker shows an entry from the cycle after S2 allocated it, so a lookup
made in the cycle of that allocation misses it.

Older passes
~~~~~~~~~~~~

A pass must retry when its line equals the line or the victim of an older
pass that allocates after the pass's lookup. It must also keep away from the
way that such a pass hit, allocated or installed. The victim of a pass is
only known in S2, so the rule is stated as a check in S0 against the passes
in S1 and S2, and again in S1 against the pass in S2. The RTL meets it with
two cheaper mechanisms:

- S0 never admits a pass to the set of the pass in S1. A line and its
  victim always share a set, so no check against S1 is needed, and the tag
  array forwards the row that S2 writes to the read in S0 of the same cycle,
  so no row bypass is needed either.
- S2 records the line, dirty victim line, set and way of each pass that
  allocates a tracker entry. In the next cycle S1 compares against that
  record the pass that was in S0 during the allocation and so missed it in
  the tracker. A line match retries the pass (or lets a read join the
  fill), and a set match adds the recorded way to the excluded ways. A
  client read hit allocates nothing and holds nothing once decided, so it
  leaves no record.

A pass that finds an older pass of its line in flight retries even when that
pass is younger by age (a replay behind a new request). The younger request
then queues behind the older slot, so nothing starves.

Victim choice
~~~~~~~~~~~~~

Victim choice excludes disabled ways, ways in P, every way in the set CAM's
mask and the recorded way of the older pass. A fill install counts as a pass
that uses its way, and the RTL covers it through the tracker, whose entry
stays in the mask until the install pass has written the row.

A partial write that hits is ordered in S2, where its acknowledgement can be
sent, while the merge finishes later in the data path. The RTL keeps both
readers and victim choice off that line through the tracker. A write hit
takes a tracker entry, whose line is matched by the line CAM and whose way is
in the set CAM's mask until the merged line is written, so no separate merge
table is built. When no way is left, a client read is served without
allocation and a client write or stash is written through.

The quota flags enter victim choice in S2 straight from the quota unit's
output registers. Eligibility and the classes are masks over the 16 ways. A
way ranks by its class (invalid, then over its partition's maximum, then the
rest), then by having no holder, then by RRPV, and the lower way wins a tie.
Every pair of ways is ranked at once, and the way that outranks every other
candidate is the victim, so the flags pass through one pair term and one AND
across the ways rather than a chain of narrowing steps. A host request
pass (``host_req_i``) that finds no eligible way while some way is usable
raises ``override_o`` and takes new candidates, except when its partition is
at its maximum and the set holds a line of that partition, which it then
waits to replace. The candidates are the usable ways that are not
protected, or every usable way when all of them are protected. The same
ranking picks among these candidates beside the pick among the eligible
ways, and ``override_o`` selects between the two picks last, so the
override decision is not in series with the ranking. Below the maximum the first mask is
always empty, because such ways would have been eligible. The pipeline
counts an override only when the pass allocates, through the same
QUOTA_OVERRIDE event in both cases.

The row write of an allocation ages the candidates that hold a line
(``age_mask_o``) by ``age_amount_o``, which is 3 minus the highest
re-reference value among them, the victim included. Nothing ages when a
candidate is already at 3 or when the victim is an invalid way. The highest
value is one OR across the ways for each of the values 1 to 3, formed beside
the ranking for the eligible ways and for the override candidates, and
``override_o`` selects between the two amounts as it does between the picks.
An invalid candidate is always the victim, so its presence alone zeroes the
amount. A victim chosen by its class or by having no holder therefore
leaves the order of the other lines as it was.

A pass that meets tag errors writes back the corrected row with every
uncorrectable way disabled. The ways with correctable and uncorrectable
errors go to S2 as two 16-bit masks. ``ia_part_repl`` takes the lost ways of
the row as ``drop_i`` and subtracts from each partition the number of them
that name it, in the same cycle as the other counter updates, so one pass
can take several lines from several partitions. ``ia_slice_pipe_err`` turns
the masks into one event per damaged entry, through an ``ia_err_gather`` (see
Error log) in groups of four ways, and holds S0 while events wait. Only the
passes already in S1 and S2 can then add to the backlog, which stays below
64 events.

An access that meets its line pending a fill counts as a hit, like a hit in
the array. That covers a read that joins another read's fill through the
tracker and a later beat of a FIXED burst.

Stash passes take their tracker kind from ``ia_stash_engine`` in S2. A hit
becomes a write hit, whose full-line merge overwrites the line, a miss with a
victim becomes an allocation without a fill, and a miss without one a
write-through. The engine gives the write-through reason (WtAtMax when the
partition is at its maximum and holds no line in the set, WtNoWay otherwise)
only for a pass that completes. A stash hit on a line with host sharers is
decided by the directory engine, like a client write, which sends the
back-invalidates and holds the pass until they are answered. A stash that
lacks a tracker entry or pool entry takes the common retry path, so
resources never cause a write-through.

A stash that allocates or overwrites a line sets the spare bit of its tag
entry, which marks a stashed line that no client read has hit yet. The
first client read hit clears the mark and sets the re-reference value to 3
instead of 0, so a header that a core has read is the first line of its set
to go. In the same row write the line moves to the reader's partition when
the two partitions differ, the reader's partition is below its maximum and
the line's partition is not protected, and both occupancy counters change in
that cycle. A client write hit also clears the mark, and host passes leave
it alone.

Retry queue
~~~~~~~~~~~

A new request takes its retry-queue slot when it enters S0 and keeps it
until its pass succeeds, so the full condition counts passes in flight and
the age of the slots is arrival order. The queue replays its oldest woken
entry, except that the woken entries of the line of a turn of the clients
go first (see the turn below). The order check compares a pass in S1 with every older slot of its
line. A pass that involves a write waits behind all of them, and a read
waits behind the older reads of its own port. Reads of one line from
different ports may pass each other. The port of the pass is taken from its
own slot, which it holds in S1. A slot counts for the check while its own
pass is in flight, including the cycle in which the arbiter picks it for
replay, because it stays valid until the pass succeeds. Marking it as
replaying first would let a younger request to its line complete ahead of
it, which the pipeline model showed.

Reads of one port must not pass each other, because the beats of a FIXED
burst and same-ID bursts of one line are separate line accesses. In
host_victims_tight with seed 37, on the design before this rule, the fourth
beat of a FIXED burst came after the fill data and waited for the install.
The fifth beat arrived as a new request after the install, hit and read the
line at once. A RdOwn that had also waited for the install was granted
next, and its agent stored to the line and gave it back with DirtyEvict
before the fourth beat's replay, so the fourth beat returned the agent's
data and the fifth the older data. The rule holds a read back only while an
older read of its port and line still has a slot, which a stream of hits
never has, so the hit_latency and throughput tests of ``make test`` still
measure 10 cycles and 3.13 lines per cycle.

When the oldest waiting entry fails for lack of a tracker or pool entry,
freed entries of that kind are held for it (see Progress rules).

Progress rules
~~~~~~~~~~~~~~

Three kinds of requester can be owed the tracker entries and pool buffers
that free in a slice. The decision stage keeps one record for each:

=====================================  ===================================  ==================================
Registers in ``ia_slice_pipe_dec``     Set when                             Cleared when
=====================================  ===================================  ==================================
``wh_trk_q``, ``wh_pool_q``,           the oldest retry-queue pass fails    that pass is replayed
``wh_slot_q``                          for lack of an entry or buffer
``walk_wait_q``, ``walk_wait_set_q``   a write-back of the set that the     the walker allocates, the walker's
                                       walker is working on finds no        record leaves that set, or the
                                       entry or buffer                      walk ends
``host_wait_q``                        the host request misses, has a       the next pass of the request
                                       usable way and finds no entry or
                                       buffer
``host_first_q``                       the host request is the first of     the walker is the first of the
                                       the two to wait                      two to wait
=====================================  ===================================  ==================================

The rules are:

- While the walker or the host request is owed, no client pass takes a
  tracker entry or a pool buffer, and host data takes only the reserved
  last entry of the tracker, which the tracker gives to host data before
  any other.
- Of the walker and the host request, the one that began to wait first
  allocates first.
- The walker and the host request do not wait for the oldest client pass.
  The client withholder takes the next entry that neither of them is owed.
- A client pass turned away by these rules is woken by the next release or
  freed buffer, as for any lack of resources.

Only a write-back of the set in the walker's record is owed, because the
passes of higher sets that are already in flight are repeated anyway, and
an owed walker that has moved on would hold back every client for
nothing.

When the walker or the host request first waits, every common tracker entry,
or every pipe buffer it needs, belongs to a transaction in flight. At most
two of them must release, one for the requester that goes first and one for
itself, so the entry is free no later than the end of the longest of those
transactions. The walker comes back within 15 cycles (its slot within 7
and the trip of 8). The host request naps at most 15 cycles and wakes at a
release or a freed buffer, gets its slot within 16 cycles (see Host passes)
and takes 8 cycles through the pipeline. Each wait therefore ends within
that longest transaction plus 54 cycles, the figure that Maintenance
operations in the interface specification gives for a write-back. The Host
coherence port section gives the host request 111 cycles, which counted a
revisit of 72 cycles and still holds. Client misses that arrive meanwhile
do not extend either wait. Before these rules the walker took an entry only when one
was free at its pass and no client withheld it, so misses that kept every
entry busy delayed a CLEAN for as long as they went on.

The records add 3 + SetBits flops to each slice, and the share of the host
request in S0 (see Host passes) adds 4. Neither has been through synthesis.

Host rules
~~~~~~~~~~

The models also settle rules for the host side, which the directory engine
follows:

- A host writeback whose line matches the line or victim of an older pass
  is held in lookup until that pass has allocated, and is then absorbed by
  its entry (sharer bit cleared, data taken, WbCmp sent). It never enters
  the retry queue. In the RTL the writeback stays at the host port and is
  replayed, and the victim hold that the older pass opens is visible to its
  S1 lookup.
- Each side of the host link drives a link-ready level, and neither side
  grants credits or sends a message before both levels are high.
- Host passes take the same S0 set gate as every other source (no pass to
  the set of the pass in S1), because the default run of ``pipe.m`` assumes
  it.

Maintenance walker
~~~~~~~~~~~~~~~~~~

Each slice has its own walker (``ia_maint_walk``). The start pulse from the
configuration unit sends it through the sets of the slice in order, one pass
per set, and the operation's scope stays on the configuration inputs until
the slice reports done. Walker passes enter S0 below client requests and
above the patrol scrubber. While a walk runs the walker has a share of one
slot in four (WalkShare in the interface specification). A walker pass that
has waited 3 cycles takes the next slot it can enter, ahead of everything
but a scrubber share due in the same cycle. A scrubber share can take that
slot, and the set gate (no pass to the set of the pass in S1) can cost a
cycle both before and after it, when the pass ahead and the scrub read are
of the walker's set. A walker pass therefore gets a slot within 7 cycles,
which the assertion ``MaintSlotWithin7`` in ``ia_slice_pipe_arb`` checks,
and under a saturating load the walk of a slice takes about 4 cycles a set.

The share costs nothing when no operation runs, because the walker only
asks for slots while it has sets to offer. During a walk under a saturating
load, client and host passes lose one slot in four. The walker takes the
same number of slots at any load (one a set and one a revisit), so the
share changes only how soon it gets them. An earlier share of one slot in
64 made a walk of the reduced build's 256 sets take about 15,700 cycles
under read misses of all eight ports.

The assertion ``MaintShareOneInFour`` checks that two walker boosts are at
least four cycles apart. The share counter is 2 flops a slice, 4 fewer than
before.

The walker's share changes the host request's share (see Host passes). The
set gate costs a boosted host request a cycle after every boosted share that
took a pass to the request's set, and not only once. With boosts of the
walker every four cycles, a pass to the request's set, two walker boosts
and one scrubber boost can take seven slots in a row: gate, walker, gate,
scrubber, gate, walker, gate. A stress of the arbiter alone (all sources
always valid, passes to four sets only) showed this, with 21 to 28 failures
of ``HostRequestSlotWithin16`` in each run of 200,000 cycles with the host
request boosted after 12 cycles, and 1 or 2 with the walker's earlier share
of one slot in 64. The host request is therefore boosted after 8 cycles, and
the same stress then ran 12 times without a failure.

A walker pass carries no line address. In S1 the line address of every way is
rebuilt from its tag, the set and the slice number and compared with FIRST and
LAST, or the way's partition is compared with PART, and the scope vector is
registered into S2. There ``ia_slice_pipe_maint`` picks one piece of work for
the pass from the ways in scope that are resident and not held:

=================  ==========================================================
Work               Ways
=================  ==========================================================
Invalidate         clean ways with no host sharer, all of one partition in a
                   single row write (INVAL and CLEAN_INV)
Write back         the lowest dirty way (for INVAL and CLEAN_INV only one with
                   no host sharer, for CLEAN one with no owner, unless the
                   walker snooped the way before), which is then marked clean
                   (CLEAN, or a host holds it) or invalid
Snoop              the lowest owned way (CLEAN, directory engine client-read
                   pass, BISnpData) or the lowest host-held way (INVAL and
                   CLEAN_INV, client-write pass, BISnpInv to every sharer),
                   once per way
=================  ==========================================================

A write-back takes a tracker entry of kind ``TrkMaintWb`` (owed to it as
Progress rules describe), which uses the eviction's victim path: the line is read on data port B into a pool entry and
written to memory, and the entry keeps the line and its way locked until the
write response. INVAL writes dirty data back in the same way as CLEAN_INV.

Host-held lines are snooped in place rather than evicted into a held victim.
The line stays resident and its way stays held by the host hold until every
answer is in, and returned data merges into the line as for a client access.
The walker sees that way as held, waits for it, and writes the line back or
drops it on a later visit. Held victims would leave the set, so the walker
could not wait for their answers.

The walker visits a set again while any way in scope is pending (state P),
held by a tracker entry, a host hold or the pass ahead, or still has work that
the pass did not finish. Such a way may carry a write ordered before the
start. Pass outcomes are registered before they steer the walker, and a
revisit sends the walk back to that set. Passes for the following sets that
are already in flight are repeated, which is harmless.

``ia_slice_pipe_maint`` keeps one record of the set that the walker is
revisiting, because the walker returns to the lowest set with work and
finishes it before it moves on. The first pass that leaves work in a set
writes the record:

=================  ==========================================================
Field              Meaning
=================  ==========================================================
``rec_set_q``      the set
``rec_care_q``     ways that held a line in scope (pending, clean or dirty)
``rec_pend_q``     of those, ways pending since that pass
``rec_done_q``     ways whose line the walker wrote back or dropped
``rec_snoop_q``    ways whose holders the walker snooped, counted when a
                   hold entry was free for the snoop
``rec_lock_q``     ways with work left after the last pass of the set
=================  ==========================================================

Later passes of the set leave out every way outside ``rec_care_q``, every way
in ``rec_done_q`` and every way that went pending after the first pass, all
of which hold lines allocated during the operation. A way in
``rec_snoop_q`` is not snooped again, and its dirty data is written back
even while a host holds the line again, which the write-back then leaves
resident and clean. The pass that leaves no work clears the record, and a
pass of a lower set takes it over.

The record alone did not bound the walker. A way that a stream of client
writes, or two agents taking a line from each other, keep busy is held by a
new transaction at nearly every pass, because the next transaction enters
the pipeline ahead of the walker's revisit. The decision stage therefore
holds back client passes and host requests that hit a way in
``rec_lock_q`` (they wait on a row write of the set, and every walker pass
of the set counts as one), so only the transaction already in flight and
the walker's own snoop can hold the way. A host request that already locks
the line for its own back-invalidates is let through, because the walker
is waiting for it.

The same stage keeps one claim for the slice's host request. A request that
misses and finds no usable way claims its partition's lines in the set at
its maximum, otherwise every way of the set. A request whose line is
resident or pending, and which is not granted at its pass, claims the
line's way (see Host passes). Client passes that hit a claimed way wait,
and client misses leave claimed ways out of the victim choice, until the
request passes again. The record with its lock adds 1 + SetBits + 5 x 16
flops to each slice and the claim 1 + SetBits + 16. With both,
``make synth-unit UNIT=ia_slice UNIT_SIZE=full`` counted 19,432 flops and
estimated -215.2 ps of setup slack on a path from the quota flags into the
tag array write data, against 19,390 flops and -86.0 ps for the slice
without them in the same kind of run. In ``make synth`` of the whole block
the same path keeps +55.7 ps, and the worst slack is +55.1 ps on a front-end
read path. ``make synth-unit UNIT=ia_slice UNIT_SIZE=full`` counted 19,287
flops in the slice with the record and the host override at the maximum,
and estimated -31.7 ps of setup slack on a path from the quota flags into
the tag array write data, against -27.5 ps for the slice before these
changes in the same kind of run. That run places the quota flags at the
slice ports, so its slack is not that of the whole block.

When the last outcome is in, the walker takes a snapshot of the busy tracker
entries and pulses done once each of them has been released, which its
assertion ``DoneAfterDrain`` checks. Tracker entries
cover every write-back up to its write response, including evictions made
just ahead of the walker (DR8). Walker passes are not counted as hits or
misses. An invalidated way leaves its partition's occupancy in the cycle of
the row write, so one partition leaves per pass, by a count given to
``ia_part_repl``.

The operation is captured at the start pulse, so the decision at S2 does
not depend on the configuration inputs.

The following figures were measured before the slice pipeline was split into
its stage modules and before the other changes described here, and have not
been taken again. The slice unit test measured 263 cycles for an operation
that finds nothing to do in the reduced build (256 sets), against the bound
of 576 cycles (``slice`` line of the unit suite). ``make synth-unit
UNIT=ia_slice UNIT_SIZE=full`` counted 19,339 flops in the slice, of which 64
were in the walker, against 19,221 for the slice before the walker in the
same kind of run.

Quota unit
----------

``ia_quota`` adds the four slice counters of each partition and compares the
18-bit total with QUOTA_MIN plus the guard band and with QUOTA_MAX in one
cycle, and the flags go to the slices from its only register stage. The 32
sums are built in parallel, so the path is one four-input 16-bit add and a
19-bit comparison. Every further stage would add four lines to the band and
576 flops for the registered totals, so we kept one. ``make synth-unit
UNIT=ia_quota`` gives 64 flops and 6,947 cells, with the 360 MHz clock met by
155 ps in the estimate of the layout, after the quarter period that the
constraints give the wires from the slices. The band of 7 lines follows from
the single stage, as the interface specification derives.

The unit reads a slice counter above 32,768 as zero while that slice reports
approximate counts, because a decrement after an uncorrectable tag error can
take a counter that never counted the way below zero. An assertion checks
that no exact counter goes above that value.

Miss path
---------

The tracker allocates at S2 and every entry runs its own small state machine.
A fill lands in its pool entry, is written into the way reserved in P, and
only then asks the pipeline for an install pass that moves the way to C or
D. Readers are answered from the pool as soon as the fill is there. A dirty
victim is read from the data array into its own pool entry before the new
line's data is written into the same way, then written to memory. Its
address stays locked until the write response arrives, so a later read of it
cannot reach memory first.

The pool is stored a beat per row with SECDED, 321 bits a row, in four banks
interleaved by entry. Allocation steers new entries to free banks so that
ingress, fill, install, victim and memory traffic proceed in parallel.

An entry is freed as soon as its data has been read for the last time:

- A fill entry is freed when its tracker entry releases, because a read miss
  with a dirty victim reads its fill twice, once to answer and once to write
  the data array.
- A victim entry is freed by the memory writer when it reads the second
  half, and so is the client data of a write-through.
- Any other client data entry is freed by the out engine that reads its last
  row into an out slot.

Without this, the client share of 24 entries would wait for the write
response of every victim, which is what limited the stash rate once each
stash evicted a dirty line.
Host data entries used as client data are freed by their reader in the same
way. The pool passes every free of the cycle, up to four, to ``ia_dir_hdat``,
which releases the slot of a host entry.

The pool and the memory port of a slice are the memory interface
(``ia_mem_if``). It holds the pool banks and the mux in front of their
ports. The allocator, the client lanes, the readers, the out engines and the
memory writer are submodules of it. The rows that do not come from a
client lane are made in ``ia_pool_fill``: the fill stage behind the memory R
channel, the victim lines taken from data port B with their held second
half, and the host data beats. Each row is coded there, and the unit drives
the AR channel as well. The write responses, the error events and the
ordering checks of the memory channels stay in ``ia_mem_if``.

Writers take the pool banks first: host data beats, the second half of a
victim, fill beats, row merges, the two lane registers and the first half of
a victim. The second half of a victim waits while a host beat takes its bank,
and the next victim line waits with it. The port B handshake avoids every
bank that a writer holds a row for in its registers, whether or not that
writer goes in the cycle, so it depends neither on the beat pairing of
``ia_dir_hdat`` nor on the other writers' arbitration. A beat accepted into a lane
register has its entry allocated at once. The allocator keeps the other
lane's candidate off the bank of a registered beat, so the two lane
registers never write the same bank, and a reader waits while its entry still
has a beat in a lane register. Three readers (``ia_pool_readers``) share the
banks that are left. The two out engines feed the data
array write port and the response port, and the memory writer feeds the
memory W channel. The memory writer goes first, because in steady stashing
every line leaves the slice through it. An out engine that has lost its bank
to the memory writer four times without a grant goes ahead of it, so an
install waits a bounded time. The two engines alternate between themselves.

The out stage holds three lines in flops. A response moves from its slot into
an output register, so the slice's miss responses leave from flops, and the
tracker hears of the answer when that register is taken.

These three line slots bind the write rate. A slice writes at most one full
line from the pool into its data array every two cycles, so the four slices
take at most 2.0 full-line writes per cycle together, and eight client ports
cannot all write at their W channel rate of 0.5 lines per cycle.

Data array
----------

The data array has eight single-port banks of 578-bit lines, selected by the
low set bits. Port A carries hits and merge reads, port B carries victim
reads and W carries writes. The request queues, the order state of the write
entries and the bank arbitration are in ``ia_data_sched``, which hands
``ia_data_array`` one read on each lane and at most one write in each cycle,
each with its line key. ``ia_data_array`` holds the banks with their enables
and addresses, the lanes, the check-bit decoding and encoding, poison and the
error events.

- Port A: macro, raw register, correction. The corrected line goes straight
  to the response queue of the pipeline, which registers it.
- Port B: macro, raw register, correction (``ia_data_bout``). The raw
  register also holds the line until the pool takes it, so both the victim
  data and the error log start from a register rather than from the macro.
- W: two write entries (``ia_data_wbuf``). The coded line of each entry and
  its strobes are written into a RAM of its own in the accept cycle and read
  back in the next, and the RAM output then holds them until the entry
  leaves. A write issues one cycle later than it
  would from flops, and the port takes at most two writes every three cycles.
  A single-bit error in this RAM is corrected on the way to the bank, and a
  double-bit error poisons its beat. Either is logged as ``ErrBufCorr`` or
  ``ErrBufUncorr`` in the cycle the entry is written into its bank.

A write goes when every older read and write of its line has gone. A partial
write reads the stored line in lane A, merges the bytes without a strobe in
the third cycle and writes the coded result. When neither entry has waited
past its limit, the write entry is chosen among the ready ones before the
reads take their banks, so the write data and key do not depend on the read
requests of the cycle. If the chosen entry's bank is taken, no write goes in
that cycle. A port A read that meets an empty queue issues in its own cycle,
because the pipeline's hit response credits cover a fixed round trip, and a
cycle more held a slice to 0.80 hit reads a cycle in the slice unit test.
The bank is not chosen from the pipeline's late read decision. The row stage
also sends a hint (``a_hint_i``), made from the S2 registers alone, that a
hit read of the request's line may come. On the hint, and with the queue
empty, the array reads that bank, and the read valid only decides whether
lane A keeps the line. A hinted read that does not come costs the bank for
that cycle. A read without the hint waits in the queue, so the hint changes
timing and bank use but never a result.

The tag array registers every row write in a stage register, so the
check-bit encoder and the macro write data sit behind a register rather than
on the path from the pipeline's row decision. In the next cycle the staged
row goes to its bank when no read or buffer drain uses it, and otherwise into
a buffer of one row, which drains when no read uses its bank. A staged row of
the buffered set replaces the buffered row. Reads stop for one cycle when the
next cycle would start with the buffered row and a new staged row of another
set in the same bank. A read of the set written in the same cycle takes the
staged row, and a read of a staged or buffered set takes the buffered row in
the next cycle. The stage and the buffer hold two rows in flops, as the
two-row buffer did.

Arrays
------

=================  ========  ==============  ======================
Array              Per       Logical size    Macros
=================  ========  ==============  ======================
Tag                slice     2048 x 768      24 of 256x256
Data               slice     32768 x 578     512 (256x256 x2,
                                             256x34, 256x32 per
                                             256-row group)
Data write entry   slice     2 x 642         6 (64x256 x3 per
                                             entry)
Line buffer pool   slice     128 x 321       64-deep macros
Reorder buffer     port      128 x 289       64-deep macros
Read burst queue   port      64 x 27         one 64x28
Event counters     block     2 x 32 x 240    20 (64x28 and 64x20
                                             per kind and bank)
=================  ========  ==============  ======================

All arrays over 4,096 bits go through the RAM wrapper ``ia_ram``, which tiles
them onto the platform's single-port fakeram macros. Smaller ones are flops,
with three exceptions that the wrapper is told to place in macros. The read
burst queue would otherwise take 1,728 bits of flops in each of the eight
ports. Each data write entry is declared with eight rows, of which only the
first is used, which trades macro area for about 1,300 flops in each slice.
The entry's 64 strobes share its row with the coded line, so they take no
flops, and the 642-bit row fits three 64x256 macros. The event counter columns would take 1,536 bits of flops each.

Timing and size
---------------

The block is built for 360 MHz (2,778 ps) at the ASAP7 slow corner. Paths
that crossed a unit boundary with a long decision on each side now stop at a
register:

========================================  ========================================
Path                                      Register
========================================  ========================================
Front-end write register, crossbar, pool  beat register of each write-data lane
allocation, data array enables            (``ia_pool_lanes``)
Slice ``more`` into the host port's       ``dbi_more_q`` (``ia_dir_hold``) and
arbiters                                  ``drsp_more_q`` (``ia_slice_pipe_host``)
Host data input, beat pairing, pool       none: the handshake is worked out from
bank, data array port B handshake         the pool writers' registers
Pipeline row decision, tag check-bit      tag stage register (``ia_tag_array``)
encoder, tag macro write data
Pipeline read decision, data array        none: the bank is read on a hint from
port A issue, data macro enables and      the S2 registers, and the decision only
addresses                                 steers lane A (``ia_data_array``)
Outbound host credit count, slice         ``have_credit_q`` (``ia_host_out``)
readies
========================================  ========================================

Two paths inside a unit were shortened without a register. The victim
choice ranks every pair of ways at once (see Victim choice), and the
occupancy counters form their four possible counts before the allocation
decision selects one. The reorder buffer of each client port keeps its
read bank one-hot, so the R data mux has no decode in front of it.

``make synth`` of the full build gives the following. Flops are storage
cells outside macros. The run was made before the occupancy counter and
reorder buffer changes above, and with them the trial block (``make pnr
PNR_STEPS=synth``) moved as given in the second table.

=========================================  ===============================
Figure                                     Result
=========================================  ===============================
Flops per slice                            19,892 to 19,893
Flops of front end, host port and          19,909 (14,483 + 1,449 + 3,977)
configuration unit
Worst setup slack, estimate of the layout  +7.6 ps
Worst path of the netlist before repair    -2,093.9 ps
Run time                                   1,344 s on three threads
=========================================  ===============================

The estimate's worst paths are the following, as the synthesis report
lists them. Before these changes the worst was +44.7 ps, on the quota flags
into the retry queue of slice 3, and the reorder buffer paths below kept
+89.4 ps with the same RTL, so that part of the change is the synthesis
run's own spread.

=====  ==========  ============================================================
Rank   Slack (ps)  Path
=====  ==========  ============================================================
1      +7.6        reorder buffer bank register to client R data (port 0)
2      +11.7       the same on port 2
3      +14.6       the same on port 3
4      +22.0       the same on port 6
5      +41.1       S1 set register into the tracker's CAM response (slice 0)
6      +42.1       S2 set register into the retry queue's ready bits (slice 2)
7      +52.3       the same in slice 1
8      +52.5       the same, another ready bit
9      +103.7      APB address into the configuration unit's counter read
10     +114.9      APB address into the configuration unit's read data
=====  ==========  ============================================================

=================================================  ==========  ==========
Trial block, ``make pnr PNR_STEPS=synth``          Before      After
=================================================  ==========  ==========
Worst setup slack, estimate of the layout          -15.9 ps    -12.7 ps
Row register into the occupancy counters           +5.8 ps     not among
                                                               the worst
Worst path of the netlist before repair            -578.3 ps   -783.9 ps
=================================================  ==========  ==========

The trial block's worst estimate is the quota flags' way from its own
register to the slice port. Before repair its worst path went from the S2
row register into the occupancy counters, and it now runs from a data array
write entry's key through the bank choice into the bank enables, which
drive all 64 macros of a bank. In the full build the netlist's worst path
before repair is of the same kind (write entry key to a data macro address),
in place of the path from the walker's record through the pipeline's read
decision. These paths are left to buffering in the estimate, where none of
them is among the worst.

Directory engine
----------------

Each slice decides host messages in S2 of its pipeline, with the same tag
row, tracker lookup and older-pass record as a client pass. The host side
of S2 is ``ia_slice_pipe_host``. It holds the decision logic, the host holds
of the slice, the host data beats and the three outbound channels.

Host passes
~~~~~~~~~~~

A host message stays at the head of its channel in the host port while its
pass runs, and the slice takes it in S2 when the pass completes. Each of
HREQ, HWB and HRSP has at most one pass in flight. A pass that cannot
complete leaves its message at the port and its channel naps for 15 cycles,
or until a tracker release, the end of a host hold, the last answer to a
request's snoop, an install or a freed pool entry, whichever comes first.
Host passes take the S0 set gate like every other pass.

A host request ranks below replays of the retry queue in S0, and every
release wakes the replays that wait for it, so under a stream of releases
the replays could take every slot. A host request that has waited 8
cycles for a slot therefore goes ahead of everything but a due share of
the scrubber or the walker. In the next eight cycles those shares can take
three slots (two of the walker and one of the scrubber) and the set gate
four more, one before the first and one after each share that took the
request's set, so it gets a slot within 16 cycles, which the assertion
``HostRequestSlotWithin16`` in ``ia_slice_pipe_arb`` checks. No test has shown a host request starved of
slots without this share. It is there because the bounds of the
interface specification count on the slot.

The slot alone does not get a host request its line. A request whose line a
client write holds naps, and the release that ends the write wakes it
together with every client write that waits for the line. The woken writes
replay ahead of the request, and the first of them takes the line again
before the request's next pass. A traced run of host_case_hit_wait at shift
1 on the design before the claim shows it. In the request's first 1,000
cycles the line was released 63 times, each release was followed three
cycles later by a client write that started on the line, and all 95 passes
of the request came after such a start and found the line locked. The
request reached the decision stage two cycles behind the write, because
replays rank above host requests in S0 and the set gate holds the request
back for a cycle more. The decision stage therefore gives the request the
slice's claim register at every pass that does not grant it and finds its
line resident or pending, with the line's way: the hit way, or the pending
way that the lookup stage records beside it (four flops). Client passes that
hit the claimed way wait on a row write of the set, as for the walker lock,
and client misses leave the way out of the victim choice. Only the
transactions in flight at the request's first pass then hold the line, and
the request is granted by its first replay after their last release. The
granting pass drops the claim, and its directory write of the row wakes the
waiting passes, which then find the grant hold and wait for the GOAck. The
host port keeps the request at the head of HREQ until its grant, so a claim
never outlives its request, which the assertion ``ClaimHasRequest`` checks,
and reset clears it.

The claim holds back client passes only. Fills, installs, host writebacks
and answers, which finish the transactions in flight, pass it, and so do
the walker's passes, so a walker lock on the way adds only the walker's
work on the set. A request that hits needs no tracker entry, so the
entries owed to the walker and to the host request are not involved, and
a request whose line is pending becomes a hit when its fill installs.
Client writes that wait for the claim keep their slots and their age order
in the retry queue and are placed after the grant, which the specification
allows because none of them has been ordered. A stash that hits waits as a
write does, and a stash or write miss in the set cannot evict the claimed
way, so it takes another way or writes through. Client read hits wait too,
although they hold no lock, because the claim is kept per way and not per
kind of access.

``make synth-unit UNIT=ia_slice UNIT_SIZE=full`` counted 19,923 flops in the
slice with the hit claim against 19,919 without it in the same kind of
run, and estimated +24.5 ps of setup slack on a path from the quota flags
to ``hwb_ready_o``, against +47.8 ps on the same kind of path before. That
run places the quota flags at the slice ports. ``make synth`` of the whole
block was not run again.

Host agents that ask for one line one after another could keep it claimed
for as long as they went on, since each request reached its slice while
the previous grant's GO lock held the line and claimed it at its first
pass. A grant of a resident or pending line whose client accesses wait in
the slice therefore begins a turn of the clients (Slice actions in the
specification). We take the waiting accesses from the retry queue, which
holds every client access from its acceptance to its start. A host request
pass in S1 asks the queue whether any slot holds its line, with the line
comparators of the order check, and the answer goes to S2 in one flop
beside the other lookup results. No record of earlier passes is kept, so
host request passes of other lines in between cannot clear it, and the
decision stage only adds the registered answer to the grant. An access
whose first pass is still in S0 counts as waiting, because it will find
the grant's lock. The answer also counts a client pass that starts in S2
in the cycle of the host pass's lookup, which can begin a turn that no
access needs. That turn ends at the next client start on the line or after
its 63 cycles, which the host bounds already allow for.

``ia_slice_pipe_turn`` keeps the turn beside the claim, and the claim's set
and way name the owed line while it lasts. While the turn is up, host
request passes set no claim, and a pass of the owed line reports its line
locked to the directory engine, so it is neither granted nor snoops. The
turn ends at a client start on the line's way, at a miss allocation into
it, at a walker clear of it or a tag error in the set, or when its count
of 63 cycles runs out. The count is loaded again in every cycle in which
the owed line is held, that is, while it has a host hold or a walker lock
or while a client access of it sleeps on a lock (below). The host hold
table tells of its holds through a second compare of its entries, against
the claim's set and way, beside the S1 lookup. It counts an ended hold
until its release has been announced, because the passes that sleep on a
hold wake only at the announcement. The client accesses of the owed line
sleep on the GO lock of the grant that began the turn and make no pass
while it lasts, so a count driven by passes could run out under a late
GOAck.

Once the line is free, the count waits for the replay of the client
accesses that the release woke. It starts at the first client pass of the
owed line that reaches S2 and finds the line neither held nor locked by a
transaction, its fill not pending and no older access of the line ahead
(the tracker lock, pending and order results that S2 already has), or in
the first cycle in which the retry queue has no slot of the line woken or
in flight, and at the latest after 23 free cycles. One 7-bit count does
both: values from 85 down to 63 are the wait, a start jumps it to the
turn's 63 cycles, and it is loaded with 85 while the line is held. The
cap keeps the host bounds off the replay's slot, which no stall of the
pipeline can then lengthen. Passes that wait for a tracker entry, a pool buffer or a
hold entry are woken by every release and fail again at once while slow
fills keep the client entries, so in age order they can take every replay
slot for as long as releases keep coming. The retry queue therefore
marks the slots of the owed line, from a registered compare of each slot's
set and tag against the turn's (the turn keeps the tag of the granting
pass's line), and offers the oldest woken one of them ahead of every other
woken slot until the count starts. The two picks are made in parallel
from the same age matrix and chosen at the end, which adds one
multiplexer to the head path. Once the count runs, every slot replays in
age order again, because two read hits of the line that keep failing for
a response credit would otherwise take every replay slot until the count
ran out. The queue also tells the S0 arbiter when its head is a slot of
the owed line. A retry ranks below host answers, host writebacks and
installs, so the arbiter counts the cycles in which that head waits, and
after 4 of them puts it ahead of everything but a due share of the walker
or scrubber and a boosted host request. Each of these, like the pass
before the boost, can cost one cycle of the set gate, and they take at
most one slot in four, one in 64 and one in 11, so the replay has its slot
within 16 cycles (assertion ``TurnReplaySlotWithin21`` checks the 21 that
the specification counts). The turn costs 49 flops: the turn, the 7-bit
count and the 21-bit tag in ``ia_slice_pipe_turn``, the retry queue's
answer in the lookup stage, one flag per slot in the retry queue, and the
3-bit wait in the arbiter.

A replay of the owed line can find the line locked by a transaction that
the access itself caused, typically the write into the line of the dirty
data that its own snoop brought back, or of a writeback that the snoop
absorbed. That pass starts nothing, and the access sleeps until the lock
is released, after which it needs a replay slot again. The retry queue
therefore reports when a slot of the owed line sleeps on a release of its
line or a write of its set, and the turn counts the line as held while it
does. The count stays at 85 and the queue keeps offering the line's woken
slots first, so the replay after the release again comes within 24 cycles
and the count starts only after it. The report is the compare of each
slot's set and tag against the turn's, which already feeds the registered
marks, ANDed with the slot's wake condition and ORed over the slots. It is
combinational and adds no flop, and ``make synth`` counts 19,977 flops in
each slice with it, as without it.

A slot sleeps on its line or set only behind a lock of the line or of its
set, and the release of such a lock wakes it: a tracker release or the
announced end of a hold wakes the line, and a row write or a walker pass
of the set wakes the set. A walker lock that ends without a walker pass of
its set (if a lower set takes over the walker's record) would leave such a
slot asleep until the second tick of the queue's stale timer, up to two
ticks of 64 cycles later, and the turn's line held until then. We found
this by reasoning and have not seen it in a run.

The slice keeps one turn, so a grant of another line during a turn could
not begin one for that line, and the line could see a second grant before
any of its waiting accesses started. While a turn is up, a host request
pass whose line is resident or pending and has client accesses in the
retry queue, the condition that would begin a turn, is therefore held off
in the same way as a pass of the owed line. It replays and is granted after
the turn ends, and that grant begins the turn of its own line. The slice
holds one host request at a time, so no request of the owed line can be
granted in between. Holding the pass off adds one gate to the lock that
goes to the directory engine, beside the registered answer of the retry
queue.

A turn begun by a host pass whose counted access started in the cycle of
its lookup may see no pass of its own line again. The release of the
grant's GO lock wakes no slot of the line, so the count starts at once and
the turn ends 63 cycles later, and a request of another line that it holds
off waits no longer than that.

``make synth-unit UNIT=ia_slice UNIT_SIZE=full UNIT_KEEP="ia_slice_pipe_turn
ia_slice_pipe_look ia_retry_queue ia_slice_pipe_arb"`` counts 29, 979, 1,462
and 155 flops in those modules and 19,983 in the slice, and estimates
+20.0 ps of setup slack, from the quota flags at the slice's ports to a
ready bit of the retry queue.

The decision itself is ``ia_dir_engine``, a combinational function of the
pass (kind, agent, op), the tag entry of the line (residency, sharers,
owner, dirty), the client lock from the tracker CAM and the older-pass
record, the host hold of the line, and whether a miss could allocate and
whether the message's data is in the pool. It returns whether the pass is
done, the new sharers and owner, the hold to open or update, the
back-invalidates to send, the GO, the WbCmp, where the message's data goes
and the error to log. A second instance decides the eviction of the victim
way of an allocating miss. Client read and write hits ask the engine before
they proceed, so a read of an owned line and a write or stash of a shared
line open a hold and wait for its release. Client misses find no directory
and do not ask.

A decision takes effect only when everything it starts has room: a free
hold entry, a data-array read slot and a response-queue credit for a GO, a
WbCmp queue entry, and a tracker entry for host data. Otherwise the pass is
replayed without effect.

Host holds
~~~~~~~~~~

``ia_dir_hold`` keeps eight holds per slice. A hold locks one line against
every pass except host writebacks and answers, which it absorbs.

=======  ==================================  ==========================
Kind     Opened by                           Ends with
=======  ==================================  ==========================
Grant    GO_S or GO_E                        GOAck of the granted agent
Snoop    host request or client hit that     last answer
         needs back-invalidates
Victim   eviction of a way with sharers      last answer
=======  ==================================  ==========================

A hold stores the line, the way, the agents with a back-invalidate
outstanding and still to send, and for a victim the victim's sharers, owner
flag and dirty bit, because its way is reused at once. S1 looks the hold up
by line and by set. A line match locks the pass, and the ways of grant and
snoop holds of the set are added to the excluded ways of victim choice. The
pass in S1 never shares a set with the pass in S2, so the entry found in S1
is still the line's entry in S2. The sender offers one back-invalidate per
cycle on DBI from a registered choice. When a hold ends, its line is
announced to the retry queue as a release in a cycle the tracker leaves
free, which wakes the client passes that wait on it.

S2 reads both the hold and its back-invalidates still to send. An answer
from an agent whose back-invalidate is still to send, or only offered, has
not been asked for, so the engine logs and drops it like any unexpected
answer.

A host request that must snoop opens a snoop hold marked as the request's,
with the requester in ``grant_agent``, and is replayed. The last answer
leaves the hold in place with nothing outstanding and announces the line,
which wakes the request's channel. The request's replay finds its own hold,
passes it and turns it into the grant hold in the same entry, so the line is
never free between the snoop and the grant, and the request is granted by
its first pass after the last answer. Every other pass of the line
still finds it locked. A requester is never snooped.

GO and its data
~~~~~~~~~~~~~~~

A grant reads the line through data-array port A like a client read hit,
with the top tag bit set and the hold entry in the low bits. The data waits
in the hit response queue, which holds it until both DDAT beats have left,
and uses one of its credits. When the GO is at the queue head, the slice
offers the GO on DRSP (from the grant hold) and after its handshake the two
beats, half 0 first. WbCmp messages come from a two-entry queue and use
DRSP whenever no GO is offered.

A host request that misses allocates a tracker entry of kind
``TrkHostFill``, which fills and installs the line clean and answers no
reader. Host fills never coalesce with client fills and client reads never
join them. The request is granted by a later pass that hits the installed
line. Its partition is the agent's entry in the host-agent partition map.

Host data
~~~~~~~~~

The top 16 pool entries are set aside for host data, one per HWB and HRSP
credit, so the pool's free list starts with 48 entries. A message holds its
slot from its first beat until its data has been used. The host port
returns an HDAT credit when the beat arrives and holds back the credit of a
data-carrying message until its slice reports a freed slot, so the slots of
a slice never outnumber the data-carrying messages that hold a credit. With
the credits returned the other way round, sixteen first beats took every
HDAT credit and no second beat could follow. ``ia_dir_hdat``
pairs each beat with a slot by
agent and line (a new pair takes a free slot) and writes it into the pool
one cycle later. The bank of that write is kept free by blocking, one cycle
ahead, a row merge that would otherwise write it, by holding back the second
half of a victim line in the write cycle, and by stalling a fill beat or lane
write to it in the write cycle. The message's
pass sees its data ready from the cycle after the second beat is written.

Data goes on in a tracker entry that the data pass allocates: a write of
the whole line into its way (``TrkWriteHit``) for a resident line, which
also marks the line dirty, or a write to memory (``TrkWriteThrough``) for a
held victim, an orphan writeback and a snooped line lost to a tag error.
Data for a held victim waits until the tracker has written the block's own
dirty victim. The last tracker entry is reserved for host data passes, and
the tracker gives it to host data before any other entry, so a set whose
ways all wait for back-invalidates still drains and host data never takes a
common entry that is held back for another pass (see Progress rules). Discarded data frees its slot at once. Each freed slot gives
one ``hdat_free`` pulse, at most one per cycle.

Measured size
~~~~~~~~~~~~~

The flops of the host side were counted with ``make synth-unit
UNIT=ia_slice SYNTH_THREADS=2`` at the reduced size, with the host modules
kept through ``UNIT_KEEP``. Every figure of this section was measured before
the slice pipeline was split, the walker was added and the host credit and
snoop hold changes were made, and none has been taken again since.

The slice came to 21,402 flops against 19,948 for the same target on the
design without the host side, so the host side adds 1,454 flops per slice at
the reduced size. Both counts were taken with eight host data slots and
before the pool and data-array changes that moved flop arrays into macros.
With those changes merged, the same target counts 18,486 flops for the
slice with eight slots (18,885 at the full size with ``UNIT_SIZE=full``)
and meets the 2,778 ps clock with 40 ps to spare by the estimate of the
layout. With the 16 host data slots of the current design the same target
counts 18,547 flops for the slice, 930 of them in ``ia_dir_hdat``, and
meets the clock with 70 ps to spare.

The host data input used to reach the data array's port B handshake through
the beat pairing and the pool bank it keeps free. The victim handshake no
longer looks at that bank, because the second half of a victim line now
waits for a host beat in its write cycle, so the beat pairing only feeds the
row merge and the pool banks.

==========================================================  =====
Part                                                        Flops
==========================================================  =====
Host holds (``ia_dir_hold``), 8 entries and the DBI sender  567
Host data (``ia_dir_hdat``), 8 slots and the beat register  599
Rest of ``ia_slice_pipe_host`` (WbCmp queue, GO state)      121
Tracker entry reserved for host data, now allocatable       131
Pipeline registers of host passes and counter events        40
Other units                                                 -4
Total                                                       1,454
==========================================================  =====

Configuration unit
------------------

``ia_cfg`` decodes the APB port and holds the tables, the quota registers and
the control registers in flops, because the front end, the slices and the
quota unit read them all in parallel. Read data and PSLVERR are chosen in the
setup phase and registered, so the port drives them from flops. The error
log, the event counters and the maintenance sequencer are modules of their
own.

Error log
~~~~~~~~~

``ia_cfg_errlog`` takes the sixteen slice sources and the two block-level
sources (host port and front end) into one stage register. There the events
of the cycle are counted per kind and the first one by priority is chosen for
the capture. In the next cycle the counts are added to the saturating
counters, the status bits are set, and the capture is loaded if it is free.
A software clear in the same cycle loses to a new event.

A source port carries one report a cycle, but the data array can see three
errors in a cycle (lanes A and B and a write entry), the memory interface five
(an R beat, a B response and three pool readers) and the front end eight.
These units put their events through ``ia_err_gather``, which keeps a
counter per kind and the set, way and line of the oldest waiting event of
each kind. The waiting kinds are reported in turn, one a cycle, and each
report is the kind's whole backlog as one batch (the ``more`` field of
``err_event_t``). A report therefore always starts at the held event, so the
batch is named by its oldest event even when events keep arriving. A kind
waits at most as many cycles as the gatherer has kinds, so a batch holds at
most that many cycles of the kind's events: eight for the data array,
twelve for the memory interface and sixteen for the front end, within batch
limits of 8, 16 and 16. An assertion checks every batch against its limit
and each counter for overflow. A report leaves the gather two cycles after
its events when its kind is first in turn. Pool errors are
logged as ``ErrBufCorr`` and ``ErrBufUncorr``, like those of the data
array's write entries. The host side of a slice can meet the event of a
pass and a data beat lost for want of a slot in one cycle, so it gathers its
two kinds (ErrOrphanWb and ErrHostProto) in the same way, in batches of up
to four with the pass taken first. The host port needs no gather, because its
one kind goes out as a single batch of the cycle's drops. The tag path,
which logs and decrements each damaged entry of a row, is described under
Victim choice. Every error event of the
block is therefore counted exactly.

The log knows which kinds each source reports and its batch size, drops any
other kind, and stages each kind's count of the cycle in as few bits as that
bound needs.

Event counters
~~~~~~~~~~~~~~

The 160 counters (32 partitions x 5 kinds x 48 bits) would take 7,680 flops,
so their totals sit in macros behind ``ia_ram``, and each partition keeps a
5-bit accumulator per kind in flops, which takes the events of all four
slices in the cycle they arrive. A flush reads a partition's totals, adds its
accumulators and writes them back in the next cycle, and the accumulators of
that partition restart from the events of the write cycle.

The totals are kept twice over in two banks, but only one bank holds the
current row of a partition, named by a home bit per partition. A flush reads
the row from its home bank and writes the sum to whichever bank the next
cycle does not read, and the home bit follows the write. One bank is then
read and the other written in every cycle, so a flush can start in every
cycle that no register read takes. Each bank is five columns, one per kind,
of a 64x28 and a 64x20 macro, which fit 48 bits exactly. The ten columns
take 20 macros and less macro area than the one 64x256 macro that held a
single bank before.

The ports are scheduled each cycle as follows:

- A register read of a low counter word reads its row at once, unless that
  row is being written back in the same cycle, and then in the next cycle.
  It cannot meet the same row again, because the flush read of that cycle
  leaves the row being written out.
- Otherwise the partition whose largest accumulator is largest is flushed,
  if any accumulator is non-zero. A comparison tree picks it, the lowest
  partition on a tie, and the partition whose row is being written is left
  out of the choice.
- A flush read of the previous cycle writes its row to the bank that this
  cycle does not read.

Flushing the largest first bounds the accumulators far more tightly than a
round robin. Low-word reads come at least three cycles apart, so at least
two flushes are made in every three cycles, and between two flushes the
four slices add at most 8 events of a kind. The adversary that spreads its
events evenly over the partitions not yet flushed, with the larger gaps last,
then reaches about 8 x (1 + 1/3 + ... + 1/31) + 4 x (1/2 + 1/4 + ... + 1/32),
or 26, against the 31 that a 5-bit accumulator holds with the events of the
cycle added. This is an argument, not a proof. The cfg entries of the unit
suite (``make test``) run that adversary against the live accumulators, also
with a low-word read every third cycle, and report the largest value reached,
24 with each of the three seeds, and an assertion checks that no accumulator
wraps. The single-bank design flushed at most once in three cycles and
needed 6 bits.

A register read of a low word reads the row and adds the partition's
accumulator in the next cycle, and the 48-bit sum goes to the read data
register and to a 16-bit snapshot that the high word reads. A read therefore
waits one cycle, or two when it meets the write-back of its own row.

A clear empties every accumulator and sets a stale bit per row. A stale row
reads as zero, and the next flush of the partition writes its accumulators
into it and clears the bit, so a clear needs no sweep of the macros. The
stale bits are set at reset for the same reason, and the macros need no
initialization.

Maintenance sequencer
~~~~~~~~~~~~~~~~~~~~~

``ia_cfg_maint`` holds the MAINT registers and runs one operation at a time.
``ia_cfg`` passes it the accesses to the window at 0x0600, and it returns the
read data and whether the word is mapped.

A write with START is checked in its access phase against the fields as that
same write leaves them: BUSY first, then OP, then the range or the partition.
The line addresses of FIRST and LAST are masked to PaWidth before the range
check, so the reduced build compares and sends the addresses it can hold. A
refused start sets REFUSED and REASON and changes nothing else, although the
fields that the write carries are still written, because MAINT_CTRL is an RW
register. An accepted start copies OP, BY_PART, PART and the masked range into
the command register, sets BUSY and raises ``maint_start`` for one cycle in
the cycle after the access phase. The command register drives
``slice_cfg_o.maint`` and only changes on the next accepted start, so software
can rewrite the fields while an operation runs.

===================  =====================================================
Signal               Use
===================  =====================================================
``maint_start``      one-cycle pulse, the cycle after the accepted write
``maint``            OP, BY_PART, PART (5 bits), FIRST and LAST, held from
                     the pulse until DONE
``maint_done_i[s]``  one pulse from slice s when its part has drained
===================  =====================================================

A mask of four bits records which slices have reported since the start. In
the cycle that the last report arrives, whatever the order of the four, BUSY
clears and DONE is set, and the mask empties. A report outside an operation
or a second report from one slice is a design error and is caught by an
assertion. DONE and REFUSED are set in preference to a software clear in the
same cycle, as the error log does. Both feed ``irq_o`` through MAINT_IRQ_EN,
next to the error kinds.

The assertions of the module check that a start is accepted only while no
operation runs, that the pulse lasts one cycle and follows an idle cycle,
that the command holds still while BUSY is set, and, with a mask kept apart
from the one the design uses, that BUSY falls only after every slice has
reported. ``make formal`` also proves, unbounded, that the sequencer runs one
operation at a time, ends it only after every slice has reported and in the
cycle the last one does, and holds its command (see Formal proofs in the
verification note).

Flops
~~~~~

``make synth-unit UNIT=ia_cfg UNIT_SIZE=full`` counted 3,956 flops in the
configuration unit, against a budget of 3,500, so the budget is not met.
Before the maintenance registers and the two counter banks it counted 3,915.
Both counts and the table below were measured before the error log was
changed to count every event exactly, and have not been taken again.

=================  ======  ===============================================
Module             Flops   Largest parts
=================  ======  ===============================================
ia_cfg             2,553   queue table 1,280, quota registers 1,152
ia_cfg_counters      873   accumulators 800, stale and home bits 64
ia_cfg_maint         168   registers 86, command 76
ia_cfg_errlog        362   counts 176, capture and its stage 118
=================  ======  ===============================================

The tables and quota registers are read in parallel by other units, so they
stay in flops. The maintenance command must stay in flops as well, because
every slice compares its lines with it throughout a walk, and the register
fields can change under a running operation, so both copies are needed.

Host port
---------

``ia_host_port`` connects the host link to the four slices. It keeps the
inbound credits, holds inbound messages until their slices take them and
sends what the slices offer on the outbound channels.

Link bring-up
~~~~~~~~~~~~~

``host_link_ready_o`` is a register. It is set in the cycle after
``init_done_i`` is first seen high and is cleared only by reset. The link is
up while both levels are high. Credit pulses from the link are counted from
the first such cycle, because the link may pulse as soon as it sees the
block's level. ``link_up_o`` is the same condition registered, so it follows
the levels one cycle later, and it is meant for units that only need to know
that the link is usable.

Inbound
~~~~~~~

Each inbound channel has a credit keeper (``ia_host_credit``) with two
counts. The pending count starts at the channel's credit number and grows by
one for every space that is freed. While the link is up, the keeper sends
one credit pulse per cycle out of it. The held count mirrors the credits the
link holds. It grows with each pulse and shrinks with each accepted message,
and a message that arrives while it is zero, or while the link is down, is
dropped. ``make formal`` proves that the keeper conserves its credits and
that the link never uses a credit it was not given.

HREQ, HWB and HRSP each have one store (``ia_host_store``) of eight entries,
as many as their credits, so an accepted message always finds a free entry.
The store is shared by the four slices. Each entry holds the message, its
slice number and its rank, which is the number of older entries of the same
slice. The oldest message of a slice is the entry of that slice with rank
zero, and it is offered on that slice's valid straight from the store. When
the slice takes it, the other entries of that slice move up one rank. Each
slice therefore sees its messages in arrival order, every slice can take one
message per cycle, and a slice that is not ready holds back only its own
messages.

Entries keep the slice number in place of LA[1:0], and the store outputs
rebuild LA[1:0] from it and the fold of the upper bits, as the tag array
does. Line bits above PaWidth are not stored. They are ignored on the way
in and driven as zero on the way out.

HDAT beats pass one register stage and reach their slice on
``sl_hdat_valid_o`` in the cycle after they arrive. The slice takes every
beat into a slot that its message already holds a credit for, so the HDAT
keeper returns each accepted beat's credit at once.

The HWB and HRSP keepers return a credit when a slice takes a message,
except for DirtyEvict, RspIFwdM and RspSFwdM. Those are counted as held,
one count per channel, and a slice pulses ``sl_hdat_free_i`` for each data
slot it frees. Slots are freed in any order, so each pulse returns a held
HWB credit while there is one and a held HRSP credit otherwise. The totals
per channel stay exact, and the slots in use in any slice never exceed the
held credits plus the data-carrying messages in the stores, which is at
most 16.

Outbound
~~~~~~~~

DBI, DRSP and DDAT each have an ``ia_host_out`` with a 6-bit credit counter,
a round-robin arbiter over the slices that present a message and a
registered choice of slice. A slice is chosen while the link is up, whether
or not the counter is above zero, and stays chosen until its message goes.
The message goes to the link through the output multiplexer in the first
cycle after the choice in which the counter is above zero, and the slice
sees its ready in that cycle, so the message leaves from the slice's
own registers and the port keeps no copy. A message that waits for a credit
therefore leaves in the cycle after the credit pulse, as the specification
allows. Before, the choice waited for the counter, and the message left one
cycle later. On a link that returns one credit at a time that cycle was a
sixth of a DDAT credit's round trip in host_victims_tight, where the DDAT
credit bound the grant rate of the whole block and the agents' requests
queued at the link until the host request watchdog fired.
In the cycle of its handshake the slice still shows the message being
taken, so it is chosen again in that cycle only when it also asserts its
``more`` signal, a promise that another message follows at once. The
slice's own registers then move to that message at the end of the
handshake, and one slice can fill every cycle of a channel without a copy
in the port. The directory's holds assert ``more`` while another
back-invalidate is waiting, the DRSP sender while a WbCmp waits behind the
one offered (or behind a GO), and the DDAT sender for half 0 of a GO. Every
``more`` leaves the slice from a register, worked out from the state of the
next cycle, so no path runs from a slice's pick logic into the arbiters. The
pipeline's decision of the cycle only selects between results worked out
without it. A hold opened in the same cycle, or a GO that arrives in the
cycle it is first offered beside a single waiting WbCmp, withholds the
promise once, which can cost one idle link cycle but never promises a
message that does not follow. A
credit pulse is counted at the end of its cycle,
so it is used in the next cycle at the earliest. The three channels share
nothing, and a channel without credits never holds up another one. A slice
presents the two DDAT beats of a GO only after the GO's DRSP handshake,
half 0 first. The beats therefore leave at least two cycles after the GO,
and the beats of one slice stay in order because they are taken one at a
time.

Every dropped message, beat or credit pulse is reported on ``err_o`` as
ErrHostProto in the next cycle, once ``init_done_i`` is high. The drops of
one cycle form one batch of up to seven events, counted by ``more``, which
carries the line of the first dropped message in the order HREQ, HWB, HRSP
and HDAT, or zero when only credit pulses were dropped.

=================================================  ======
Path                                               Cycles
=================================================  ======
Both levels high to the first credit pulse         1
Inbound message to its offer to the slice          1
HDAT beat to ``sl_hdat_valid_o``                   1
Take, HDAT arrival or slot free to its credit      2
Slice choice to the outbound message and ready     1
Credit pulse to the message that waits for it      1
Drop to the event on ``err_o``                     1
=================================================  ======

``make synth-unit UNIT=ia_host_port UNIT_SIZE=full`` counts 1,443 flops.
Before the outbound output registers were taken out it counted 1,800 flops
(1,716 at the reduced size, 396 of them in the outbound channels). The
breakdown below was counted by the same target at the reduced size, with
the submodules kept through ``UNIT_KEEP``, and the estimate of the layout
then met the clock with 361 ps to spare. Both were measured on an earlier
version of the port, which counted 1,441 flops at the full size, and have not
been taken again.

=====================================================  =====
Part                                                   Flops
=====================================================  =====
Inbound stores (HREQ, HWB, HRSP)                       952
HDAT register stage                                    296
Outbound credit counters, arbiters and slice choices   42
Inbound credit keepers                                 38
Link levels, error register and held message credits   38
Total                                                  1,366
=====================================================  =====

The outbound messages now leave the block through the slice choice
multiplexer from the slices' registers. We kept the HDAT register stage,
because the beat pairing behind it in the slice starts the longest host path
of the slice (see Measured size under Directory engine).

Model checking
--------------

The host protocol and the slice pipeline are checked with two Murphi models
under the rumur model checker, in ``dv/model``. Both are kept at the
smallest size at which requests collide: two host agents, one NIC client and
two lines in one set of one slice with a single way, so that every miss
evicts the other line.

- ``host.m`` models the seven host channels as queues with credits, the tag
  entry of the way with its directory, one tracker entry per line, the
  victim record of a host-held eviction and memory. A host request stays at
  the head of HREQ with its credit until its GO, as in the host port. The agents follow the
  agent rules of the interface specification, and the block and the link
  leave reset in either order.
- ``pipe.m`` steps S0, S1 and S2 one clock at a time with the tracker, the
  merge table, the retry queue in age order and the tag row, while agents,
  fills and merges act between clocks in any order. It runs two host agents
  by default. Like the RTL, S0 admits no pass to the set of the pass in S1,
  and ``SET_GAP=false`` lifts that gate to exercise the full older-pass
  check.

Both check single writer or many readers across agents and NIC clients,
that every read returns the last write, inclusion with the owner recorded,
and freedom from deadlock, and ``pipe.m`` checks per-line completion order.
Each fix that the models found is a switch, on by default, and switching it
off reproduces the counterexample. The findings are listed in the design
review.

``make model`` runs both models through ``dv/model/run.sh`` and is not part
of CI. Measured with that script on a shared eight-core machine with three
threads, ``host.m`` explored 2,517,115 states without error in about 2
minutes before it held host requests at the head of HREQ, and explores
1,533,921 states in about one minute on one thread since, and ``pipe.m`` at two agents 4,438,793 states in 2 to 3.5 minutes,
depending on the load. ``pipe.m`` with ``SET_GAP=false`` explores 8,107,859
states without error in 3.5 minutes.

At most two operations are outstanding at once, ``host.m`` gives each
inbound channel one credit, and ``pipe.m`` has two retry-queue entries, no
credits, and sends a GO and its data as one message. The models leave out
partitions, quotas, RRIP, ECC errors, poison,
maintenance walks, reset in mid-traffic, buffer-pool limits and more than
one way. With a single way they check that the victim exclusion is present,
not that it is limited to the right ways, so RTL tests must cover a 16-way
set in which the younger miss still finds another way. The row bypass is
taken as exact. With ``CHECK_LIVE=true`` both models also prove that a
quiescent state stays reachable from every state, and ``host.m`` that an
agent can still gain a line in M. These proofs passed (``pipe.m`` in 9
minutes, ``host.m`` in 4) and are off by default because of their run
time.
