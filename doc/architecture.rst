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
                 └──── ia_host_port (closed) ─────┘
   APB ──► ia_cfg (tables, logs, interrupt) ──► every slice and the front end

Units
-----

=================  =========  ==============================================
Unit               Instances  Job
=================  =========  ==============================================
ia_fe_port         8          burst splitting, slice hash, partition lookup,
                              AXI ID tracking, reorder buffer, B collection
ia_fe_xbar         1          request, write-data, response and ack
                              crossbars
ia_slice_pipe      4          input arbitration, CAM stage, lookup, decision,
                              tag row write, retry queue, victim choice
ia_retry_queue     4          16 entries, age-ordered replay
ia_part_repl       4          occupancy counters, RRIP victim choice
ia_tag_array       4          8 banks, 768-bit rows, SECDED per entry
ia_data_array      4          8 banks, 578-bit lines, SECDED per 64 bits
ia_tracker         4          32 MSHRs, address and set CAM, waiters
ia_mem_if          4          line buffer pool, AXI4 manager, data movers
ia_host_port       1          host channels (held closed for now)
ia_cfg             1          APB4 registers, tables, error logs
=================  =========  ==============================================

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
5      decision (S2), data macro address, tag row write
6      data macro output registered
7      SECDED correction and poison, response queue write
8      response queue head, response crossbar
9      reorder buffer bypass or write, R output register
10     first RVALID
=====  ==========================================================

The tag compare uses the raw stored bits. A nonzero syndrome anywhere in the
row cancels the pass, writes the corrected row and replays the pass through
the retry queue, so correction never sits on the hit path.

Write path
----------

A port assembles narrow beats into 32-byte beats with strobes and sends every
line as two beats, one for each half, over one of the two write-data lanes of
its slice. The slice allocates a pool entry on the first beat and returns its
index, and the port then sends the line request carrying it. Client data may
hold at most 24 of the 64 pool entries. Two lanes per slice let both stash ports
write into one slice in the same cycle, because a single lane would cap the
two ports at 0.875 lines per cycle against the 0.939 the stash target needs.

A burst stays in the port's B queue from AW acceptance until its B is sent.
AW to B takes about 15 to 25 cycles for a full-line write, while such a burst
streams in two cycles, so the two stash ports keep 16 bursts in that queue and
the other ports 4. The stash ports also queue up to four line requests ahead
of the crossbar, so a slice that turns a request away while its pipeline is
busy does not stop the W channel. A port other than 0 and 1 therefore takes a
full-line write about every three cycles at most.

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

A WRAP container of several lines that starts inside its first line comes
back to that line at the end of the burst. The port still sends it as a
second line request, so that line is written by two accesses, which the
specification does not allow. This is a known issue.

Slice pipeline
--------------

Every operation on a line passes the slice pipeline, which is the single
point of order for that line. S0 arbitrates among install passes, retries,
client requests and the patrol scrubber, with guaranteed shares, addresses
the tag row and makes every tracker lookup of the pass. S1 sees the tag row,
the lookup results and the pass decided in the cycle before, and S2 decides,
allocates and writes the row.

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

Retry queue
~~~~~~~~~~~

A new request takes its retry-queue slot when it enters S0 and keeps it
until its pass succeeds, so the full condition counts passes in flight and
the age of the slots is arrival order. The queue replays its oldest woken
entry. The order check compares a pass in S1 with every older slot of its
line, and a pass that involves a write waits behind all of them (reads of
one line may pass each other). A slot counts for the check while its own
pass is in flight, including the cycle in which the arbiter picks it for
replay, because it stays valid until the pass succeeds. Marking it as
replaying first would let a younger request to its line complete ahead of
it, which the pipeline model showed.

When the oldest waiting entry fails for lack of a tracker or pool entry,
freed entries of that kind are held for it.

Host rules
~~~~~~~~~~

The models also settle two rules for the host side. They belong to the
directory engine, which is not built:

