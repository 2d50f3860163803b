Intarsia-LLC interface specification
=====================================

Intarsia-LLC is an inclusive last-level cache for a SmartNIC. It sits between
eight AXI4 client ports and four AXI4 memory ports, one per slice, and keeps a
directory of the lines that up to eight remote host agents hold through the
host coherence port. The full build holds 8 MiB in four slices of 2048 sets
with 16 ways of 64-byte lines. Configuration, error logs and counters are
reached through an APB4 port.

This note specifies what is seen at the ports and registers. Verification
works from it. Where it says that an order is free, a testbench must accept
any outcome that the stated rules allow.

Builds and parameters
---------------------

The top level is ``ia_llc_top``. Two builds are shipped and both are
verified. Most tests run the reduced build.

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 50

   * - Parameter
     - Full build
     - Reduced build
     - Meaning
   * - ``SetsPerSlice``
     - 2048
     - 256
     - Sets in each slice
   * - ``PaWidth``
     - 40
     - 37
     - Physical address bits the block decodes
   * - Capacity
     - 8 MiB
     - 1 MiB
     - 4 slices x sets x 16 ways x 64 B

The reduced build keeps all ports at full width. It ignores address bits
39:37 on the client ports, so addresses that differ only in those bits name
the same line, and it drives them as zero on the memory ports. Host messages
carry line addresses, and the reduced build ignores line address bits 33:31
in the same way and sends them as zero.

The other sizes are fixed in both builds: 8 client ports, 4 slices, 16 ways,
32 partitions, 8 host agents and 256 receive queues.

Address mapping
~~~~~~~~~~~~~~~

The line address (LA) is PA[39:6]. Each line belongs to one slice, and that
slice alone caches it, orders all accesses to it and moves it to and from
memory on its memory port. The slice number is

``slice = LA[1:0] ^ LA[3:2] ^ LA[5:4] ^ ... ^ LA[33:32]``

that is, LA[1:0] XOR the sixteen two-bit groups of LA[33:2]. The set within
the slice is LA[SetBits+1:2], where SetBits is log2(SetsPerSlice), and the
remaining bits LA[33:SetBits+2] form the stored tag (21 bits in both builds).
In the reduced build the bits above PaWidth are taken as zero before the
slice is computed. The functions ``slice_of``, ``set_of`` and ``tag_of`` in
``ia_llc_pkg`` implement this mapping and testbenches may call them.

Clock
~~~~~

The block has one clock, ``clk_i``, with a target frequency of 360 MHz, and
one clock domain. All ports are synchronous to ``clk_i``.

Top-level ports
---------------

The struct types are defined in ``ia_llc_pkg`` or ``ia_host_pkg``. Client
signals are arrays indexed by port (0 to 7) and memory signals are arrays
indexed by slice (0 to 3).

.. list-table::
   :header-rows: 1
   :widths: 34 8 20 38

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - Clock and active-low asynchronous reset
   * - ``cl_aw_valid_i``, ``cl_aw_ready_o``, ``cl_aw_i``
     - in, out, in
     - ``axi_ax_t``
     - Client write address, per port
   * - ``cl_w_valid_i``, ``cl_w_ready_o``, ``cl_w_i``
     - in, out, in
     - ``axi_w_t``
     - Client write data
   * - ``cl_b_valid_o``, ``cl_b_ready_i``, ``cl_b_o``
     - out, in, out
     - ``axi_b_t``
     - Client write response
   * - ``cl_ar_valid_i``, ``cl_ar_ready_o``, ``cl_ar_i``
     - in, out, in
     - ``axi_ax_t``
     - Client read address
   * - ``cl_r_valid_o``, ``cl_r_ready_i``, ``cl_r_o``
     - out, in, out
     - ``axi_r_t``
     - Client read data
   * - ``host_link_ready_i``
     - in
     - logic
     - The host link is out of reset and can receive
   * - ``host_link_ready_o``
     - out
     - logic
     - The block is initialized and can receive
   * - ``hreq_valid_i``, ``hreq_i``, ``hreq_credit_o``
     - in, in, out
     - ``hreq_msg_t``
     - Host requests
   * - ``hwb_valid_i``, ``hwb_i``, ``hwb_credit_o``
     - in, in, out
     - ``hwb_msg_t``
     - Host writebacks
   * - ``hrsp_valid_i``, ``hrsp_i``, ``hrsp_credit_o``
     - in, in, out
     - ``hrsp_msg_t``
     - Host responses
   * - ``hdat_valid_i``, ``hdat_i``, ``hdat_credit_o``
     - in, in, out
     - ``hdat_msg_t``
     - Host data beats
   * - ``dbi_valid_o``, ``dbi_o``, ``dbi_credit_i``
     - out, out, in
     - ``dbi_msg_t``
     - Back-invalidate requests
   * - ``drsp_valid_o``, ``drsp_o``, ``drsp_credit_i``
     - out, out, in
     - ``drsp_msg_t``
     - Responses to the host
   * - ``ddat_valid_o``, ``ddat_o``, ``ddat_credit_i``
     - out, out, in
     - ``ddat_msg_t``
     - Data beats to the host
   * - ``mem_aw_valid_o``, ``mem_aw_ready_i``, ``mem_aw_o``
     - out, in, out
     - ``mem_ax_t``
     - Memory write address, per slice
   * - ``mem_w_valid_o``, ``mem_w_ready_i``, ``mem_w_o``
     - out, in, out
     - ``mem_w_t``
     - Memory write data
   * - ``mem_b_valid_i``, ``mem_b_ready_o``, ``mem_b_i``
     - in, out, in
     - ``mem_b_t``
     - Memory write response
   * - ``mem_ar_valid_o``, ``mem_ar_ready_i``, ``mem_ar_o``
     - out, in, out
     - ``mem_ax_t``
     - Memory read address
   * - ``mem_r_valid_i``, ``mem_r_ready_o``, ``mem_r_i``
     - in, out, in
     - ``mem_r_t``
     - Memory read data
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - logic
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - logic [15:0]
     - APB byte address
   * - ``apb_pwdata_i``, ``apb_pstrb_i``, ``apb_pprot_i``
     - in
     - [31:0], [3:0], [2:0]
     - APB write data, byte strobes, protection
   * - ``apb_pready_o``, ``apb_prdata_o``, ``apb_pslverr_o``
     - out
     - logic, [31:0], logic
     - APB completion, read data, error
   * - ``irq_o``
     - out
     - logic
     - Interrupt, active-high level

Client ports
------------

The eight client ports are AXI4 subordinates with 256-bit data, 40-bit
addresses, 8-bit IDs and a 10-bit AxUSER. Ports 0 to 3 serve packet engines
and ports 4 to 7 core clusters. Ports 0 and 1 also accept stash writes. Apart
from stash, all eight ports behave alike.

.. list-table::
   :header-rows: 1
   :widths: 22 28 8 42

   * - AXI signal
     - Port and field
     - Bits
     - Use
   * - AWVALID, AWREADY
     - ``cl_aw_valid_i``, ``cl_aw_ready_o``
     - 1
     -
   * - AWID
     - ``cl_aw_i.id``
     - 8
     -
   * - AWADDR
     - ``cl_aw_i.addr``
     - 40
     - Any byte address
   * - AWLEN
     - ``cl_aw_i.len``
     - 8
     - 1 to 256 beats
   * - AWSIZE
     - ``cl_aw_i.size``
     - 3
     - 1 to 32 bytes per beat
   * - AWBURST
     - ``cl_aw_i.burst``
     - 2
     - FIXED, INCR or WRAP
   * - AWLOCK
     - ``cl_aw_i.lock``
     - 1
     - Exclusive is performed as a normal access
   * - AWCACHE, AWPROT, AWQOS
     - ``cl_aw_i.cache``, ``.prot``, ``.qos``
     - 4, 3, 4
     - Ignored
   * - AWUSER
     - ``cl_aw_i.user``
     - 10
     - Partition and stash, see below
   * - WVALID, WREADY
     - ``cl_w_valid_i``, ``cl_w_ready_o``
     - 1
     -
   * - WDATA, WSTRB, WLAST
     - ``cl_w_i.data``, ``.strb``, ``.last``
     - 256, 32, 1
     -
   * - BVALID, BREADY
     - ``cl_b_valid_o``, ``cl_b_ready_i``
     - 1
     -
   * - BID, BRESP
     - ``cl_b_o.id``, ``.resp``
     - 8, 2
     - BRESP is always OKAY
   * - AR channel
     - ``cl_ar_valid_i``, ``cl_ar_ready_o``, ``cl_ar_i``
     -
     - Same fields as AW. ARUSER bit 9 is ignored
   * - RVALID, RREADY
     - ``cl_r_valid_o``, ``cl_r_ready_i``
     - 1
     -
   * - RID, RDATA, RRESP, RLAST
     - ``cl_r_o.id``, ``.data``, ``.resp``, ``.last``
     - 8, 256, 2, 1
     - RRESP is OKAY or SLVERR

The ports have no region, WID, BUSER or RUSER signals.

Transfers
~~~~~~~~~

All three AXI4 burst types are supported:

- INCR bursts of 1 to 256 beats.
- WRAP bursts of 2, 4, 8 or 16 beats with a start address aligned to the
  transfer size. The wrap region can span several lines (up to 512 bytes).
- FIXED bursts of 1 to 16 beats. Each beat of a FIXED burst is a separate
  access to the same bytes, performed in beat order.

Transfer sizes from 1 to 32 bytes are supported, with any start address. A
narrow or unaligned beat moves the bytes of its active byte lanes as AXI4
defines them. RDATA on the other lanes is not specified. WSTRB selects the
bytes a write changes, and a strobe outside the active lanes is a manager
error that the block need not detect. A beat with no strobe set changes
nothing.

AXI4 forbids a manager to issue an INCR burst that crosses a 4 KiB boundary.
The block does not depend on that rule and keeps incrementing the address
across the boundary.

The block splits each burst into line accesses, one for each 64-byte line
the burst touches (one for each beat of a FIXED burst). All the bytes a burst
writes within one line are written by one line access, and all the bytes it
reads within one line are read by one line access. A WRAP burst that ends in
the line it started in therefore returns the beats of both visits from one
read of that line. A line access is performed by the line's slice at one
point in time, as described under Ordering and outcomes. Lines of one burst
are performed independently.

WREADY can stay low until the burst's AW handshake. The block takes the
burst length from AWLEN, so WLAST must agree with it.

Exclusive accesses (AxLOCK set) are performed as normal reads and writes and
are answered OKAY, never EXOKAY, which is the AXI4 answer of a subordinate
without exclusive monitors. An exclusive write therefore always updates
memory. AxCACHE, AxPROT and AxQOS are accepted and have no effect. All
accesses are cacheable.

