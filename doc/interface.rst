Yatton-L2 interface specification
==================================

Yatton-L2 is a 2 MiB, 16-way, inclusive L2 cache shared by eight cores and one
I/O agent. It is built as four banks selected by address bits [7:6]. Each bank
holds 512 sets of 16 ways of 64-byte lines, keeps a MESI directory over the
private L1 caches and runs its own misses on its own AXI4 memory port. Cores
attach through the five-channel core protocol described here, the I/O agent
through an AXI4 slave, and software through an APB4 slave.

This document specifies what is seen at the ports. It is the reference for the
testbench and the reference model.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``SETS``
     - 512
     - sets per bank, a power of two from 32 to 512 (128 for the layout build)
   * - ``PREF_EN``
     - 1
     - per-core prefetchers present
   * - ``PART_EN``
     - 1
     - way partitioning by requester class present
   * - ``AMO_EN``
     - 1
     - atomic ALU present
   * - ``IOP_EN``
     - 1
     - I/O-coherent AXI4 slave present

The capacity is ``4 * SETS * 16 * 64`` bytes. The tag of a line is address
bits [47:8+log2(SETS)].

Top-level ports
---------------

All ports are synchronous to ``clk``. Port groups for the eight cores and the
four memory masters are flattened vectors: field ``f`` of width ``W`` for core
``c`` is ``core_f[c*W +: W]``, and likewise for bank ``b`` of the memory
masters.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - the only clock
   * - ``rst_n``
     - in
     - 1
     - active-low asynchronous reset, release synchronized inside
   * - ``irq``
     - out
     - 1
     - level interrupt, high while an enabled ``IRQ_STATUS`` bit is set

Core port (one per core, ``c`` = 0 to 7)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every channel is a valid/ready channel. A transfer happens in a cycle in which
both valid and ready are high. Valid must not wait for ready and, once
asserted, stays asserted with stable fields until the transfer. Ready may
depend on valid and on the fields, except on the request channel, whose ready
is a register output that depends on no input of the same cycle. A message
with data is two consecutive beats (beat 0, then beat 1, ``last`` on beat 1)
unless stated otherwise. Valid stays high from beat 0 until beat 1 has been
transferred. Its header fields are repeated unchanged on both beats. A message
without data is one beat with ``last`` high.

.. list-table:: Request channel, core to L2
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``core_req_valid``, ``core_req_ready``
     - 1, 1
     - handshake
   * - ``core_req_opcode``
     - 4
     - request opcode (table below)
   * - ``core_req_addr``
     - 48
     - byte address; bits [5:0] are ignored by line requests
   * - ``core_req_amo_op``
     - 4
     - atomic operation
   * - ``core_req_amo_size``
     - 1
     - atomic operand size, 0 for 32 bits and 1 for 64 bits
   * - ``core_req_two_beats``
     - 1
     - WriteUncached only: 1 for two beats, 0 for one beat at beat ``addr[5]``
   * - ``core_req_data``
     - 256
     - write, eviction or operand data
   * - ``core_req_mask``
     - 32
     - byte mask of WriteUncached (bit i enables byte i of the beat)
   * - ``core_req_poison``
     - 1
     - the beat is poisoned
   * - ``core_req_last``
     - 1
     - last beat of the message

.. list-table:: Snoop channel, L2 to core
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``core_snp_valid``, ``core_snp_ready``
     - 1, 1
     - handshake
   * - ``core_snp_opcode``
     - 1
     - 0 SnoopInvalidate, 1 SnoopDowngrade
   * - ``core_snp_line``
     - 42
     - line address (address bits [47:6])

.. list-table:: Snoop response channel, core to L2
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``core_srsp_valid``, ``core_srsp_ready``
     - 1, 1
     - handshake
   * - ``core_srsp_line``
     - 42
     - line address of the snoop answered
   * - ``core_srsp_state``
     - 1
     - state the L1 keeps, 0 for I and 1 for S
   * - ``core_srsp_has_data``
     - 1
     - the response carries two beats of dirty data
   * - ``core_srsp_data``
     - 256
     - dirty data
   * - ``core_srsp_poison``
     - 1
     - the beat is poisoned
   * - ``core_srsp_last``
     - 1
     - last beat

.. list-table:: Grant channel, L2 to core
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``core_gnt_valid``, ``core_gnt_ready``
     - 1, 1
     - handshake
   * - ``core_gnt_line``
     - 42
     - line address of the request granted
   * - ``core_gnt_opcode``
     - 4
     - opcode of the request granted
   * - ``core_gnt_state``
     - 2
     - state granted, 0 I, 1 S, 2 E
   * - ``core_gnt_has_data``
     - 1
     - the grant carries two data beats
   * - ``core_gnt_error``
     - 1
     - the request was not performed (Atomic without the ALU)
   * - ``core_gnt_data``
     - 256
     - line data
   * - ``core_gnt_poison``
     - 1
     - the beat is poisoned
   * - ``core_gnt_last``
     - 1
     - last beat

.. list-table:: Grant acknowledge channel, core to L2
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``core_ack_valid``, ``core_ack_ready``
     - 1, 1
     - handshake
   * - ``core_ack_line``
     - 42
     - line address of the grant acknowledged

Beat 0 of a line holds bytes 0 to 31 and beat 1 bytes 32 to 63. Byte ``i`` of
a beat is ``data[8*i+7:8*i]``, little-endian.