- A host writeback whose line matches the line or victim of an older pass
  is held in lookup until that pass has allocated, and is then absorbed by
  its entry (sharer bit cleared, data taken, WbCmp sent). It never enters
  the retry queue.
- Each side of the host link drives a link-ready level, and neither side
  grants credits or sends a message before both levels are high.
- Host passes take the same S0 set gate as every other source (no pass to
  the set of the pass in S1), because the default run of ``pipe.m`` assumes
  it.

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

Writers take the pool banks first: fill beats, the second half of a victim,
row merges, the two write-data lanes and the first half of a victim. Three
readers share the banks that are left. The two out engines feed the data
array write port and the response port, and the memory writer feeds the
memory W channel. The memory writer goes first, because in steady stashing
every line leaves the slice through it. An out engine that has lost its bank
to the memory writer four times without a grant goes ahead of it, so an
install waits a bounded time. The two engines alternate between themselves.

The out stage holds three lines in flops. A response moves from its slot into
an output register, so the slice's miss responses leave from flops, and the
tracker hears of the answer when that register is taken.

Data array
----------

The data array has eight single-port banks of 578-bit lines, selected by the
low set bits. Port A carries hits and merge reads, port B carries victim
reads and W carries writes.

- Port A: macro, raw register, correction. The corrected line goes straight
  to the response queue of the pipeline, which registers it.
- Port B: macro, raw register, correction. The raw register also holds the
  line until the pool takes it, so both the victim data and the error log
  start from a register rather than from the macro.
- W: two write entries. The coded line of each entry is written into a RAM of
  its own in the accept cycle and read back in the next, and the RAM output
  then holds it until the entry leaves. A write issues one cycle later than it
  would from flops, and the port takes at most two writes every three cycles.
  A single-bit error in this RAM is corrected on the way to the bank, and a
  double-bit error poisons its beat. Neither is logged.

A write goes when every older read and write of its line has gone. A partial
write reads the stored line in lane A, merges the bytes without a strobe in
the third cycle and writes the coded result.

The tag array writes a row straight to its bank when no read uses the bank,
and otherwise holds it in a write buffer of two rows until the bank is free.
A read of a buffered set takes the buffered row.

Arrays
------

=================  ========  ==============  ======================
Array              Per       Logical size    Macros
=================  ========  ==============  ======================
Tag                slice     2048 x 768      24 of 256x256
Data               slice     32768 x 578     512 (256x256 x2,
                                             256x34, 256x32 per
                                             256-row group)
Data write entry   slice     2 x 578         10 (64x256 x2, 64x25,
                                             64x21, 64x20 per
                                             entry)
Line buffer pool   slice     128 x 321       64-deep macros
Reorder buffer     port      64 beats        64-deep macros
=================  ========  ==============  ======================

All arrays over 4,096 bits go through the RAM wrapper ``ia_ram``, which tiles
them onto the platform's single-port fakeram macros. Smaller ones are flops. Each data write entry is
declared with eight rows, of which only the first is used, so that it is
placed in macros. This trades macro area for about a thousand flops in each
slice.

Host port
---------

The host directory engine is not built yet. ``ia_host_port`` keeps
``host_link_ready_o`` low, returns no credits and sends nothing; any message
or credit that arrives anyway is logged as a host protocol error.

Model checking
--------------

The host protocol and the slice pipeline are checked with two Murphi models
under the rumur model checker, in ``dv/model``. Both are kept at the
smallest size at which requests collide: two host agents, one NIC client and
two lines in one set of one slice with a single way, so that every miss
evicts the other line.

- ``host.m`` models the seven host channels as queues with credits, the tag
  entry of the way with its directory, one tracker entry per line, the
  victim record of a host-held eviction and memory. The agents follow the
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
threads, ``host.m`` explores 2,517,115 states without error in about 2
minutes, and ``pipe.m`` at two agents 4,438,793 states in 2 to 3.5 minutes,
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