AxUSER
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Bits
     - Meaning
   * - 9
     - AWUSER: stash request, honoured on ports 0 and 1 only. ARUSER: ignored
   * - 8
     - Direct partition. When set, bits 4:0 give the partition and bits 7:5
       are ignored
   * - 7:0
     - When bit 8 is clear, a receive queue number. The queue-to-partition
       table (see Registers) maps it to a partition

The partition is the one a missing line is allocated to. It has no effect on
a hit.

A stash is honoured only for a line access that writes all 64 bytes of the
line. Any other line access of a stash burst, and a stash on ports 2 to 7, is
performed as an ordinary write. Stash allocation is described under Stash.

Responses
~~~~~~~~~

- RRESP is SLVERR on each beat whose bytes come from a poisoned 32-byte half
  of a line, and OKAY on the others. RDATA of a SLVERR beat is not
  specified. A beat of any size lies within one half, so the rule is exact for
  narrow beats.
- BRESP is always OKAY. Errors of the write-back to memory are reported
  through the error log and the interrupt, because they happen after the
  client's write has completed.
- DECERR is not used, because all addresses map to memory.

Per-port ordering
~~~~~~~~~~~~~~~~~

- Read bursts with the same ARID return their data in issue order, and write
  bursts with the same AWID receive their B responses in issue order.
- Bursts with different IDs complete in any order.
- The beats of one read burst are returned back to back, without beats of
  another burst in between, and the last beat carries RLAST.
- The B response of a write burst is sent only after all line accesses of
  that burst are ordered in their slices (see below).
- Reads and writes are not ordered with each other, even with the same ID.
  A client that needs a read to see its own write waits for the B response.

Ordering and outcomes
---------------------

Each slice is the single point of order for the lines it owns. For each line
there is one sequence of operations, the slice order, which contains the
client line accesses, host requests, host writebacks and evictions of that
line. Each line access takes its place in this sequence at one instant,
its order point, which lies within a window:

- For a read, from the AR handshake of the burst to the first cycle in which
  RVALID is asserted for a beat of that line access.
- For a write, from the later of the AW handshake and the handshake of the
  last W beat of that line access, to the first cycle in which BVALID of the
  burst is asserted.

A read returns, for each byte of the line, the value written by the last
write before it in the slice order that wrote that byte, or the value in
memory if there is none. A line read is atomic, so it sees either all or none
of the bytes of any one write of that line.

A write is ordered in its slice once its order point has passed. Because a
burst's B response waits for all its line accesses to be ordered, a read
whose AR handshake is in the cycle of the B handshake or later returns that
write or a later one, on any port.

A testbench can check each response against a golden memory under these
rules. Where the windows of two accesses to one line overlap, both orders are
allowed, and the checker must accept either.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Accesses that meet
     - Outcome
   * - Two writes to one line from different ports
     - Order free. A byte that both write ends with the value of the write
       that is later in the slice order, and all reads placed after both
       return it
   * - A read and a write of one line in flight together, from different
       ports
     - Order free. The read returns the line as it was either before or after
       the write, byte by byte as the slice order gives it, not a part of
       one write
   * - Two accesses of one port with different IDs
     - Order free, as between ports
   * - Two accesses of one port with the same ID
     - AXI4 order. Same-ID writes to one line are placed in issue order, and
       so are same-ID reads of one line. A read and a write are not ordered
   * - Lines of one write burst in different slices
     - Each line is placed independently. Until BVALID a reader can see some
       lines of the burst written and others not
   * - Lines of one read burst
     - Each line is read independently, so lines written meanwhile may appear in
       some lines of the burst and not in others
   * - A read or write of a line whose fill from memory is in flight
     - Client reads of the line join that fill or wait for it to install,
       so they add no memory read. A write waits for the install. Outcomes
       follow the slice order
   * - A client write or stash to a line that host agents hold
     - All sharers are back-invalidated before the write is performed, and
       dirty data returned by the host is merged under it
   * - A client read of a line that a host agent owns
     - The owner is downgraded with BISnpData first, and the read returns the
       host's data
   * - Reads of poisoned data
     - SLVERR on each beat from a poisoned half, see Errors
   * - A memory error on a line
     - A read error or RUSER poison poisons the whole line, so reads placed
       after the fill get SLVERR until its halves are rewritten. A write
       error leaves the line's memory content undefined, so a later miss on
       that line returns unspecified data
   * - A host RdOwn and a client write of one line
     - Order free, with one writer at a time. Either the write is performed
       first and GO_E carries its data, or the grant comes first and the
       write back-invalidates the agent and is merged over the host's dirty
       data
   * - A back-invalidate or an eviction crossing a host writeback of the
       same line
     - The writeback is absorbed by the transaction that sent the
       back-invalidate, or by the eviction, and answered with WbCmp. The
       agent then answers the held back-invalidate with RspI. A
       back-invalidate decided before the writeback arrived is still sent,
       also after the WbCmp, and the agent answers it with RspI
   * - A miss in the set of a line that an older access still uses (a
       grant on its way to a host agent, a partial-write merge, a fill)
     - The miss never evicts that line. It takes another way or, with none
       eligible, is handled as described under Replacement. The older
       access completes on its line, and no ordered write is lost
   * - A full slice (tracker entries, buffers, back-invalidate credits or
       retry queue in use)
     - Backpressure only. Ports with work for that slice may hold AWREADY,
       WREADY or ARREADY low. No request is dropped or answered with an
       error. A request waiting for a tracker or buffer entry is not overtaken
       indefinitely by younger requests, because the oldest waiting request
       gets the next freed entry of the kind it needs that no maintenance
       write-back or host request is owed (see Maintenance operations)
   * - Stash writes from ports 0 and 1 to one slice in the same cycle
     - Each slice accepts write data from both stash ports in the same cycle,
       so neither port is stalled by the other

A port that has a request for a busy slice at the head of its queue for that
slice keeps sending requests for the other slices. Requests from the eight
ports to one slice are served round robin.

Memory ports
------------

Memory port *s* is an AXI4 manager that carries the memory accesses of
slice *s*. Each slice reads and writes only the lines it owns.

.. list-table::
   :header-rows: 1
   :widths: 22 30 8 40

   * - AXI signal
     - Port and field
     - Bits
     - Value or use
   * - AxID
     - ``mem_aw_o.id``, ``mem_ar_o.id``
     - 7
     - Chosen by the block
   * - AxADDR
     - ``.addr``
     - 40
     - Line address, 64-byte aligned
   * - AxLEN
     - ``.len``
     - 8
     - 1 (two beats)
   * - AxSIZE
     - ``.size``
     - 3
     - 5 (32 bytes)
   * - AxBURST
     - ``.burst``
     - 2
     - INCR
   * - AxCACHE
     - ``.cache``
     - 4
     - 4'b0011 (normal, bufferable)
   * - AxPROT
     - ``.prot``
     - 3
     - 3'b000
   * - WDATA, WSTRB, WLAST
     - ``mem_w_o.data``, ``.strb``, ``.last``
     - 256, 32, 1
     -
   * - WUSER
     - ``mem_w_o.poison``
     - 1
     - The beat's data is poisoned
   * - BID, BRESP
     - ``mem_b_i.id``, ``.resp``
     - 7, 2
     -
   * - RID, RDATA, RRESP, RLAST
     - ``mem_r_i.id``, ``.data``, ``.resp``, ``.last``
     - 7, 256, 2, 1
     -
   * - RUSER
     - ``mem_r_i.poison``
     - 1
     - The beat's data is poisoned

Each memory access moves one 64-byte line as an aligned two-beat INCR burst
of 32-byte beats. The first beat carries bytes 0 to 31 of the line.

Read and write IDs are separate spaces, as AXI4 defines them. The block does not
have two reads with the same ARID outstanding on one port. The memory
subordinate may complete reads with different IDs in any order, and may
interleave their R beats. The block may present W data before, with or after
its AW, as AXI4 allows, and W beats follow the order of the AW handshakes.
The ports have no AxLOCK, AxQOS or AxREGION signals, and their only user
signals are the poison bits.

Memory traffic is that of a write-back cache:

- A read miss reads the line. Several read misses to one line share one
  memory read.
- A write that covers all 64 bytes of a missing line allocates it without a
  memory read. A partial write to a missing line reads the line first.
- A dirty line is written back, with all strobes set, when it is evicted.
  A clean line is dropped.
- A write that cannot allocate (see Replacement) is written through with the
  client's strobes. A half with no strobes set is still sent, with WSTRB zero.
- A read that cannot allocate reads the line and does not keep it.

The block keeps accesses to one line in order at its memory port:

- It does not issue a read of a line between the AW handshake of a write of
  that line and that write's B handshake.
- It does not issue a write of a line while a read of that line is
  outstanding.
- Two writes of one line that are outstanding together carry the same AWID,
  so AXI4 same-ID ordering keeps them in issue order. A memory subordinate
  must therefore perform same-ID writes in order.

Memory errors:

- An RRESP of SLVERR or DECERR, or RUSER set, on either beat of a line read
  fills the whole line with poison (both halves) and logs ErrMemRead. The
  poisoned line is then handled like any other poisoned line (see Errors).
- A BRESP of SLVERR or DECERR logs ErrMemWrite and raises the interrupt when
  it is enabled. The block does not retry, and the memory content of that line
  is undefined from then on.
- WUSER is set on each beat of a write-back or write-through whose half is
  poisoned. WDATA of such a beat is not specified.

Host coherence port
-------------------

Host agents cache lines of card memory in the states I, S, E and M through
the host link. The block keeps a directory in its tag entries, with a sharer
bit per agent and an owner flag for each line. It is exact for E and M and a
superset for S, because agents drop clean lines silently. The cache is
inclusive of all host-held lines. The link layer is a testbench model.

Channels and messages
~~~~~~~~~~~~~~~~~~~~~

Each channel carries one message in a cycle in which its valid is asserted.
There is no ready. Flow control is by credits, one credit per message and per
data beat.