Memory masters (one per bank, ``b`` = 0 to 3)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank drives one AXI4 master with 256-bit data, 48-bit addresses and
5-bit IDs. Every access is one 64-byte line as a two-beat INCR burst
(``len`` 1, ``size`` 5). Signals are the AXI4 signals of the same names with
the prefix ``m_axi_``: ``awid``, ``awaddr``, ``awlen``, ``awsize``,
``awburst``, ``awcache``, ``awprot``, ``awvalid``, ``awready``, ``wdata``,
``wstrb``, ``wlast``, ``wuser``, ``wvalid``, ``wready``, ``bid``, ``bresp``,
``bvalid``, ``bready``, ``arid``, ``araddr``, ``arlen``, ``arsize``,
``arburst``, ``arcache``, ``arprot``, ``arvalid``, ``arready``, ``rid``,
``rdata``, ``rresp``, ``rlast``, ``ruser``, ``rvalid``, ``rready``.
``wuser`` and ``ruser`` are one bit each and mark a poisoned beat. ``wstrb`` is
always all ones. ``awcache`` and ``arcache`` are 4'b0011, ``awprot`` and
``arprot`` 3'b000.

A bank has at most 32 reads and 16 writes outstanding. Reads may use any ID
from 0 to 31, and no two outstanding reads share an ID. Writes use IDs 0 to
15. The bank never has two writes of one line outstanding, and never reads a
line from memory while a write of that line is outstanding. ``rready`` is
high from the end of the bank's initialization walk until the next reset. The
memory may return reads of different IDs in any order.

A read ID is used again only after the miss that used it has retired. The
miss retires at most 34 cycles after the cycle in which the last R beat of its
read is taken. The beat reaches the miss entries in the next cycle. Of the
cycles between then and the retirement, at most 26 run from the cycle in
which the completion write queue accepts the miss's completion to the cycle in
which that write reaches the array, and at most 6 are counted cycles of the
miss's own work (Retirement bound in the microarchitecture document). The
following waits come on top:

- the beat waits in the fill store for a fill buffer credit or for the fill
  output;
- the grant waits for a credit of the requester's grant buffers, for the data
  array or for the dataless grant lane;
- the completion waits for space in the completion write queue;
- another miss is served first by the completion, credit take, array read,
  dataless grant, release or retirement arbiter, each of which passes a
  waiting miss at most 32 times;
- the fill stage takes the single grant credit of the cycle for another miss,
  which it does in at most four cycles in a row;
- a miss of a WriteUncached or Atomic (an I/O line write included) waits,
  once its line is in the array, until its request is looked up again and
  performed, within the bound below.

Such an entry reaches, within the bound above, the point at which it would
retire, and is held there for its request's replay. The read ID reuse figure
above does not include that wait. At T0 the replay is chosen ahead of every
other request and replay of the bank, except the replays of older requests
that wait in the same way. A cycle is counted when the bank's lookup
pipeline can take a lookup, does not give it to a flush, scrub or
maintenance lookup that has waited, and no snoop whose targets include the
requester waits for grants in flight to any of its targets. The replay is
chosen within 36 counted cycles from the cycle after the entry reached its
hold. One counted cycle is added for every lookup of an older such replay
that is repeated after a tag or state error in that time, and for every
older such replay that finds its line gone and starts over. The replay is
performed three cycles after it is chosen, unless it is itself repeated after
a tag or state error. A repeated replay is chosen again as above, except that
after an uncorrectable tag or state word in its set it may first wait for the
maintenance operation in progress or for a freed writeback entry. The entry
then retires, waiting only for the retirement arbiter (above). Flush, scrub
and maintenance lookups that have waited take the pipeline in at most every
other cycle, and a snoop waits for grants only until the L1s take them.

I/O port
~~~~~~~~

An AXI4 slave with 256-bit data, 48-bit addresses and 4-bit IDs, with the
prefix ``s_axi_``: ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``,
``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``, ``arid``, ``araddr``,
``arlen``, ``arsize``, ``arburst``, ``arvalid``, ``arready``, ``rid``,
``rdata``, ``rresp``, ``rlast``, ``rvalid``, ``rready``. Lock, cache, protection, QoS and
region signals are not present, and every access is treated as a normal,
coherent, non-exclusive access. With ``IOP_EN`` = 0 every transaction is
completed with DECERR and read data zero.

INCR, WRAP and FIXED bursts of 1 to 256 beats are accepted, with any size up
to 32 bytes, unaligned start addresses and any ``wstrb``. A burst is split into
line requests, one per 64-byte line it touches, in burst order. A WRAP burst
that leaves its first line and wraps back into it sends a second request to
that line for its last beats. One that stays inside one line sends one request.
A read request
is a non-allocating read (as ReadUncached from source 8). A write request
carries the bytes the burst writes in that line (as WriteUncached from source
8). Strobes outside the byte lanes of a transfer are ignored, and where
beats of one burst write the same byte (as in a FIXED burst) the later beat
wins. A run of beats in one line whose strobes are all low sends no request.
A write request invalidates every L1 copy when it writes the whole line and
otherwise merges its bytes into the current owner's data. A read beat
returns the addressed bytes in the lanes of the transfer and zero in the other
lanes. It is OKAY, or SLVERR when the line beat it returns is poisoned or its
line request was granted with ``error`` set. A write response is sent
only when every line request of the burst has been granted, so the write is
visible to every core, and is OKAY. A burst that sends no line request is
answered once all its beats have been taken.

An INCR burst that crosses a 4 KiB boundary, a WRAP burst whose length is not
2, 4, 8 or 16 or whose address is not aligned to its size, a burst with a
size above 32 bytes and a burst of the reserved type 3 are illegal. They have no effect: a read returns its
beats with SLVERR and data zero, and a write takes all its beats and returns
SLVERR.

