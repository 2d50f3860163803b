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
7      SECDED correction and poison
8      slice response register, response crossbar
9      reorder buffer bypass or write, R output register
10     first RVALID
=====  ==========================================================

The tag compare uses the raw stored bits. A nonzero syndrome anywhere in the
row cancels the pass, writes the corrected row and replays the pass through
the retry queue, so correction never sits on the hit path.

Write path
----------

A port assembles narrow beats into 32-byte beats with strobes and sends every
line as two beats over one of the two write-data lanes of its slice. The
slice allocates a pool entry on the first beat and returns its index, and
the port then sends the line request carrying it. Client data may hold at
most 24 of the 64 pool entries. Two lanes per slice let both stash ports
write into one slice in the same cycle, because a single lane would cap the
two ports at 0.875 lines per cycle against the 0.939 the stash target needs.

Slice pipeline
--------------

Every operation on a line passes the slice pipeline, which is the single
point of order for that line. S0 arbitrates among install passes, retries,
client requests and the patrol scrubber, with guaranteed shares. S1 sees the
tag row, the tracker CAM result and the passes still in flight, and S2
decides.

- The tracker CAM sees an entry only from the cycle after its allocation, so
  S1 also compares the pass against the line and victim addresses of older
  passes that were between S0 and allocation at the CAM lookup.
- Victim choice excludes ways in P, disabled ways, ways held by any tracker
  entry (the set CAM returns them as a mask) and ways of the same set chosen
  or locked by older passes still in flight.
- A write hit takes a tracker entry whose lock keeps readers away until the
  merged line is in the data array. This replaces a separate merge table.
- A pass that cannot get what it needs goes to the retry queue with a wake
  condition. When the oldest waiting entry fails for lack of a tracker or pool
  entry, freed entries of that kind are held for it.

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

Arrays
------

=================  ========  ==============  ======================
Array              Per       Logical size    Macros
=================  ========  ==============  ======================
Tag                slice     2048 x 768      24 of 256x256
Data               slice     32768 x 578     512 (256x256 x2,
                                             256x34, 256x32 per
                                             256-row group)
Line buffer pool   slice     128 x 321       64-deep macros
Reorder buffer     port      64 beats        64-deep macros
=================  ========  ==============  ======================

All arrays over 4,096 bits go through the RAM wrapper ``ia_ram``, which tiles
them onto the platform's single-port fakeram macros. Smaller ones are flops.

Host port
---------

The host directory engine is not built yet. ``ia_host_port`` keeps
``host_link_ready_o`` low, returns no credits and sends nothing; any message
or credit that arrives anyway is logged as a host protocol error.