.. list-table::
   :header-rows: 1
   :widths: 10 8 22 20 40

   * - Channel
     - Dir
     - Type
     - Initial credits
     - Messages
   * - HREQ
     - in
     - ``hreq_msg_t``
     - 8, granted by the block
     - RdShared, RdOwn
   * - HWB
     - in
     - ``hwb_msg_t``
     - 8, granted by the block
     - DirtyEvict (two HDAT beats follow), CleanEvict
   * - HRSP
     - in
     - ``hrsp_msg_t``
     - 8, granted by the block
     - RspI, RspS, RspIFwdM and RspSFwdM (two HDAT beats follow), GOAck
   * - HDAT
     - in
     - ``hdat_msg_t``
     - 16, granted by the block
     - One 256-bit beat with its half and poison bit
   * - DBI
     - out
     - ``dbi_msg_t``
     - Granted by the link
     - BISnpInv, BISnpData
   * - DRSP
     - out
     - ``drsp_msg_t``
     - Granted by the link
     - GO_S and GO_E (two DDAT beats follow), WbCmp
   * - DDAT
     - out
     - ``ddat_msg_t``
     - Granted by the link
     - One 256-bit beat with its half and poison bit

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Message type
     - Fields (MSB first)
     - Encoding
   * - ``hreq_msg_t``
     - agent[2:0], op[0], line[33:0]
     - op: 0 RdShared, 1 RdOwn
   * - ``hwb_msg_t``
     - agent[2:0], op[0], line[33:0]
     - op: 0 DirtyEvict, 1 CleanEvict
   * - ``hrsp_msg_t``
     - agent[2:0], op[2:0], line[33:0]
     - op: 0 RspI, 1 RspS, 2 RspIFwdM, 3 RspSFwdM, 4 GOAck
   * - ``dbi_msg_t``
     - agent[2:0], op[0], line[33:0]
     - op: 0 BISnpInv, 1 BISnpData
   * - ``drsp_msg_t``
     - agent[2:0], op[1:0], line[33:0]
     - op: 0 GO_S, 1 GO_E, 2 WbCmp
   * - ``hdat_msg_t``, ``ddat_msg_t``
     - agent[2:0], line[33:0], half, poison, data[255:0]
     - half 0 carries bytes 0 to 31 of the line

``agent`` names the host agent that sends or receives the message. ``line``
is the line address. Each message is routed to the line's slice, and so is
each data beat by itself.

Data beats follow the message they belong to. An inbound beat arrives in the
cycle of its HWB or HRSP message or later, the two beats of one message can
come in either order, and beats of different messages can interleave. The
block pairs each beat with its message by agent and line, which is enough
because the agent rules below allow one data-carrying message per agent and
line at a time. A message that carries data waits in its slice until both
of its beats have arrived. Outbound, the block sends the two DDAT beats of a
GO in the cycle of the GO or later, half 0 first.

While the link grants credits, each outbound channel can carry a message in
every cycle. A single slice can send back-invalidates and the two DDAT
beats of a GO in consecutive cycles. It decides one host writeback every
three cycles at most and queues two WbCmp messages, so a stream of
writebacks to one slice is answered at one WbCmp every three cycles, and the
four slices together can fill the DRSP channel. A slice sends its next GO only
after both beats of the previous one. The host port puts a slice's message
on the link in the cycle after the slice offers it, and the slice offers
the first beat only after its GO has gone, so with credits to spare one
slice sends one GO every five cycles while host requests that hit wait for
it. The DDAT channel of the block carries one beat in a cycle, that is one
GO every two cycles, and three slices at their own rate already fill it.
Because the line hash spreads host requests over the four slices, the GO
rate of the block is set by the DDAT channel, and a faster GO path in a
slice would only help a stream of requests to a single slice (one GO every
five cycles is 72 million grants per second at 360 MHz).
A message that waits only for a credit
of its channel leaves in the cycle after the credit arrives, the first cycle
in which the credit can be used, so no cycle of a credit's round trip is
spent in the block. On a link that returns one credit at a time a channel
carries one message per round trip, and because every GO takes two DDAT
beats, the grants of all slices together are bound by the round trip of the
DDAT credits.

Link-ready levels and credits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The link drives ``host_link_ready_i`` high when it has left reset and can
receive. The block drives ``host_link_ready_o`` high when its tag arrays are
initialized. No credit and no message moves in either direction until both
levels are high. The two levels can rise in either order, and the later of
them starts the credit grants of both directions, so no credit is granted
to a side that is still in reset. The block drops inbound messages and
credit pulses that arrive while either level is low. It logs those that
arrive after its initialization as ErrHostProto, and those that arrive
before it are not logged. The link holds its level high until it is reset, and the
link model is reset together with the block.

Once both levels are high, each receiver grants its initial credits by
pulsing the credit signal of the channel once per credit, in consecutive
cycles or not. From then on the receiver returns one credit with each pulse
as it frees the space that a message or beat used. The block returns the
HREQ credit of a request when the request's slice grants it, and each slice
grants its requests one at a time in arrival order. The eight HREQ credits
are shared by the four slices, so requests that wait in one slice for
answers to back-invalidates or for a fill can hold all of them, and the link
then sends no request of any slice until one of them is granted. The block
returns the HDAT credit of a beat once the beat is stored in its slice. The
space of a DirtyEvict, RspIFwdM or RspSFwdM includes the room for its data,
so the block returns its HWB or HRSP credit only when the slice has used
that data, which can be after the message's WbCmp. A credit that arrives in
cycle *n* can be used from cycle *n* + 1. A sender does not send on a channel
for which it holds no credit. The link may grant at most 63 credits per
outbound channel.

The block checks the link against these rules. A message or data beat that
arrives while the link holds no credit of its channel has overrun the
block's space. The block drops it and logs ErrHostProto, and the credits of
that channel are unchanged. Because a credit can only be used from the cycle
after its pulse, a message that arrives in the cycle of the pulse is an
overrun too. A credit pulse that would give the block more than 63 credits
of an outbound channel is dropped and logged in the same way. Every dropped
message, data beat and credit pulse is one event, so up to seven are logged
in one cycle. The host port reports the drops of one cycle as one batch. Its
line is that of the first dropped message or beat in the order HREQ, HWB,
HRSP, HDAT, and zero when only credit pulses were dropped.

Host agent rules
~~~~~~~~~~~~~~~~

The block relies on the host agents to follow these rules, and the host
model in the testbench obeys them:

- An agent has at most one outstanding request or writeback per line. A
  request is outstanding until its GO and data arrive, a writeback until its
  WbCmp arrives.
- It sends GOAck after it has received a GO and both of its data beats.
- It answers every back-invalidate. If it has a writeback of that line
  outstanding (DirtyEvict or CleanEvict), it holds the back-invalidate and
  answers RspI only after the WbCmp arrives. Otherwise it answers at once
  and does not wait for its own outstanding requests.
- It answers BISnpInv with RspI, or RspIFwdM when it holds the line
  modified, and never with RspS or RspSFwdM. It answers BISnpData with RspS
  or RspSFwdM when it keeps a shared copy, and with RspI or RspIFwdM when it
  has none.
- It accepts all DRSP and DDAT messages. A GO, a DDAT beat or a WbCmp for a
  line on which the agent has nothing outstanding is a protocol error of the
  block, and the host model in the testbench flags it.
- It may drop a clean line (S or E) silently.

Slice actions
~~~~~~~~~~~~~

Each host message acts on its line in the slice order together with the
client accesses of that line. A host request never snoops its own
requester, whatever the directory records for it.

- **RdShared** gets GO_S with the line's data. If another agent owns the line
  it is first downgraded with BISnpData. A requester that is itself recorded
  as owner (it dropped the line silently) loses the owner flag and gets GO_S
  without a snoop.
- **RdOwn** gets GO_E with the line's data after all other sharers have been
  invalidated with BISnpInv. The requester becomes the only sharer and the
  owner. GO always carries data, which also covers an upgrade from S that
  crossed an invalidation.
- GO_E answers only RdOwn and GO_S only RdShared. A RdShared gets GO_S even
  when no other agent holds the line.
- A host request that misses allocates the line (filling it from memory)
  before the GO. Host requests do not share a fill in flight with client
  reads. They wait and allocate separately.
- After a GO the line stays locked until the agent's GOAck arrives, so an
  agent never receives a back-invalidate for a line whose grant is still on
  its way.
- A host request that must snoop locks its line from the pass that sends
  the back-invalidates until its GOAck. In between, client accesses,
  evictions and other requests of the line wait, while writebacks and
  answers act as usual. The request is granted by its first pass after the
  last answer has been taken, so it waits for its own back-invalidates and
  one replay, however many other requesters want the line.
- A host request whose line is resident or pending, and which cannot be
  granted at a pass, claims the line's way from that pass until its grant,
  unless a turn of the clients (below) defers the claim. This happens when the line is locked by a client transaction (its
  fill, a write that merges into it or its back-invalidates), by a host
  hold or by the walker, or when the pass finds no room for its grant or
  its back-invalidates. Client accesses and stashes that hit a claimed
  way wait and are replayed, as for a line locked by a transaction, and
  client misses in the set do not choose it as their victim. No client
  transaction therefore starts on the line between the request's claiming
  pass and its grant, while the transactions in flight at that pass,
  host writebacks and answers go on. A miss claims ways in the same way
  (see Replacement).
- A client write that waits for the claim has not been ordered, because
  its pass has not succeeded, so the host request takes its place ahead of
  it in the slice order, which the order-free rows of Ordering and outcomes
  allow. Writes that wait keep their order among themselves, same-ID order
  included, and the GO carries every write ordered before the grant.
- The grant of a host request begins a turn of its line for the clients
  when the line is resident or pending and a client access of the line
  waits in the slice when the granting pass is looked up, that is, the
  slice has accepted the access and it has not started. What the access
  waits for (the claim, a lock or any other reason) makes no difference,
  and neither do the lines of the slice's earlier host requests. The slice
  has one turn at a time. While the turn lasts, no host request of the
  slice claims, and neither a host request of the line nor one of another
  resident or pending line whose client accesses wait in the slice is
  granted or sends back-invalidates. Their passes wait as for a line locked
  by a client transaction, and the request of the other line begins a turn
  of its own with its grant after the turn ends.
- The turn ends when a client access of the line starts (a read hit, a
  write or a stash), when a miss allocates into the line's way, when the
  walker removes the line, or when a pass finds a tag error in the set. It
  also ends 63 cycles after its count starts, unless the line is held
  again before then. The line is held in a cycle when the slice has a
  host hold of it (a grant awaiting GOAck or a snoop, until the slice has
  woken the passes that wait for its end), when the walker has a lock on
  its way, or when a client access of the line sleeps on a lock of the line
  or of its set, until the slice wakes it at that lock's release. Such a
  lock is taken by a transaction on the line, for example the write into
  the line of the data that the access's own snoop brought back, or of a
  writeback's data. The
  line is free in every other cycle. The count starts once the line is
  free and the client accesses of the line that its release woke have had
  their replay, that is at the first client pass of the line that reaches
  the decision stage and finds the line neither held nor locked, its fill
  not pending and no older access of the line ahead of it, or in the first
  cycle in which no client access of the line is woken or has a pass in
  the pipeline, and at the latest once the line has been free for 23
  cycles. Whenever the line is held again, the count stops and starts anew
  after the next release. While a host request of the line waits, its
  passes find the GO lock, the snoop of a client access, a walker lock or
  the lock of a transaction, so these keep the turn open however long they
  last, and the line's client accesses that sleep on them need no pass to
  do so. Host request passes play no part in the count.