Responses to transactions with the same ID return in the order in which the
addresses were accepted, across reads and writes separately as AXI requires.
Transactions with different IDs complete in any order. A write's data may be
presented before its address, but ``wready`` stays low until the address of
that burst has been accepted, so a master must not wait for ``wready`` before
sending ``awvalid``. Read data of different transactions is never interleaved.

.. list-table:: I/O port capacity
   :header-rows: 1

   * - item
     - limit
   * - read transactions open (each from its AR handshake to the handshake
       of its last R beat)
     - 8, over all IDs and for any one ID
   * - write transactions open (each from its AW handshake to the handshake
       of its B)
     - 8, over all IDs and for any one ID
   * - read line requests in flight
     - 16, bounded by the reorder storage of 16 lines
   * - write line requests in flight
     - 16
   * - line requests waiting in one bank's input queue
     - 4, the request credits of source 8
   * - requests to one line in flight
     - 1. A later request to the line waits until the first one is granted.

After initialization, ``arready`` and ``awready`` are low exactly while eight
transactions of their kind are open. A transaction stops counting in the cycle
after the handshake of its last R beat or of its B. A read starts on R once the
line beat holding its first transfer is in the port and every earlier read of
the same ID has been returned, so a read can be returned ahead of an older read
of another ID whose data is not yet in. Once started, a read returns all its
beats before any other read, waiting for the data of its later lines where
needed. When the next read's data is in and R is not stalled, its first beat
follows the last beat of the read before it in the next cycle, also when both
reads have the same ID. A B response is sent once the burst's line requests
have been granted and every earlier write of the same ID has been answered, so
a write can be answered ahead of an older write of another ID.

APB port
~~~~~~~~

An APB4 slave with 32-bit data and a 4 KiB address space: ``apb_psel``,
``apb_penable``, ``apb_pwrite``, ``apb_paddr`` (12 bits), ``apb_pwdata``,
``apb_pstrb``, ``apb_pprot``, ``apb_prdata``, ``apb_pready``, ``apb_pslverr``.

Core protocol
-------------

Request opcodes
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - code
     - name
     - beats
     - use
   * - 0
     - ReadShared
     - 1
     - read miss in the L1, wants S or E
   * - 1
     - ReadUnique
     - 1
     - write miss in the L1, wants E with data
   * - 2
     - Upgrade
     - 1
     - write to a line held in S, wants E
   * - 3
     - EvictClean
     - 1
     - the L1 drops a clean line held in S or E
   * - 4
     - EvictDirty
     - 2
     - the L1 drops a line held in M, with its data
   * - 5
     - ReadUncached
     - 1
     - read of a line the L1 does not hold, without allocation in the L1
   * - 6
     - WriteUncached
     - 1 or 2
     - byte-masked write of a line the L1 does not hold
   * - 7
     - Atomic
     - 1
     - atomic operation on a line the L1 does not hold, operand in beat ``addr[5]``

.. list-table:: Atomic operations (``core_req_amo_op``)
   :header-rows: 1

   * - code
     - operation
   * - 0
     - swap
   * - 1
     - add
   * - 2
     - and
   * - 3
     - or
   * - 4
     - xor
   * - 5
     - signed min
   * - 6
     - signed max
   * - 7
     - unsigned min
   * - 8
     - unsigned max

An Atomic's address is aligned to its size. The operand is placed in the beat
at the byte lanes of the address, as in memory. The operation is performed on
the word at the address and its old value is returned.

Rules that bind an L1
~~~~~~~~~~~~~~~~~~~~~

1. A core has at most one outstanding request per line. An eviction counts as
   a request, and the line is not requested again until the eviction has been
   granted.
2. Every request is answered by exactly one grant.
3. The core accepts snoops and grants and sends grant acknowledgements without
   waiting for any of its own requests.
4. A snoop to a line whose eviction has been sent but not yet granted is
   answered from the eviction buffer: a dirty line returns its data with state
   I, a clean one returns state I without data. The eviction is granted later
   as usual.
5. A snoop to a line the core does not hold is answered with state I and no
   data.
6. ReadUncached, WriteUncached and Atomic are sent only for lines the core
   does not hold.
7. A poisoned beat stays poisoned in the L1 until every byte of it has been
   written by the core, and is returned poisoned by an eviction or a snoop
   response.
8. A line held in E becomes M on a store without a message. An L1 sends a
   grant acknowledgement for every grant of S or E, after it has installed the
   line, and for no other grant.

The L2 keeps requests and evictions apart from the moment it accepts them. An
eviction accepted on the request channel is never held behind an earlier
request of the same core, even one that waits for a full bank, so it always
reaches its bank and is granted. ``core_req_ready`` is low while the core's
request buffer or its eviction buffer (two beats each) is full, whatever the
message on the channel.

Snoop responses
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - L1 state
     - SnoopInvalidate
     - SnoopDowngrade
   * - M
     - I with data
     - S with data
   * - E
     - I
     - S
   * - S
     - I
     - S
   * - I
     - I
     - I
   * - dirty in the eviction buffer
     - I with data
     - I with data
   * - clean in the eviction buffer
     - I
     - I

A response with data makes the line dirty in the L2. An L1 may answer snoops
of different lines in any order.

Directory
~~~~~~~~~