- Until the count starts, the slice replays the woken client accesses of
  the turn's line ahead of every other woken client access, so other
  accesses that keep being woken and failing (for want of a tracker entry,
  a buffer or a hold entry, say) cannot delay that replay, and once it has
  waited 4 cycles for its pipeline slot it also goes ahead of host
  messages, fills and new requests. It comes within 24 cycles of the
  release (one cycle for the wake, at most 21 for the replay's slot and 2
  cycles to the decision stage), not counting cycles in which the
  pipeline takes no pass at all. The turn ends at most 86 cycles after
  the line's last release, or 63 cycles after it when the release wakes no
  client access of the line. A host request of a line that no client takes
  therefore waits at most 86 cycles after the last hold or lock of the
  line ends.
- The turn bounds the wait of a client access behind host requests of its
  line. The oldest waiting client access of the line starts within
  G + S + W + 60 cycles of the grant that began the turn, where G is the
  time from that grant's GO to its GOAck at the port, S is the time from the
  access's back-invalidates to their last answer (zero when it sends none),
  and W is the time from the pass of that answer to the end of the write
  into the line of the dirty data that the answer returned, or that a
  writeback absorbed by the back-invalidate brought (zero when there is
  none).
  The 60 cycles are 4 for the GO to leave, 4 for the pass of the GOAck, 4 for
  the pass of the last answer, and twice 24 for a replay after a release (one
  cycle for the wake, at most 21 for the replay's slot and 2 cycles to the
  decision stage). A replay that finds the returned data still being written
  sleeps until the write releases the line, and the replay after that
  release comes within W + 24 cycles of the answer's pass. W is not seen at
  the ports and has no fixed bound, because the write waits in the slice
  behind the fills and writes queued before it, as a fill does. At most
  one host request of the line is granted between two starts of client
  accesses of the line while they wait, and client
  accesses of one line start in age order (see Ordering and outcomes). A
  client access with k older accesses of its line waiting in the slice (k is
  at most 15) therefore starts after at most k + 2 grants of host requests of
  its line. Each of these grants comes within its request's bound below, and
  each of the k + 1 turns that follow ends within G + S + W + 60 cycles of
  the grant that began it. The bound assumes the resources that the access needs
  (a tracker entry, buffers and a free hold entry for its back-invalidates)
  and no walker lock or tag error on the set. A write reaches its slice
  only once its data holds a pool entry. While client data fills its share
  of the pool, the slice's two write-data lanes take turns at the entries
  given back, so the writes of every port keep reaching the slice. A walker lock on the way adds
  the walker's work on the set.
- The wait of a host request whose line is resident or pending is bounded
  as follows. T is the time from the request's first pass in its slice to
  the last release of a lock on the line that is not the request's own
  (zero when there is none). The claim leaves only the transactions in
  flight at its first pass to hold such locks, together with the
  writeback of an agent that held the line then and the answers to
  back-invalidates already sent. Under a turn the request claims from its
  first pass after the turn ends, so T also covers the host holds of the
  turn, the locks that its client accesses sleep on and the client
  accesses that start before that pass. A request that
  a turn of another line holds off counts the rest of that turn in T, which
  ends within G + S + W + 60 cycles of the grant that began it, or within 86
  cycles of that line's last release when none of its client accesses
  starts. R is the time
  from the pass that sends the request's own back-invalidates to the pass
  that takes the last answer. The granting pass reaches the decision stage
  within T + 52 cycles of the request reaching its slice, which happens
  only after every earlier request of that slice has been granted, or
  within T + R + 86 cycles when the request must snoop. A request reaches
  its slice in the cycle after its HREQ at the port, or in the cycle after
  the grant of the slice's previous request when that one was still
  waiting. The GO leaves on DRSP 4 cycles after the granting pass reaches
  the decision stage, later only while it waits for a DRSP credit or behind
  client read data queued ahead of it in the slice's response queue. A turn
  puts at most 87 cycles between the last release and the request's
  replay: 86 until the turn ends (above) and one for the wake. A request
  that meets a turn is granted within T + 149 cycles, or T + R + 183 when
  it must snoop, which leaves 10 cycles to spare. The 52 cycles are 18
  for the first pass (at most 16 cycles for a slot and 2 cycles to the
  decision stage) and 34 for the replay after the last release (one cycle
  in flight, the nap of 15 cycles, 16 cycles for a slot and 2 cycles). A
  snoop adds R and a second replay of 34 cycles. Each slice has eight host
  holds (grants awaiting GOAck, snoops and held victims), and a pass that
  needs another waits for one to end. The bound assumes a free
  hold entry, room for the GO and back-invalidate credits at the passes
  that need them, and no tag error on the set. A walker lock on the way
  adds the walker's work on the set (see Maintenance operations). If the
  walker drops the line while it is claimed, the request is handled as a
  miss from its next pass.
- A back-invalidate is sent to an agent only when none is outstanding for
  that agent and line, so an agent never holds more than one
  back-invalidate per line.
- **DirtyEvict** writes its data into the line, marks it dirty, clears the
  agent's sharer bit and owner flag and is answered with WbCmp.
  **CleanEvict** clears the sharer bit and owner flag and is answered with
  WbCmp in the same way. Each writeback gets one WbCmp.
- A BISnpInv takes RspI or RspIFwdM as its answer. RspS or RspSFwdM to a
  BISnpInv is a protocol error. It is logged as ErrHostProto and dropped,
  and so are the data beats of a RspSFwdM. A BISnpData takes any of the
  four answers. After RspS or RspSFwdM the agent stays a sharer without the
  owner flag, and after RspI or RspIFwdM its sharer bit is cleared.
- Dirty data returned with RspIFwdM or RspSFwdM is written into the line,
  which becomes dirty, or, for an eviction, into the victim's buffer.
- A client read of an owned line, and a maintenance clean, downgrade the owner
  with BISnpData first. A client write, a stash, an eviction and a
  maintenance invalidate send BISnpInv to all sharers first.
- An evicted host-held line stays held by the block, with its data and its
  address locked, until all back-invalidates for it have been answered. The
  block's own dirty data of the victim is written to memory at the
  eviction, without waiting for the answers, and dirty data that an agent
  returns is written after it, so memory ends with the agent's data. No
  other write of the line reaches memory in between, and no read of the
  line reaches memory before the last of these writes. A host-held line is
  therefore always either resident or held as a victim.
- A writeback of a line that is locked by a transaction in progress (for
  example a back-invalidate or an eviction) is absorbed by that transaction,
  which takes its data and clears the agent's sharer bit. This includes a
  writeback that arrives just behind the eviction of its line, even one
  cycle behind the miss that chose the victim. It waits until the eviction
  is set up and is then absorbed by it, so the eviction writes the data of
  a DirtyEvict to memory, and it is never logged as ErrOrphanWb.
- A writeback of a line that is neither resident nor held can only follow a
  lost tag entry. Whichever agent sends it, its data (for DirtyEvict) is
  written to memory, it is answered with WbCmp so that the agent does not
  hang, and ErrOrphanWb is logged.
- A message that the line's state does not expect (for example a GOAck with
  no grant pending, or a response with no back-invalidate outstanding) is
  logged as ErrHostProto and dropped. A writeback of this kind is still
  answered with WbCmp and its data is discarded.
- GO data carries the poison bit of each half. Poisoned data from the host is
  stored as poisoned.
- A host request that misses is allocated to the partition that the
  host-agent partition map (see Registers) gives the agent. A host request
  that finds no eligible way is held in the block and retried until it can
  allocate (see Replacement).
- A host request that misses and finds a usable way but no tracker entry or
  no buffer is owed the next ones that free in its slice, in the same way as
  a write-back of a maintenance operation, and the one of the two that began
  to wait first goes first. It allocates within the longest transaction that
  holds a tracker entry or buffer of its slice when it first waits, plus 54
  cycles: its nap of 15 cycles, at most 16 cycles for a slot in the
  pipeline, its trip of 8 cycles, and one revisit of the walker of
  WalkShare + 11 = 15 cycles when a write-back began to wait first. A host request that waits for its
  slot gets one within 16 cycles, whatever the client load. From then on it
  is granted as any miss is, so client misses that keep every entry busy
  cannot delay its grant beyond that.

Messages the block does not expect
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block decides the following cases, which the agent rules leave open or
forbid. Each one that is logged is logged once, as ErrHostProto unless
stated otherwise, by the line's slice.

- A writeback is expected only from an agent that the directory lists as a
  sharer of the resident or held line, and a DirtyEvict only from the owner.
  Any other writeback of a resident or held line is logged and answered
  with WbCmp, and its data is discarded. The directory is not changed.
- An answer is expected only from an agent with a back-invalidate of that
  line outstanding. Any other answer is logged and dropped with its data.
  A back-invalidate is outstanding from the cycle the block sends it on
  the DBI channel, so an answer to one that the block has decided but not
  yet sent is logged and dropped in the same way. That back-invalidate is
  still sent and must be answered.
  RspS or RspSFwdM to a BISnpInv is logged and dropped too, and the
  back-invalidate stays outstanding, so the line stays locked until the
  agent answers it properly.
- A GOAck is expected only from the agent whose grant of that line is
  pending. Any other GOAck is logged and dropped.
- A message that carries data waits in the slice until both of its beats
  have arrived, and also while a client transaction of the block still
  writes its line or the victim of that line, so that the host's data is
  written after the block's own.
- Data for a held victim is written to memory when it arrives. When the
  line's tag entry was lost to an uncorrectable error while its
  back-invalidates were outstanding, forwarded data is written to memory in
  the same way.
- Each slice has room for the beats of 16 data-carrying messages, as many as
  the HWB and HRSP credits together, with one slot per agent and line, so a
  beat whose message has not arrived takes a slot of its own. Because the credit of such a message
  comes back only after its data has been used (see Link-ready levels and
  credits), a link that keeps to its credits never overruns it. A beat that
  finds no room anyway, which only a beat without its message can cause, is
  dropped and logged, and its message never completes.

Caching, replacement and partitions
-----------------------------------

Each of the 32 partitions has an occupancy counter per slice. A way counts
for the partition in its tag entry while it is pending a fill, clean or dirty
and not disabled. The configuration port shows the sum of the four slice
counters of each partition, and verification checks it against a recount of
the tag arrays.

Replacement
~~~~~~~~~~~

A miss that allocates picks a victim way in the line's set and rewrites the
set with the new line pending its fill. A way is never chosen while an older
operation uses it: a pass ahead of it in the slice pipeline, a tracker entry
(a fill, a held victim, a grant awaiting GOAck or a back-invalidate) or a
partial-write merge. A line that a host holds can be evicted with
back-invalidates, but not while it is locked. Disabled ways and ways
pending a fill are not eligible.

Among the eligible ways the order is:

1. invalid ways (only when the partition is below its maximum),
2. ways of partitions at their maximum,
3. the rest.

Within a class, ways that no host holds come first, then the highest
re-reference value, then the lowest way number. The re-reference value is
the usual 2-bit RRIP value. A line inserted by a read or a write starts at 2,
a stashed line at 1, and a hit sets it to 0. A stash that hits sets 0, and
the grant of a host request sets 0, also on a line allocated for it. An
invalid way keeps the value of the line it last held, and every way is at 0
after reset.

The candidates are the eligible ways that hold a line, or for a host request
that overrides the quotas the ways it may take. When none is at 3, they all
age by the same amount in the row write of the allocation, so that the
oldest reaches 3. Taking an invalid way ages nothing.

Stashed lines are the exception to the hit rule. A stash that allocates or
overwrites a line sets the spare bit of its tag entry, and the first client
read that hits the line clears the bit and sets the re-reference value to 3
instead of 0. A header is read once by a core, so once read it is the first
line of its set to go, and the headers still waiting for their read stay.
Later hits set the value to 0 as for any line. A client write that hits
the line also clears the bit, and host requests leave it alone.

When no way is eligible, a client read is answered from memory without
allocating and a client write or stash is written through to memory. A host
request is the exception, because inclusion needs the allocation. It takes a
way outside the quota rules (see Partitions and quotas) and never bypasses
the cache. It is held in the block and retried only while no way of its set
is usable, that is while every way is disabled, pending or used by an older
operation, or while its partition is at its maximum and its only lines in
the set are pending or used. The first pass that finds this claims the ways
it waits for (its partition's lines in the set at its maximum, otherwise the
whole set) until the request allocates. Client accesses that hit a claimed
way wait, and client misses do not choose a claimed way as victim, so no new
transaction starts on those ways. The wait is therefore bounded by the
longest fill, write, grant or back-invalidate in flight on them at that
pass, plus one nap of the host request of 15 cycles, at most 16 cycles for
its slot and one pass through the pipeline. A miss that needs a victim
buffer or back-invalidate credits while none is free also waits, for every
kind of requester.

Partitions and quotas
~~~~~~~~~~~~~~~~~~~~~

Each partition has a minimum and a maximum quota in lines of the whole cache,
set in QUOTA_MIN and QUOTA_MAX (see Quotas under Registers). The quota unit
adds the four slice counters of each partition and sends every slice two
flags per partition:

- at maximum, while the total is at or above QUOTA_MAX,
- protected, while QUOTA_MIN is not zero and the total is at or below
  QUOTA_MIN plus the guard band of 7 lines.

A change of a slice counter or of a quota register reaches the flags one
cycle later. With the reset values no partition is protected, and a
partition is at its maximum only when it holds every line of the full build,
so software that leaves the registers alone gets unconstrained partitions.

The guard band covers the lines that can leave a partition before its flag
changes. Each slice allocates at most one line per cycle and so takes at most
one line from a partition per cycle. A decision in cycle *t* reads flags made
from the counters as they stood after cycle *t* - 2, so the allocations of
cycles *t* - 1 and *t* are missing from them, at most 8 lines for the four
slices. A partition that is not protected holds at least its minimum plus 8
lines in the flags and at least its minimum after those allocations. The
band is therefore 4 x 2 - 1 = 7 lines. The same count bounds the overshoot
of a maximum.

Victim choice follows these rules:

- A way is eligible for a request of partition *p* when it is usable (see
  Replacement) and it belongs to *p*, or *p* is not at its maximum and the
  way's partition is not protected. Invalid ways are eligible only while *p*
  is not at its maximum. The order of Replacement then applies, and its
  second class holds the ways of partitions at their maximum.
- A client request never takes a way of another partition that is protected,
  so no partition drops below its minimum through client traffic.
- A host request of a partition *p* that is not at its maximum, for which
  no way is eligible and whose usable ways all hold lines of protected
  partitions, takes the best of those ways in the same order, and the slice
  reports a quota override. This is one of the two cases in which a
  partition drops below its minimum. Because *p* is not at its maximum, the
  override keeps *p* within the guard band above its maximum like any other
  allocation.
- A host request of a partition *p* that is at its maximum, when the set
  holds no line of *p* (pending, clean or dirty), takes the best usable way
  of the set that is not protected, in the order of Replacement (invalid
  ways, then ways of partitions at their maximum, then the rest). When every
  usable way holds a line of a protected partition it takes the best of
  those, which is the other case in which a partition drops below its
  minimum. Either way the slice reports a quota override and *p* goes one
  line further above its maximum. Invalid ways come first because the
  request adds a line to *p* whichever way it takes, and an invalid way
  costs no other partition a line.
- A host request of a partition at its maximum whose set holds lines of its
  partition, none of them usable, claims those lines, waits until one of
  them is usable and then replaces it. The wait is bounded as described
  under Replacement.
- A partition can exceed its maximum by the guard band through allocation
  and, through host requests at its maximum, by one more line in each set
  that held none of its lines. The excess is therefore at most 7 lines plus
  one line per set of the cache (4 x SetsPerSlice). The lines above the
  maximum are in the second class of every set, so replacement takes the
  excess back first, and a host request at the maximum replaces a line of
  its own partition whenever the set holds a usable one.
- The first client read of a stashed line (see Replacement) moves the line
  to the read's partition when the two differ, the read's partition is not at
  its maximum and the line's partition is not protected. Both counters change
  in the same cycle. A partition that receives headers for cores therefore
  holds only the headers that no core has read yet.
- Writing a quota never evicts a line by itself. After a maximum is lowered,
  the lines already allocated stay, the partition replaces only its own lines
  and its excess goes first when other partitions miss. A minimum raised
  above the present total protects the lines the partition holds.

After an uncorrectable tag error a slice decrements the counter of the
partition named by the damaged entry, and STATUS.OCC_APPROX is set. That
counter can then be one line off per damaged entry, and a decrement of a
counter that never counted the way can take it below zero. The quota unit
reads a counter of such a slice that is above 32,768 lines, the capacity of a
full-size slice, as zero, and otherwise keeps computing the flags from the
counters. Until reset the minimum and maximum therefore hold against the
counted lines, not against a recount of the tags.

Stash
~~~~~

A stash allocates its line without reading memory and marks it dirty. A
stash that hits overwrites the line, and when a host holds that line its
copies are back-invalidated first. A stash that misses is written through to
memory in two cases, each counted by its reason:

=========== ==================================================================
Reason      Condition
=========== ==================================================================
WtAtMax     The partition is at its maximum and the set holds none of its
            lines (pending, clean or dirty)
WtNoWay     Any other case in which the set has no eligible way
=========== ==================================================================

A stash never writes through for lack of a tracker entry or a buffer. It
waits in the retry queue instead.

The first client read of a stashed line gives the line the distant
re-reference value (see Replacement) and can move it to the reader's
partition (see Partitions and quotas).

Errors
------

Tags are protected by a (48,41) SECDED code per entry, and data by a (72,64)
code per 64-bit word, with the first word of each 32-byte half coded
together with the half's poison bit as a 65-bit word. Data at rest in the
block's buffers (the line buffer pools of the slices, the write entries of
the data arrays and the reorder buffers of the client ports) is protected in
the same way, so a single-bit error in any stored data is corrected and a
double-bit error poisons its half.

Tag errors
~~~~~~~~~~

- A correctable tag error is corrected and written back, and ErrTagCorr is
  logged for the entry. The access in progress completes normally, a little
  later.
- An uncorrectable tag error disables the entry's way until reset. The way
  is skipped by lookup and replacement from then on, and the line it held is
  lost. If that line was dirty or host-held, its newest data is lost too.
  ErrTagUncorr is logged for the entry. If the entry held a line, the
  occupancy counter of the partition found in it is decremented, and the
  counters-approximate status bit is set until reset, because that partition
  field may itself be wrong.
- A lookup that finds several damaged entries in one row handles each of
  them as above, so each is logged and counted once. The events of one row
  can reach the log over several cycles, and the slice starts no new lookup
  until they have all been reported.
- The set then enters the slice's error-set table (4 entries per slice).
  While a set is listed, each miss to it is filled with poison instead of
  memory data, because the lost line may have been dirty. A client read then
  gets SLVERR on all beats, and a host read gets poisoned data. Hits in the
  set are served normally. Writing ERRSET_CLEAR empties the tables of all
  slices. Lines filled with poison while their set was listed stay poisoned
  until they are overwritten or evicted.
- When the table is full the set is not listed and ErrErrsetFull is logged
  along with ErrTagUncorr.
- A patrol scrubber reads one set per scrub interval (a register) while it
  is enabled, and corrects tag errors as above. A scrub read that falls due
  is made within 64 cycles however busy the slice is, so each slice visits
  all of its sets within SetsPerSlice x (SCRUB_INTERVAL + 64) cycles.

Data errors and poison
~~~~~~~~~~~~~~~~~~~~~~

- A correctable data error is corrected in the data returned. The stored
  line is not rewritten, so each read of it logs the error again until the
  line is written or evicted.
- An uncorrectable data error poisons the 32-byte half it is in. A client
  read gets SLVERR on each beat from that half, a host read gets the half
  with its poison bit set, and a dirty victim is written to memory with WUSER
  set on that beat. A clean victim is dropped, so the next read of the line
  gets memory's data.
- An error in a buffer is corrected, or poisons its half, in the same way as
  the data leaves the buffer.
- A poisoned half of a cached line stays poisoned until a write sets all 32
  of its bytes, or until the line is dropped as a clean victim. A partial
  write into a poisoned half leaves it poisoned.
- A dirty line with a poisoned half is written back with WUSER set on that
  beat, and the memory model is expected to return RUSER set for it. Because
  RUSER on either beat poisons the whole line, both halves of such a line are
  poisoned when it is read back from memory.

Each read of stored data with an error logs one event, uncorrectable when any
word read has a double-bit error and correctable otherwise:

- The data array logs ErrDataCorr or ErrDataUncorr for each line it reads
  from its banks (for a hit, a merge with a partial write or a victim),
  naming the set and way.
- The data array logs ErrBufCorr or ErrBufUncorr for each write entry whose
  RAM copy has an error when the entry is written into the banks, naming the
  set and way.
- The memory interface logs ErrBufCorr or ErrBufUncorr for each 32-byte row
  it reads from the line buffer pool, naming the line of the entry (the
  request's line, or the victim's for a write-back).
- The front end logs ErrBufCorr or ErrBufUncorr for each beat it reads from a
  reorder buffer, with no set, way or address. The event is in the log at
  most six cycles after the beat's first cycle on R, whatever the other
  ports show, so also when all eight ports show damaged beats in the same
  cycles. A read of ERR_COUNT or ERR_STATUS whose setup phase is six or more
  cycles after that first cycle includes the event.

Error log
~~~~~~~~~

The configuration unit keeps the error log. Each slice reports error events
from four sources, and the host port and the front end each report from one
source of their own. An event carries a kind, the set, the way and, where it
is known, the line address. A source may report several events of one kind
together in a batch, and all of them are counted. The set, way and address
are then those of the oldest of them, also when events of that kind keep
arriving while the batch waits. The tag path sends batches of up to 63
events, the memory interface and the front end up to sixteen, the data array
up to eight, the host directory up to four and the host port up to seven.
Events of one kind that a source meets in one cycle are ordered by the
source, and the host directory of a slice, which can meet the event of a pass
and the event of a data beat lost for want of room in one cycle, takes the
pass's event as the older.

.. list-table::
   :header-rows: 1
   :widths: 7 16 37 24 16

   * - Code
     - Kind
     - Event
     - Reported by
     - Interrupt at reset
   * - 1
     - ErrTagCorr
     - Correctable tag error, one per entry
     - tag path
     - disabled
   * - 2
     - ErrTagUncorr
     - Uncorrectable tag error, one per entry
     - tag path
     - enabled
   * - 3
     - ErrDataCorr
     - Correctable data error, one per line read
     - data array
     - disabled
   * - 4
     - ErrDataUncorr
     - Uncorrectable data error, one per line read
     - data array
     - enabled
   * - 5
     - ErrMemRead
     - Memory read error or RUSER poison, one per R beat
     - memory interface
     - disabled
   * - 6
     - ErrMemWrite
     - Memory write error, one per B response
     - memory interface
     - enabled
   * - 7
     - ErrOrphanWb
     - Host writeback of a line neither resident nor held
     - host directory
     - enabled
   * - 8
     - ErrHostProto
     - Unexpected host message
     - host directory, host port
     - enabled
   * - 9
     - ErrErrsetFull
     - Uncorrectable tag error with the error-set table full, one per lookup
     - tag path
     - disabled
   * - 10
     - ErrBufCorr
     - Correctable error in a buffer: one per data array write entry
       written, pool row read or reorder buffer beat read
     - data array, memory interface, front end
     - disabled
   * - 11
     - ErrBufUncorr
     - Uncorrectable error in a buffer, counted as for ErrBufCorr
     - data array, memory interface, front end
     - enabled

For each kind the log keeps a saturating 16-bit count and a status bit.
Each event is counted and sets its status bit, even when several sources
report in the same cycle. Status bits are cleared by writing 1 (W1C).

The first-error capture holds the kind, reporting unit, slice, source, set,
way and line address of one event, and a valid bit. It is filled by an event
while the valid bit is clear and stays frozen until software clears the
valid bit by writing 1 to it. When several events arrive in the same cycle,
slice events win over the block-level sources, and among them the lowest
slice and then the lowest source is captured. The host port comes before
the front end.

``irq_o`` is high while any ERR_STATUS bit whose interrupt enable is set
is high, or while MAINT_STATUS.DONE or MAINT_STATUS.REFUSED is set with its
enable in MAINT_IRQ_EN. Clearing the status bit or the enable lowers it.

Maintenance operations
----------------------

Software starts a maintenance operation through the MAINT registers (see
Maintenance under Registers). There are three operations, each over a scope
that is either a range of line addresses or one partition:

============= ==============================================================
Operation     Effect on each line of the scope
============= ==============================================================
CLEAN         Dirty data is written to memory and the line stays resident
              and clean. An agent that owns the line (E or M) is downgraded
              with BISnpData first, and data it returns is written to memory.
INVAL         The line leaves the cache and every agent that holds it is
              sent BISnpInv. Dirty data, the block's own or returned by an
              agent, may or may not be written to memory.
CLEAN_INV     The line leaves the cache after its dirty data, including data
              returned by agents, has been written to memory. Every agent
              that holds it is sent BISnpInv.
============= ==============================================================

A line is in the scope of a range operation when FIRST <= LA <= LAST, with
the line addresses of the MAINT_FIRST and MAINT_LAST registers. A line is in
the scope of a partition operation when its tag entry names that partition.
In the reduced build address bits
at PaWidth and above are taken as zero, as on the client ports.

An operation starts in the cycle after the access phase of the write that
starts it and ends when MAINT_STATUS.DONE is set. When DONE is set, every
line of the scope whose last write was ordered before the start has been
handled as above: a write whose B handshake, or a host writeback whose
WbCmp, came before the setup phase of the starting write is covered, and
so is every earlier write to the line in the slice order. Memory holds that
data for CLEAN and CLEAN_INV, no agent holds such a line as owner after
CLEAN, and no agent holds it at all after INVAL or CLEAN_INV. The block may
handle a line that is written or allocated while the operation runs, or
one that a first read moves into or out of the partition while it runs, or
leave it, and either outcome is correct. The same holds for a line that a
host agent requests after the start, before or after the block's
back-invalidate or downgrade of it for the operation. Such a line can stay
resident and held after INVAL or CLEAN_INV, and the agent whose RdOwn was
ordered after the start can own it when CLEAN sets DONE, but for CLEAN and
CLEAN_INV the data that the line held before that request is in memory at
DONE. Client and host traffic goes on during an operation, and every access
to a line in the scope keeps the ordering rules of Ordering and outcomes. A
line that is invalidated is simply read again from memory by a later
access.

Each slice walks its own sets in order through its request pipeline, one
pass per set. While a walk runs, the walker has a share of one pipeline slot
in WalkShare = 4. A walker pass that has waited WalkShare - 1 = 3 cycles for
a slot takes the next one ahead of every other source but a due scrub read.
A due scrub read and a pass to the same set one stage ahead can each delay
it, so a walker pass enters the pipeline within WalkShare + 3 = 7 cycles of
being offered, whatever the client and host load. Cycles in which the
pipeline is held for a tag error are not counted. Under a saturating load,
client and host requests lose at most one slot in four while a walk runs,
and none when no operation runs. The walker takes the same number of slots
at any load, one for each set and one for each revisit.

On an idle block an operation that finds nothing to write back and no
host-held line completes within 2 x SetsPerSlice + 64 cycles of its start.
A slice reports its part done only after its walk has ended and every
tracker entry and write-back that was in flight when the walk ended has
drained, so a line evicted just ahead of the walker is in memory before
DONE.

A pass starts at most one piece of work: an invalidate of the clean lines of
one partition, one write-back, or the back-invalidates or downgrade of one
host-held line. The walker returns to a set while it has work left there or
while a way that it must still handle is pending or held by a transaction.
The work of a set is bounded by the first pass that leaves work there,
which records the ways that then hold a line:

- A way that held no line at that pass, a way whose line the walker has
  written back or dropped, and a way that became pending after that pass
  hold lines allocated during the operation, and the walker leaves them.
- A recorded way on which a pass of the walker leaves work is locked until
  the walker has finished with it. Client accesses and host requests that
  hit its line wait, as they do for a line locked by a transaction, while
  fills, host writebacks, answers and evictions go on. A host request whose
  own back-invalidates already lock the line is not held back. The lock is
  what bounds the walker: a line that client writes or requests of several
  agents keep busy would otherwise be held by a new transaction at every
  pass of the walker.
- The walker snoops the holders of a way at most once. It then writes back
  the line's dirty data, keeping the line resident if a host still holds
  it, and sends no further back-invalidate or downgrade.

A recorded way can therefore be held only by the transaction in flight
when a pass first found work on it (a fill, a client write, or a host
request with its back-invalidates and grant), by the walker's own
back-invalidates or downgrade and the data they return, and by one
writeback of each agent that held the line then, because no agent gets the
line again while it is locked. Each way takes at most two passes that start
work, and a set at most 2 x NumWays + 1 = 33 passes besides those that find
a recorded way pending or held, or find no tracker entry or buffer for a
write-back.

Under a saturating load every pass of the walker waits for its slot, and a
revisit takes at most 8 more cycles through the pipeline and back to the
walker. At any load an operation therefore completes within

  (WalkShare + 3) x SetsPerSlice + 64 cycles

(1,856 cycles in the reduced build and 14,400 in the full build), plus
WalkShare + 11 = 15 cycles for every revisit that starts work, plus, for
every set with work left, the longest transaction in flight on its
recorded ways when the walker found the work there and one host round trip
for the walker's own back-invalidates, and then the drain. Further client
writes and host requests to the line cannot extend it, because they wait
for the lock. A client access or host request that waits for the lock waits
no longer than the walker's work on that set.

A write-back that finds no tracker entry or no buffer at its pass is owed
the next ones that free in its slice. Until it has started, client accesses
take no tracker entry and no buffer there, and host writebacks and answers
use only the entry reserved for them. The slice's host request is the one
requester that can go first, when it began to wait before the write-back
(see Slice actions under Host coherence port). A write-back therefore starts
within the longest transaction that holds a tracker entry or buffer of its
slice when it first waits, plus 54 cycles: one revisit of 15 cycles, and 39
cycles for the pass of a host request that goes first (its nap of 15 cycles,
at most 16 cycles for its slot and its trip of 8 cycles). The bound of an
operation above grows by this wait for each write-back that found no entry
or buffer. Client misses that keep every entry busy cannot extend it,
because each of them must wait for the write-back.

During a CLEAN, client accesses to a line being written back wait for its
write response. The address lock of the write-back is what keeps any later
write of that line to memory, by an eviction or another write-back, behind
it, so the lock must cover the line until memory has taken the data.

Walker passes are not counted as hits or misses. A line that an operation
removes leaves the occupancy of its partition. Errors found during a walk
are logged as for any other access. A dirty line with uncorrectable data is
written to memory with its poison, and a memory write error is logged as
ErrMemWrite. Neither stops the operation.

Only one operation runs at a time. A start request is refused, with
MAINT_STATUS.REFUSED set and the reason in MAINT_STATUS.REASON, in the
following cases, checked in this order:

====== =========== ===========================================================
Reason Name        Case
====== =========== ===========================================================
1      BUSY        An operation is running. It goes on unchanged.
2      BAD_OP      OP is 0.
3      BAD_RANGE   A range operation whose LAST line address is below FIRST.
4      BAD_PART    A partition operation whose PART is 32 or above.
====== =========== ===========================================================

A refused request leaves the running operation, BUSY, DONE and the
command to the slices as they were. The fields of MAINT_CTRL written by the
refused write still take their new values, as for any write of a
read-write register. A reset stops an operation in progress, and after it
MAINT_STATUS reads zero.

Configuration port
------------------

The APB4 port has a 16-bit byte address and 32-bit data. Bits 1:0 of the
address are ignored. A transfer completes without wait states, except a read
of the low word of an event counter, which takes one or two. ``apb_pready_o``
is also low while the block is held in reset and for one cycle after. PSTRB is
honoured byte by byte and PPROT is ignored. An access to an unmapped address,
or a write to a read-only register, completes with ``apb_pslverr_o`` asserted
and changes nothing. Such a read returns zero.