Every line present in the L2 has a sharer vector of eight bits, an owner
(valid bit and core number) and a dirty bit. A sharer bit is set for every
core that may hold the line in S, E or M. The owner is valid when exactly one
core may hold the line in E or M, and then the sharer vector has that core's
bit alone. A sharer bit may be set for a core that no longer holds the line
(it lost the copy to a snoop it answered from the eviction buffer, or its
eviction is in flight), but it is never clear for a core that holds the line.

Grants
~~~~~~

"Others" below are the sharers other than the requester. Transactions that
need snoops complete before the grant is sent.

.. list-table::
   :header-rows: 1

   * - request
     - directory state
     - snoops
     - grant
     - directory afterwards
   * - ReadShared
     - miss, or no others
     - none
     - E with data
     - owner = requester
   * - ReadShared
     - others, no owner
     - none
     - S with data
     - requester added to the sharers
   * - ReadShared
     - owner is another core
     - SnoopDowngrade to the owner
     - S with data
     - sharers = requester and the owner if it answered S, no owner
   * - ReadUnique
     - miss, or no others
     - none
     - E with data
     - owner = requester
   * - ReadUnique
     - others
     - SnoopInvalidate to the others
     - E with data
     - owner = requester
   * - Upgrade
     - requester is a sharer, no others
     - none
     - E without data
     - owner = requester
   * - Upgrade
     - requester is a sharer, others
     - SnoopInvalidate to the others
     - E without data
     - owner = requester
   * - Upgrade
     - requester is not a sharer, or miss
     - as ReadUnique
     - E with data
     - owner = requester
   * - EvictClean, EvictDirty
     - requester is a sharer or the owner
     - none
     - I without data
     - requester removed; EvictDirty from the owner writes its data and sets dirty
   * - EvictClean, EvictDirty
     - requester holds nothing, or miss
     - none
     - I without data
     - unchanged, data discarded
   * - ReadUncached
     - miss
     - none
     - I with data from memory
     - not allocated
   * - ReadUncached
     - hit, no owner
     - none
     - I with data
     - unchanged
   * - ReadUncached
     - owner
     - SnoopDowngrade to the owner
     - I with data
     - owner becomes a sharer if it answered S
   * - WriteUncached
     - any
     - SnoopInvalidate to every sharer
     - I without data
     - allocated on a miss, no sharers, dirty
   * - Atomic
     - any
     - SnoopInvalidate to every sharer
     - I with the two beats of the line before the operation
     - allocated on a miss, no sharers, dirty

Data returned by a grant is always the latest value of the line. A
WriteUncached or Atomic on a line owned by an L1 is applied to the owner's
data, which the snoop brings back. An Atomic on a poisoned beat writes nothing
and returns the line with that beat poisoned. With the atomic ALU left out, an
Atomic is granted I without data and with ``core_gnt_error`` set, and has no
effect. It does not wait for other requests of its line.

After a grant of S or E the L1 sends an acknowledgement. Until the
acknowledgement arrives, a snoop to that line is held in the L2 and is not
sent to that core.

Data at the memory ports
~~~~~~~~~~~~~~~~~~~~~~~~

A line is read from memory when a request misses. A dirty line is written to
memory when it is chosen as a victim, and a clean line is dropped. Reads and
writes of one line at a memory port never overtake each other: a read of a line
whose write is outstanding is served from the writeback buffer.

A writeback answered with SLVERR or DECERR is logged (Error log) and is not
repeated. The memory value of that line is undefined from then on. A later
read of the line, from the writeback buffer before the B or from memory after
it, returns whatever data it finds, with an error only when the memory reports
one.

Where requests meet
-------------------

Every bank serializes the requests to each of its lines in the order in which
it looks them up. The outcome rules below follow from that order and from the
grant table.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two cores request one line
     - order free. Except for an Atomic without the ALU, the request looked up
       second waits for the first one's snoops and grant and is then served
       from the state it left.
   * - request against another core's eviction of the line
     - order free. If the request is first, the evicting core is snooped and
       answers from its eviction buffer, and its eviction is then granted and
       its data discarded.
   * - snoop against a grant to the same core and line
     - the snoop is delivered after the grant and after its acknowledgement,
       so the L1 answers from the granted state.
   * - snoop against the core's own eviction
     - the snoop is answered from the eviction buffer (rule 4). The eviction is
       granted afterwards and changes nothing.
   * - I/O or uncached read against an L1 owner
     - the owner is downgraded to S (or answers I from its eviction buffer), and
       the read returns the owner's data. The line is not allocated by a read
       miss.
   * - I/O or uncached write against an L1 owner
     - the owner is invalidated and its data is merged under the write's byte
       mask. A full-line write still invalidates every copy.
   * - back-invalidation of a victim against an Upgrade from a sharer
     - the sharer is invalidated. Its Upgrade is then served as a ReadUnique
       and is granted E with data.
   * - misses to one line
     - the line's miss entry takes up to four waiting requests. Once the line
       is filled they are served one at a time in any order, each from the
       state that the one before left. A ReadUncached miss takes none: later
       requests of its line look it up again after its grant and read it from
       memory again.
   * - snoop against a grant of another line to the same core
     - order free. A grant whose request is looked up in the first cycle in
       which the snoop waits for earlier grants can reach the core before or
       after the snoop.
   * - requests of one source to different lines
     - order free. A later request may be granted first.
   * - a request and a later eviction of one core
     - order free. The eviction may be looked up first. Rule 1 keeps both to
       different lines. Requests of one core keep their order up to the bank,
       and so do its evictions.
   * - maintenance and scrub against traffic
     - a maintenance operation is ordered with the requests of its line as
       described under Maintenance.
   * - flush-all under traffic
     - every line present when the flush starts is written back if dirty and
       invalidated. Lines allocated by requests after the flush has passed
       their set may stay valid.
   * - I/O transactions with the same ID
     - responses return in the order of the requests.
   * - I/O transactions with different IDs
     - order free.