Registers
---------

The configuration unit is an APB4 subordinate with 32-bit data and a 16-bit
byte address. Every register is one 32-bit word, and the two low address
bits are ignored. PREADY is low while the block is in reset and in the first
cycle after it, and high otherwise, so every later transfer completes in its
first access phase. The one exception is a read of the low word of an event
counter (see Event counters), which holds PREADY low for one or two cycles
of its access phase. Byte strobes are honoured on writes, and a field changes
only where the strobe of its byte is set. PPROT is accepted and ignored. The
port works as soon as reset is released, while the slices are still
initializing their tag arrays.

PSLVERR is asserted in the access phase of a transfer to an address that
holds no register, and of a write to a read-only register. Such a write
changes nothing. Reads of write-only fields and reserved bits return zero,
and writes to reserved bits are ignored.

Read data is sampled in the setup phase of a read, so a read returns the
register values of the cycle before its access phase.

The C register header of the block gives every offset, mask and shift below
with the prefix ``IA_LLC_``, and the address macros of the tables.

Access types
~~~~~~~~~~~~

====== =====================================================================
Type   Meaning
====== =====================================================================
RO     Read only. A write is answered with PSLVERR.
RW     Read and write.
W1C    Writing 1 clears the bit. Writing 0 has no effect.
W1P    Writing 1 produces a one-cycle pulse. Reads return 0.
WC     Any write whose strobes cover the field clears it.
====== =====================================================================

Summary
~~~~~~~

================= ===================== ====== ================================
Offset            Name                  Access Contents
================= ===================== ====== ================================
0x0000            ID                    RO     Block identifier
0x0004            VERSION               RO     Register map version
0x0008            STATUS                RO     Initialization and counter state
0x0010            CTRL                  RW     Patrol scrub control
0x0014            ERRSET_CLEAR          W1P    Clears the error-set tables
0x0100            ERR_STATUS            W1C    One bit per error kind
0x0104            ERR_IRQ_EN            RW     Interrupt enable per error kind
0x0108            ERR_CAPTURE           RO/W1C First error, fields and valid bit
0x010C            ERR_ADDR_LO           RO     First error, address bits 31:0
0x0110            ERR_ADDR_HI           RO     First error, address bits 39:32
0x0144 to 0x016C  ERR_COUNT[1..11]      WC     Count per error kind
0x0200 to 0x021C  AGENT_PART[0..7]      RW     Partition of each host agent
0x0300 to 0x037C  OCC[0..31]            RO     Occupancy of each partition
0x0400 to 0x047C  QUOTA_MIN[0..31]      RW     Minimum quota of each partition
0x0480 to 0x04FC  QUOTA_MAX[0..31]      RW     Maximum quota of each partition
0x0500 to 0x05FC  reserved              \-     Quota registers
0x0600            MAINT_CTRL            RW/W1P Operation, scope and start
0x0604            MAINT_FIRST_LO        RW     First line, address bits 31:6
0x0608            MAINT_FIRST_HI        RW     First line, address bits 39:32
0x060C            MAINT_LAST_LO         RW     Last line, address bits 31:6
0x0610            MAINT_LAST_HI         RW     Last line, address bits 39:32
0x0614            MAINT_STATUS          RO/W1C Busy, done, refused and reason
0x0618            MAINT_IRQ_EN          RW     Interrupt enables of DONE and
                                               REFUSED
0x061C to 0x07FC  reserved              \-     Maintenance registers
0x0800 to 0x0CFC  CNT_LO/CNT_HI[k][p]   RO     Event counters, 48 bits each
0x0D00            CNT_CLEAR             W1P    Clears every event counter
0x0D04 to 0x0FFC  reserved              \-     Counters
0x1000 to 0x13FC  QUEUE_PART[0..255]    RW     Queue-to-partition table
================= ===================== ====== ================================

Every other address, including the reserved windows, 0x000C, 0x0018 to
0x00FC, 0x0114 to 0x0140 and 0x0170 to 0x01FC, answers with PSLVERR. The
reserved windows will hold later registers, and software must not rely on
them answering with an error.

Identification and status
~~~~~~~~~~~~~~~~~~~~~~~~~

ID (0x0000) reads 0x49414C43.

VERSION (0x0004) reads 0x00000102.

======= ========== ====== ===== ==============================================
Bits    Field      Access Reset Meaning
======= ========== ====== ===== ==============================================
7:0     MINOR      RO     0x02  Minor version
15:8    MAJOR      RO     0x01  Major version
======= ========== ====== ===== ==============================================

STATUS (0x0008)

======= ========== ====== ===== ==============================================
Bits    Field      Access Reset Meaning
======= ========== ====== ===== ==============================================
3:0     INIT_DONE  RO     \-    Bit s is set once slice s has initialized its
                                tag array
8       OCC_APPROX RO     \-    Set while any slice's occupancy counters are
                                approximate, after an uncorrectable tag error
                                and until reset
======= ========== ====== ===== ==============================================

Both fields follow their inputs from the slices and have no reset value of
their own.

Control
~~~~~~~

CTRL (0x0010)

======= ============== ====== ====== =========================================
Bits    Field          Access Reset  Meaning
======= ============== ====== ====== =========================================
0       SCRUB_EN       RW     1      Patrol scrub enable in every slice
31:16   SCRUB_INTERVAL RW     1024   Cycles between patrol scrub passes
======= ============== ====== ====== =========================================

ERRSET_CLEAR (0x0014)

======= ============== ====== ====== =========================================
Bits    Field          Access Reset  Meaning
======= ============== ====== ====== =========================================
0       CLEAR          W1P    0      Empties the error-set table of every
                                     slice, so misses to those sets read
                                     memory again
======= ============== ====== ====== =========================================

The pulse reaches the slices in the cycle after the access phase.

Error log
~~~~~~~~~

Errors are reported by three kinds of unit. Each slice has four sources,
numbered as follows, and the host port and the front end have one each, so
up to eighteen reports can arrive in one cycle. A report carries a batch of
one to 63 events of one kind (Error log under Errors gives the kinds and
the batch size of each source).

====== ====================
Source Unit within a slice
====== ====================
0      Tag path
1      Data array
2      Memory interface
3      Host directory
====== ====================

==== ========== ==================================================
Unit Name       Events
==== ========== ==================================================
0    SLICE      Events of the four sources of each slice
1    HOST       Events of the host port itself
2    FE         ECC events of the reorder buffers of the client ports
==== ========== ==================================================

Each event carries one of these kinds. The kind is the bit position in
ERR_STATUS and ERR_IRQ_EN and the index of ERR_COUNT.

==== ============ ============================================== =============
Kind Name         Event                                          IRQ at reset
==== ============ ============================================== =============
1    TAG_CORR     Correctable tag error, corrected and rewritten No
2    TAG_UNCORR   Uncorrectable tag error, way disabled          Yes
3    DATA_CORR    Correctable data error                         No
4    DATA_UNCORR  Uncorrectable data error, beat poisoned        Yes
5    MEM_READ     Memory read error or poisoned fill             No
6    MEM_WRITE    Memory write error                             Yes
7    ORPHAN_WB    Host writeback of a line that is not held      Yes
8    HOST_PROTO   Host message that its state does not expect    Yes
9    ERRSET_FULL  Error-set table full                           No
10   BUF_CORR     Correctable error in a line buffer pool, a     No
                  data array write entry or a reorder buffer
11   BUF_UNCORR   Uncorrectable error in a line buffer pool, a   Yes
                  data array write entry or a reorder buffer,
                  beat poisoned
==== ============ ============================================== =============

An event is logged two cycles after its unit presents it. Every event is
counted in ERR_COUNT of its kind and sets its bit in ERR_STATUS, also when
several units and sources report in the same cycle and when one report
carries several events. When ERR_CAPTURE.VALID
is clear, the next event is captured. If several arrive in one cycle, a
slice event is taken first, the one with the lowest slice number and then
the lowest source number, then a host port event and last a front end
event. The capture then stays frozen until software clears VALID.

When an event and a software clear meet in the same cycle, the event wins:
its status bit stays set, its count restarts from the events of that cycle,
and the event is captured if VALID was being cleared.

IRQ is a level, asserted while any bit of ERR_STATUS is set whose
ERR_IRQ_EN bit is set. It follows the registers in the same cycle.

ERR_STATUS (0x0100)

======= ========== ====== ===== ==============================================
Bits    Field      Access Reset Meaning
======= ========== ====== ===== ==============================================
11:1    STATUS     W1C    0     Bit k is set by an event of kind k
======= ========== ====== ===== ==============================================

ERR_IRQ_EN (0x0104)

======= ========== ====== ====== =============================================
Bits    Field      Access Reset  Meaning
======= ========== ====== ====== =============================================
11:1    ENABLE     RW     0x9D4  Bit k lets ERR_STATUS bit k raise IRQ
======= ========== ====== ====== =============================================

ERR_CAPTURE (0x0108)

======= ========== ====== ===== ==============================================
Bits    Field      Access Reset Meaning
======= ========== ====== ===== ==============================================
3:0     KIND       RO     0     Error kind
5:4     SLICE      RO     0     Reporting slice, zero for the other units
7:6     SOURCE     RO     0     Reporting source within the slice, zero for
                                the other units
18:8    SET        RO     0     Set, from the tag path, the data array and
                                the host directory, and zero from the other
                                sources
23:20   WAY        RO     0     Way, from the tag path and the data array;
                                not specified from the host directory and
                                zero from the other sources
25:24   UNIT       RO     0     Reporting unit (SLICE, HOST or FE)
31      VALID      W1C    0     An event is captured
======= ========== ====== ===== ==============================================

ERR_ADDR_LO (0x010C) and ERR_ADDR_HI (0x0110) hold the byte address of the
captured line, bits 31:0 and 39:32 (in ERR_ADDR_HI bits 7:0). The six line
offset bits read as zero. The address is the request line where the source
knows one and is zero otherwise. Every capture field and both address
registers read as zero while VALID is clear.

ERR_COUNT[k] (0x0140 + 4k, for k from 1 to 11)

======= ========== ====== ===== ==============================================
Bits    Field      Access Reset Meaning
======= ========== ====== ===== ==============================================
15:0    COUNT      WC     0     Events of kind k, saturating at 0xFFFF
======= ========== ====== ===== ==============================================

A write with the strobe of byte 0 or byte 1 set clears the count, whatever
the data. The word at 0x0140 belongs to no kind and answers with PSLVERR.

Tables and occupancy
~~~~~~~~~~~~~~~~~~~~

AGENT_PART[a] (0x0200 + 4a, for host agent a from 0 to 7)