Response time
-------------

The time from the acceptance of a request to its grant depends on the traffic
and on the environment. For a request that finds the block idle, the time from
the handshake of its first beat to the first cycle in which ``core_gnt_valid``
is high with the first beat of its grant is at most the figure below. Cycles
in which the L1 holds ``core_gnt_ready`` low after that are not counted. The
figure holds when all of the following are true:

- every bank has finished its initialization, ``SCRUB_CTRL`` is 0, and no
  maintenance operation or flush-all is running;
- when the request is accepted, no request, eviction, snoop, snoop response,
  grant or I/O transaction is in flight at any port, no miss entry is in use
  and no AXI read or write is outstanding on any memory master;
- no other request and no I/O transaction is accepted until the grant is
  offered;
- a miss finds an invalid way, or a victim that is clean and held by no L1;
- no lookup of the request meets a tag or state error, since a correctable
  error repeats the lookup and an uncorrectable one takes a way out of use.

The environment's part is given per request by these times:

.. list-table::
   :header-rows: 1

   * - term
     - cycles
   * - A
     - from ``m_axi_arvalid`` of the miss's read to its handshake
   * - R
     - from that handshake to the handshake of the read's last R beat
   * - S
     - from the first cycle in which ``core_snp_valid`` offers the snoop to a
       target to the handshake of the last beat of that target's response,
       the largest over the targets

.. list-table::
   :header-rows: 1

   * - request and outcome
     - cycles at most
   * - ReadShared, ReadUnique, ReadUncached or Atomic hit without snoops
     - 13
   * - EvictClean, Upgrade or one-beat WriteUncached hit without snoops
     - 11
   * - EvictDirty or two-beat WriteUncached hit without snoops
     - 12
   * - ReadShared, ReadUnique, ReadUncached or Upgrade hit with snoops
     - 21 + S
   * - WriteUncached hit with snoops
     - 28 + S
   * - Atomic hit with snoops
     - 30 + S
   * - ReadShared, ReadUnique, ReadUncached or Upgrade miss
     - 15 + A + R
   * - WriteUncached miss
     - 23 + A + R
   * - Atomic miss
     - 25 + A + R

No figure is stated for a miss whose victim needs a back-invalidation or a
writeback, or for I/O transactions.

Under general traffic no upper bound is stated for any request, because these
waits have no limit:

- a request parked on any miss entry, on its set or on a writeback entry can
  find the freed resource taken by a lookup that was already in the pipeline
  when the resource was freed, as often as that happens;
- a read of the data array waits behind the fill and snoop data writes of its
  sub-bank and, for a grant, behind forwarded lines on the bank's grant lane,
  so a stream of forwarded fills can hold a hit's grant;
- a request waits for earlier requests of its core at the core port, for its
  bank's request slots, which parked requests hold, and for the grants of its
  core that are in flight when a snoop to that core waits.

The waits that are bounded under any traffic are stated with the units that
bound them (Response time in the microarchitecture document).

Reset and initialization
------------------------

The block has one clock and one reset domain. Asserting ``rst_n`` clears every
control register, queue, credit and miss entry at once. Array contents are not
cleared, so dirty data held in the L2 at reset is lost. After the release
(synchronized by two flops inside the block) every bank writes every tag and
state row as invalid, one set per cycle, so the walk takes ``SETS`` cycles.

While ``rst_n`` is low and until the walk has ended, no port accepts a
transfer: every ready output is low, every valid output is low, ``irq`` is
low, and the AXI slave and the APB port do not respond. The core and I/O ports
are first ready in the cycle after the (``SETS`` + 3)th rising edge of ``clk``
at which ``rst_n`` is high. The first request
accepted after the walk is served normally. Requests presented during the walk
wait and are accepted when it ends. Outstanding transactions in the L1s or
at the memory ports at the time of reset are abandoned: the testbench must
reset its models with the block.

Errors
------

Tags, valid bits and directory state are protected per way by SECDED codes,
and data by one code per 32-bit word.

* A correctable tag or state error in a looked-up set cancels the lookup's
  action, writes the corrected row, is counted, and the request is looked up
  again once. A second correctable error in the same place is corrected again
  and the line is kept. An uncorrectable tag error takes the way out of use
  until reset, and is logged as fatal. An uncorrectable state error with an
  intact tag invalidates the line in every L1, writes it back poisoned and
  takes the way out of use. The last in-service way of a set is never taken out
  of use.
* A correctable data error is corrected in the data returned, written back to
  the array and counted.
* An uncorrectable data word is returned with its beat's poison bit set and is
  logged with its address and syndrome. It is stored with a reserved check
  pattern, so it stays poisoned in the L2 and is written to memory with
  ``wuser`` set. A beat stored poisoned is returned poisoned on every read and
  is neither counted nor logged again.
* A read response from memory with ``rresp`` SLVERR or DECERR, or with
  ``ruser`` set, poisons each beat of the fill that carries the error. A beat
  with ``ruser`` set and an OKAY response is poisoned and not logged. A write
  response with an error is logged. Neither hangs the bank.
* The I/O port returns SLVERR for a read that returns a poisoned beat.

Test back door
--------------

Testbenches may read the directory without disturbing it. Relative to the
``yl2_top`` instance, the tag array of bank ``b`` is
``gen_bank[b].u_bank.u_dir.u_tag_ram.mem`` and the state
array ``...u_dir.u_state_ram.mem``, one row per set. Way ``w`` occupies code
word ``w`` of the row, with the data bits in the low part of each code word.
The tag code word holds {valid, tag}, the tag in the low bits. The state code
word holds the fields below. The data array of sub-bank ``k`` is
``...u_bank.u_data.gen_sub[k].u_ram.mem``. A read through the back door is
only meaningful when the bank has been idle for 16 cycles.

.. list-table:: State code word fields
   :header-rows: 1

   * - bits
     - field
   * - [1:0]
     - RRPV
   * - [2]
     - dirty
   * - [10:3]
     - sharer vector
   * - [13:11]
     - owner
   * - [14]
     - owner valid

Registers
---------

Software reaches the registers through the APB port. Every register is 32
bits wide at a word-aligned offset. An access completes in the cycle after its
setup phase (``apb_pready`` high in the first access cycle). Bytes whose
``apb_pstrb`` bit is low are not written. ``apb_pprot`` is ignored. An access
to an offset not listed below, and a write to a read-only register, completes
with ``apb_pslverr`` set, writes nothing and reads zero. A read of a write-only
register returns zero without an error. While ``rst_n`` is low
and until every bank has ended its initialization walk, ``apb_pready`` stays
low. Fields not listed read zero and ignore writes. The C header
``sw/yl2_regs.h`` gives every offset and field.

.. list-table:: Register map
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``IDENT``
     - RO
     - 0x594C3201
     - block identifier and version
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [4:0] log2(``SETS``), [8] ``PREF_EN``, [9] ``PART_EN``, [10] ``AMO_EN``, [11] ``IOP_EN``
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [0] initialization walk ended in every bank, [1] maintenance busy, [2] flush-all busy
   * - 0x010
     - ``CLASS_MAP``
     - RW
     - 0
     - [2s+1:2s] class of source ``s`` (0 to 8)
   * - 0x014 + 4k
     - ``WAY_MASK0`` to ``WAY_MASK3``
     - RW
     - 0
     - [15:0] ways in which class ``k`` may allocate, zero allows every way
   * - 0x030
     - ``PREF_CTRL``
     - RW
     - 0x1821
     - [0] enable, [7:4] degree (0 to 8, larger values act as 8), [13:8] occupancy threshold
   * - 0x040
     - ``SCRUB_CTRL``
     - RW
     - 0
     - [0] enable
   * - 0x044
     - ``SCRUB_INTERVAL``
     - RW
     - 0x10000
     - [23:0] cycles between two set scrubs in each bank, values below 64 act as 64
   * - 0x050
     - ``MNT_ADDR_LO``
     - RW
     - 0
     - [31:6] address bits [31:6]
   * - 0x054
     - ``MNT_ADDR_HI``
     - RW
     - 0
     - [15:0] address bits [47:32]
   * - 0x058
     - ``MNT_SETWAY``
     - RW
     - 0
     - [1:0] bank, [12:4] set, [19:16] way. The set field keeps nine bits in
       every build, and an operation uses its low log2(``SETS``) bits.
   * - 0x05C
     - ``MNT_CMD``
     - WO
     - 
     - [1:0] operation (1 clean, 2 invalidate, 3 clean and invalidate), [4] by
       set and way (else by address). A write with a nonzero operation starts
       it. A write while maintenance or flush-all is busy completes with
       ``apb_pslverr`` and starts nothing.
   * - 0x070
     - ``FLUSH_CMD``
     - WO
     - 
     - [0] writing one starts flush-all. A write while maintenance or flush-all
       is busy completes with ``apb_pslverr`` and starts nothing.
   * - 0x080
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] uncorrectable data error, [1] fatal tag or state error, [2] memory
       read response error, [3] memory write response error, [4] error log
       overflow, [5] maintenance done, [6] flush-all done
   * - 0x084
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x090
     - ``COUNTER_CLEAR``
     - WO
     - 
     - [0] writing one clears every event counter
   * - 0x100
     - ``ERR_LOG``
     - RO, W1C
     - 0
     - [0] valid (writing one clears the log and the overflow bit), [1]
       overflow, [7:4] kind, [9:8] bank, [13:10] way, [14] beat, [31:16] syndrome
   * - 0x104
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - [31:0] address bits [31:0] of the logged error
   * - 0x108
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - [15:0] address bits [47:32]
   * - 0x10C
     - ``ERR_SET``
     - RO
     - 0
     - [8:0] set of the logged error
   * - 0x110
     - ``ERR_LOST_LO``
     - RO
     - 0
     - [31:0] address bits [31:0] of the first lost error
   * - 0x114
     - ``ERR_LOST_HI``
     - RO
     - 0
     - [15:0] address bits [47:32] of the first lost error, [31] an address is held
   * - 0x200 + 0x80b + 8e
     - ``CNT_LO``
     - RO
     - 0
     - bits [31:0] of event counter ``e`` (0 to 14) of bank ``b`` (0 to 3)
   * - 0x204 + 0x80b + 8e
     - ``CNT_HI``
     - RO
     - 0
     - bits [47:32] of the same counter, as sampled by the last read of its ``CNT_LO``