======= ========== ====== ===== ==============================================
Bits    Field      Access Reset Meaning
======= ========== ====== ===== ==============================================
4:0     PART       RW     0     Partition charged for lines that agent a
                                brings in
======= ========== ====== ===== ==============================================

OCC[p] (0x0300 + 4p, for partition p from 0 to 31)

======= ========== ====== ===== ==============================================
Bits    Field      Access Reset Meaning
======= ========== ====== ===== ==============================================
17:0    LINES      RO     \-    Lines of partition p in the whole cache, the
                                sum of the four slice counters
======= ========== ====== ===== ==============================================

QUEUE_PART[q] (0x1000 + 4q, for receive queue q from 0 to 255)

======= ========== ====== ====== =============================================
Bits    Field      Access Reset  Meaning
======= ========== ====== ====== =============================================
4:0     PART       RW     q % 32 Partition of requests that name queue q in
                                 AxUSER
======= ========== ====== ====== =============================================

A table entry changes in the cycle after the access phase of its write. A
request takes its partition from the table at its AW or AR handshake.

Quotas
~~~~~~

QUOTA_MIN[p] (0x0400 + 4p) and QUOTA_MAX[p] (0x0480 + 4p), for partition p
from 0 to 31

======= ========== ====== ======= ============================================
Bits    Field      Access Reset   Meaning
======= ========== ====== ======= ============================================
17:0    LINES      RW     0 and   Minimum or maximum quota of partition p, in
                          131072  lines of the whole cache
======= ========== ====== ======= ============================================

QUOTA_MIN resets to 0 and QUOTA_MAX to 131,072, the line count of the full
build, so a partition that software leaves alone is unconstrained. Any 18-bit
value can be written. The quota unit reads both registers continuously, and
a new value applies from the cycle after the access phase of its write.

Maintenance
~~~~~~~~~~~

MAINT_CTRL (0x0600)

======= ========== ====== ===== ==============================================
Bits    Field      Access Reset Meaning
======= ========== ====== ===== ==============================================
1:0     OP         RW     0     1 CLEAN, 2 INVAL, 3 CLEAN_INV. 0 starts
                                nothing and is refused
4       BY_PART    RW     0     1 selects the partition scope, 0 the range
15:8    PART       RW     0     Partition of a partition operation
31      START      W1P    0     Starts an operation
======= ========== ====== ===== ==============================================

A write that sets START starts the operation with the OP, BY_PART, PART,
MAINT_FIRST and MAINT_LAST values as they stand after that write, so one
write can set the fields and start. The running operation keeps the values
it started with, and software may change the registers while it runs.

MAINT_FIRST_LO (0x0604) and MAINT_LAST_LO (0x060C)

======= ========== ====== ===== ==============================================
Bits    Field      Access Reset Meaning
======= ========== ====== ===== ==============================================
31:6    ADDR       RW     0     Address bits 31:6 of the first or last line
======= ========== ====== ===== ==============================================

MAINT_FIRST_HI (0x0608) and MAINT_LAST_HI (0x0610)

======= ========== ====== ===== ==============================================
Bits    Field      Access Reset Meaning
======= ========== ====== ===== ==============================================
7:0     ADDR       RW     0     Address bits 39:32 of the first or last line
======= ========== ====== ===== ==============================================

MAINT_STATUS (0x0614)

======= ========== ====== ===== ==============================================
Bits    Field      Access Reset Meaning
======= ========== ====== ===== ==============================================
0       BUSY       RO     0     An operation is running
1       DONE       W1C    0     An operation has completed
2       REFUSED    W1C    0     A start request was refused
6:4     REASON     RO     0     Reason of the last refused request (see
                                Maintenance operations)
======= ========== ====== ===== ==============================================

BUSY is set from the cycle after the access phase of an accepted start and
cleared in the cycle DONE is set. REASON keeps its value until the next
refusal.

MAINT_IRQ_EN (0x0618)

======= ========== ====== ===== ==============================================
Bits    Field      Access Reset Meaning
======= ========== ====== ===== ==============================================
1       DONE       RW     0     MAINT_STATUS.DONE raises ``irq_o``
2       REFUSED    RW     0     MAINT_STATUS.REFUSED raises ``irq_o``
======= ========== ====== ===== ==============================================

Event counters
~~~~~~~~~~~~~~

Each partition has five 48-bit event counters, one per kind below. Each
slice reports at most one event of each kind per cycle with the partition
of its request, so a counter can gain four in one cycle, and every event is
counted. A counter wraps from 2^48 - 1 to 0, and software takes differences
of successive readings. All counters read as zero after reset.

==== ================= =====================================================
Kind Name              Event
==== ================= =====================================================
0    HIT               Client or host request that hit
1    MISS              Client or host request that missed
2    STASH_WT_AT_MAX   Stash written through because its partition was at
                       its maximum and the set held none of its lines
3    STASH_WT_NO_WAY   Stash written through because the set had no eligible
                       way
4    QUOTA_OVERRIDE    Host request that took a way outside the quota rules,
                       either a protected way or any way while its partition
                       was at its maximum (see Partitions and quotas)
==== ================= =====================================================

An access that meets its line pending a fill, such as a later beat of a
FIXED burst or a read that joins another read's fill, counts as a hit.

Every client line access and every host request is counted once, however
often its slice retries or replays it. A WRAP burst that returns to the line
it started in is counted once for that line. A line access served without
allocating its line (a read bypass, a write-through or a stash written
through) counts as a miss. A host request is counted when it is granted, as
a miss if its line had to be allocated for it and as a hit otherwise. A host
request that loses its line before its grant, for example to an
uncorrectable tag error, allocates the line again and is still one request.
It counts one MISS, and one QUOTA_OVERRIDE if any of its allocations took a
way outside the quota rules.

CNT_LO[k][p] (0x0800 + 0x100k + 8p) and CNT_HI[k][p] (0x0804 + 0x100k + 8p),
for kind k from 0 to 4 and partition p from 0 to 31

======= ========== ====== ===== ==============================================
Bits    Field      Access Reset Meaning
======= ========== ====== ===== ==============================================
31:0    COUNT_LO   RO     0     CNT_LO: bits 31:0 of the count
15:0    COUNT_HI   RO     0     CNT_HI: bits 47:32 of the count taken by the
                                last CNT_LO read
======= ========== ====== ===== ==============================================

A read of CNT_LO takes the whole 48-bit count and holds PREADY low for one or
two cycles of its access phase. The count includes every event presented
before the setup phase of the read and none presented in the last two cycles
of its access phase. CNT_HI returns the upper bits of the count that the last
CNT_LO read took, whichever counter that was, and zero if there was none
since reset. To read a counter consistently, software reads CNT_LO and then
CNT_HI with no other CNT_LO read in between, and it never sees a carry
between the two words.

CNT_CLEAR (0x0D00)

======= ========== ====== ===== ==============================================
Bits    Field      Access Reset Meaning
======= ========== ====== ===== ==============================================
0       CLEAR      W1P    0     Sets every counter of every partition to zero
======= ========== ====== ===== ==============================================

The clear takes effect at once. Events presented in the cycle of the access
phase of the write and later are counted from zero.

Reset and initialization
------------------------

``rst_ni`` is asserted asynchronously. Its release is synchronized inside the
block, and the block leaves reset at the second rising edge of ``clk_i``
after ``rst_ni`` rises. The block has one clock domain and one reset, and
there is no partial reset.

While ``rst_ni`` is low the block drops all transactions in progress. All
valid, ready and credit outputs of the block are low, ``host_link_ready_o`` and
``irq_o`` are low, and the memory ports are idle. The memory model and the
host link model must be reset together with the block. A write that was in
flight may or may not have reached memory, and dirty lines in the cache are
lost, so after a reset the expected content of each line is what the memory
model holds.

After the block leaves reset:

- The APB port works from the first cycle. Registers hold their reset values.
- Each slice initializes its tag array, which takes SetsPerSlice/8 cycles
  (256 at full size, 32 in the reduced build). Until all slices are done, no
  client port asserts AWREADY, ARREADY or WREADY, and the memory ports stay
  idle. The client ports accept their first transfer no later than
  SetsPerSlice/8 + 16 cycles after ``rst_ni`` rises. A client that raises a
  valid in the first cycle after reset holds it, as AXI4 requires, and the
  transfer is accepted in the first cycle in which the ready is high.
- The host port raises ``host_link_ready_o`` only after initialization.
- The cache starts empty. All ways are invalid, the occupancy counters are
  zero, the error-set tables are empty and disabled ways are enabled again.

Performance targets
-------------------

The block must meet the following targets. ``make test`` measures all but
the victim partition target and fails when one is missed.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Measure
     - Target
     - Conditions
   * - First read-data beat of a hit
     - 14 cycles or fewer
     - Counted from the AR handshake to the first RVALID, on an idle block,
       RREADY high. The pipeline is built to deliver it at 10 cycles
   * - All-hit read throughput
     - At least 3.0 lines per cycle
     - All eight ports issue single-line reads (64-byte aligned, AxLEN 1,
       AxSIZE 5) to random resident lines, RREADY high
   * - Stash rate
     - 338 million lines per second (0.939 lines per cycle)
     - Ports 0 and 1 stash one header line per packet together. Cores on ports
       4 to 7 read each header once within 2,000 packets of its arrival. No
       stash writes through for lack of resources while its partition is under
       its maximum, and at least 95% of the core reads hit. Measured with the
       header partition's maximum at 2 MiB
   * - Full-line write rate
     - 0.5 lines per cycle for each port alone, 1.9 lines per cycle for the
       eight ports together
     - Single-line full writes (64-byte aligned, AxLEN 1, AxSIZE 5) to random
       resident lines, BREADY high, first on one port at a time and then on
       all eight
   * - Victim partition protection
     - At least 98% of its standalone hit rate
     - Victim partition with a 1 MiB minimum and a 512 KiB working set, while
       an aggressor partition streams write misses over four times the
       capacity

The stash target is measured with a 2 MiB maximum on the header partition.
A partition at its maximum keeps its number of lines in each set, so a stash
to a set that holds none of its lines writes through. The cores read the
headers with their own partitions, and each first read moves its header out
of the header partition, which then holds only the unread headers (about
1,000 at the target rate) and stays under its maximum.

A port writes a line every two cycles, the rate of its W channel, when the
slices have room. Each slice writes at most one full line into its data
array every two cycles, because the stage that moves write data from the
pool to the data array holds three lines. The four slices therefore take at
most 2.0 full-line writes per cycle together, and eight ports cannot all
write at 0.5. The slice of each line follows from its address, so a port
whose next line goes to a busy slice waits while another slice can be idle,
and eight ports writing random lines get at least 1.9 lines per cycle
together.

The victim partition target needs the full build and a long run, so it is
measured by ``make victim-partition`` outside CI.