``IRQ_STATUS`` bits are set by their events whatever ``IRQ_ENABLE`` holds, and
``irq`` is high while any enabled status bit is set. Counters are 48 bits wide
and wrap. Software reads a counter consistently by reading ``CNT_LO`` first
and then ``CNT_HI``, which returns the upper bits captured by that read. With
``PART_EN`` = 0 the class map and the way masks read zero and ignore writes,
and every class allocates in every way. With ``PREF_EN`` = 0 ``PREF_CTRL``
reads zero and ignores writes.

Error log
~~~~~~~~~

The log holds the first uncorrectable data error, fatal tag or state error or
memory response error after it was last cleared. Later ones set the overflow
bit and ``IRQ_STATUS`` bit 4, and are still counted. The kind field uses the
codes 1 (uncorrectable data), 3 (fatal tag or state), 4 (write response) and 5
(read response). A data error logs the full line address, the way, the beat
and the syndrome of the first failing word. A fatal error logs the address of
the line (its tag as read, where the tag is intact) and the way. A response
error logs the line address of the transfer, and its way and beat fields are
zero. Every R beat and every B response with SLVERR or DECERR is one error, so
a line read whose two beats both return an error logs the first beat and sets
the overflow bit with the second. Corrected errors are counted, not logged.

Each bank passes at most one error a cycle to the log, and keeps one data
error and one memory response error waiting while it sends another. A waiting
error reaches the log some cycles after it occurred, so one that occurred
shortly before a clear can be logged after the clear. An error that finds no
place to wait is not logged. It sets the overflow bit and ``IRQ_STATUS`` bit 4
in the cycle in which the error its bank is sending at that time reaches the
log, which is no later than it would have been logged itself. A lost error
therefore sets the overflow bit after a clear only together with an older error
of its bank that is logged or overflows in the same cycle.

The address of the first lost error after the log was last cleared is kept in
``ERR_LOST_LO`` and ``ERR_LOST_HI``, in the same form as ``ERR_ADDR_LO`` and
``ERR_ADDR_HI``, and ``ERR_LOST_HI`` bit 31 is set. It is taken in the cycle in
which the loss sets the overflow bit and is held until the next clear, which
empties both registers. A loss in the cycle of a clear is kept. When losses
reach the log in one cycle, the lowest bank's is kept, and a bank that loses a
data error and a memory response error in one cycle reports the data error.
No address is kept for an error that finds the log full or for a lost error
after the first.

Event counters
~~~~~~~~~~~~~~

Each bank counts the events below. A request is counted at the lookup that
serves it, so a request that parks and is replayed counts once as a hit or a
miss. A clear (``COUNTER_CLEAR``) removes the events before the access cycle of
its write, and an event at the ports within one cycle of that access cycle may
be counted or not.

.. list-table::
   :header-rows: 1

   * - e
     - event
   * - 0
     - read hit: a ReadShared, ReadUnique or ReadUncached served without a memory read
   * - 1
     - miss: a request or prefetch that starts a memory read (a merged request does not count)
   * - 2
     - L1 eviction: an EvictClean or EvictDirty granted
   * - 3
     - writeback: a line written to memory (an AW handshake)
   * - 4
     - snoop: one per target core of every snoop message
   * - 5
     - back-invalidation: a victim line held by L1s and invalidated in them
   * - 6
     - park: a lookup that parks its request
   * - 7
     - prefetch issued: a prefetch lookup that starts a memory read
   * - 8
     - prefetch dropped: a prefetch whose line is present or held by a miss
       entry, or dropped by the occupancy throttle
   * - 9, 10
     - tag row read with a corrected error, with an uncorrectable error (one per lookup)
   * - 11, 12
     - state row read with a corrected error, with an uncorrectable error (one per lookup)
   * - 13, 14
     - data beat read with a corrected word, with an uncorrectable word (one per beat)

Maintenance
~~~~~~~~~~~

A maintenance operation names a line by address, or a way by bank, set and
way. It is looked up in the owning bank like a request, so it waits for the
requests already acting on its line and later requests wait for it. They wait
for its lookups and snoops, not for the writes to memory that it caused, which
``IRQ_STATUS`` bit 5 waits for. Under
full traffic a bank gives a maintenance operation a lookup at least once in
every 16 cycles in which its lookup pipeline can take one.

An operation that writes a line to memory needs a free writeback entry of the
bank. While it waits for one, every request and flush walk lookup of the bank
that needs a writeback entry waits as well, so the next entry freed goes to
the operation, unless the action on an uncorrectable state word takes it.

.. list-table::
   :header-rows: 1

   * - operation
     - outcome
   * - clean
     - an L1 owner is sent SnoopDowngrade and keeps the line in S. If the line
       is then dirty, it is written to memory and stays present and clean.
   * - invalidate
     - every L1 copy is sent SnoopInvalidate and the line is dropped. Dirty
       data, in the L2 or returned by an L1, is discarded, so memory keeps the
       value it held.
   * - clean and invalidate
     - every L1 copy is sent SnoopInvalidate, the line is written to memory if
       it was dirty in the L2 or in an L1, and the line is dropped.

An operation on an absent line or an invalid way finishes without effect.
``IRQ_STATUS`` bit 5 is set when the operation has finished and every write to
memory it caused has been answered.

Flush-all cleans and invalidates every line of all four banks. The banks walk
their sets in order, all at once, while traffic continues. Every line that
was dirty in the L2 or in an L1 when the flush started reaches memory with
that value or a newer one. A line allocated by a request after the walk has
passed its set may stay valid. Lines that no L1 holds are written back
without snoops, one way per lookup. ``IRQ_STATUS`` bit 6 is set when every
bank has finished its walk and every write it caused has been answered.

The walk's progress does not depend on the traffic, because of three rules:

* While the walk is on a set, a request that would take a miss entry for a
  line of that set (an allocating or non-allocating miss, a hit that needs
  snoops, or a prefetch) waits, and it is looked up again when the walk
  leaves the set. Hits that need no snoops, evictions and merges into an
  existing entry go ahead.
* While the walk waits for a free writeback entry, a request that needs one
  waits as well, so the next entry freed goes to the walk. A maintenance
  operation that waits for one at the same time takes it first, and the walk
  takes the entry freed after that.
* The walk gets a lookup in at least one of every two cycles in which the
  bank's lookup pipeline can take a lookup, or one of every four while a
  patrol scrub is also due.

The walk handles one way per lookup, and the lookup that handles the last
way of a set also ends it, so a set needs at most 16 lookups (one when it
is empty). The walk waits only for a miss entry that held a way of the set
when the walk reached it, for the maintenance entry (one line held by L1s
at a time) and for a free writeback entry. Each wait ends at the next
retirement of such an entry or at the next freed writeback entry that no
maintenance operation waits for.

Under any traffic a bank's walk leaves each set within 68 cycles in which
its lookup pipeline can take a lookup, counted from the cycle in which the
walk reached the set, plus 8 such cycles for every walk lookup that neither
handles a way nor ends the set (a lookup that waits, or one repeated after a
corrected tag or state error). Cycles in which the walk waits are not
counted.

Patrol scrub
~~~~~~~~~~~~

While ``SCRUB_CTRL`` is enabled, every bank scrubs one set per
``SCRUB_INTERVAL`` cycles, in increasing set order and wrapping. A scrub reads
the set's tag and state row and both beats of every valid way that no miss
entry holds. Correctable errors are written back and counted. An
uncorrectable tag or state error follows the fatal rule above. An
uncorrectable data word is stored poisoned, counted and logged. A scrub never
changes a line's coherence state.

Every ``SCRUB_INTERVAL`` cycles the bank's count of sets due is increased by
one. A set that falls due while another set is being scrubbed is carried,
up to 15 sets, and a tick that finds 15 sets carried is lost. The count
excludes the set being scrubbed, and a tick in a cycle in which a set starts
is taken by that set and is never lost. The bank
scrubs due sets back to back. It needs one lookup per valid way of the set,
at least one, and the lookup that reads the last way also ends the set. The
scrub gets a lookup in at least one of every two cycles in which the bank's
lookup pipeline can take a lookup, or one of every four while a flush-all
walk is running.

A due set is therefore scrubbed within 36 cycles in which the lookup pipeline
can take a lookup (68 during a flush-all), counted from the cycle in which its
scrub starts, plus 8 such cycles for every lookup that waits or is repeated
after a corrected tag or state error. Cycles in which a scrub lookup waits for the maintenance
entry after an uncorrectable state error are not counted. The programmed rate
is kept, with at most 15 sets carried, whenever the pipeline can take a lookup
in at least 36 of every ``SCRUB_INTERVAL`` cycles, or 68 during a flush-all.
Sets already due when ``SCRUB_CTRL`` is cleared are still scrubbed.

While a maintenance operation of ``MNT_CMD`` waits for its lookups,
maintenance takes the service lookups first, and the shares and bounds of
the flush walk and the scrub above do not hold. The flush and scrub bounds
count cycles that the ports do not show, so they are asserted inside each
bank by the tag pipeline checker rather than at the ports.

The lookup pipeline of a bank can take a lookup in every cycle except those
in which the data array of the bank holds it because a sub-bank queue is
nearly full, those in which completion writes hold it (a full completion
queue, or a completion write that has waited four cycles), and the cycle
after a miss entry's dataless grant has been held off its lane for two
cycles.

Prefetch
~~~~~~~~

Each core has a prefetcher that trains on the ReadShared and ReadUnique
requests the core sends, in a table of ``YL2_PF_ENTRIES`` (8) entries, one per
4 KiB region. An entry holds the region, the line offset of the last access
(0 to 63), a stride in lines, a confidence count (0 to 3) and the offset of
the last line prefetched. Replacement is least recently used, and both a hit
and an allocation make the entry most recently used. A training access is
handled as follows:

1. A region without an entry allocates one with the access's offset as the
   last access, stride 0, confidence 0 and no line prefetched.
2. Otherwise the delta is the access's offset minus the last access. A delta
   of 0 changes nothing. A delta equal to the stride increments the
   confidence (saturating at 3). Any other delta becomes the stride, the
   confidence returns to 0 and the record of prefetched lines is cleared. The
   access then becomes the last access.
3. When the confidence is 1 or more after the update, the lines at offset plus
   ``k`` times the stride for ``k`` = 1 to the degree are candidates. A
   candidate outside the region, or not beyond the last line prefetched in
   the stride's direction, is skipped. The remaining ones are issued in
   increasing ``k``, and the last of them becomes the last line prefetched.

While ``PREF_CTRL`` disables prefetch, or the degree is 0, the table neither
trains nor issues. A prefetch waits in a queue of four per core and is taken by
the core port at the lowest priority. A prefetch arriving at a full queue is
discarded uncounted. When a prefetch leaves the queue, it is dropped and
counted (event 8 of its bank) if its bank has ``PREF_CTRL`` threshold or more
miss entries in use. In the bank, a prefetch to a line that is present or held
by a miss entry is dropped without a snoop. Otherwise it reads the line from
memory and allocates it with no sharer, in the class of its core. A prefetch
is never granted and changes no L1's state.
