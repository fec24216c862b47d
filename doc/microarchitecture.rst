===============================
Chiclayo-DCC microarchitecture
===============================

All units of an instance run on ``clk_i`` and are reset by ``rst_ni``. The tag pipeline of each
bank is the one place where operations on a line are ordered. Each state change of a line and
each search of the trackers and the ordering table happens in its decide stage (S2), and a
younger operation always sees the result of an older one.

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Unit
     - Module
     - Contents
   * - Cluster port
     - ``chc_port``
     - AXI4 slave, burst split into line operations, owner lookup, dispatch to the banks, read
       return buffer, per-ID response order
   * - Tag pipeline
     - ``chc_bank`` (4)
     - Read and write input queues, arbiter, tag RAM, tree pseudo-LRU, hazard logic, decide
       stage, write park, read park, response queue
   * - Data array
     - ``chc_data_array`` (4)
     - ``Sets`` x 16 lines of 512 bits per bank, read-merge-write datapath
   * - Miss trackers
     - ``chc_mshr``
     - 64 trackers, fill buffer, secondary lists, request issue, fill offers
   * - Ordering table
     - ``chc_wbt``
     - 64 entries with line address, kind and flags, table data RAM, victim registers, eviction
       issue, retirement
   * - Snoop engine
     - ``chc_snoop``
     - Snoop queue, dispatch to the banks, response assembly
   * - Host link
     - ``chc_link``
     - Register stages, credit counters, REQ arbitration, RSP routing
   * - Ownership unit
     - ``chc_own``
     - Owner table, flip sequencer, HBM master, APB registers

The RAM wrapper ``chc_ram_1r1w``, a FIFO, a round-robin arbiter and the assertion macros are
shared primitives. Requesters of the wide arbiters (the per-ID order of R and B, and the request,
HBM and fill picks of the trackers and the table) are split into groups of eight
(``chc_group_arb``). A round-robin among the groups that request picks a group, and a round-robin
of its own inside each group picks the requester. A flat round-robin over 64 requesters would not
close timing at 333 MHz.


Cluster port
============

The port accepts AR and AW at up to one per cycle each and splits each burst into line
operations, one per beat. Write beats carry their data and strobes. A write beat with no strobe
set, a beat of an illegal burst and a beat to a foreign line are completed in the port without a
bank access.

The read beats and the write beats form two streams, and the take stage takes at most one beat
per cycle, alternating between the streams when both can go. A beat is taken only while the port
queue of its kind for its bank has room, counting a beat of the same kind and bank that is still
in the owner lookup stage, and while the queue of local completions has room. After the owner
lookup each beat enters one of eight queues, a read queue and a write queue for each bank. The
issue stage sends at most one operation per cycle to the banks, round-robin over the queues whose
bank input queue of the same kind can take it (``op_rd_ready`` and ``op_wr_ready`` of that bank).
A read therefore never waits behind a write or behind a read of a stalled bank, and a write waits
only behind writes. The W channel is in order, so a write beat that finds the write queue of its
bank full holds the later write beats of every bank.

A read beat takes one of 128 slots of the read return buffer when the line order stage takes it.
That stage keeps, per slot in flops, the beat's line and ID and whether it is the youngest live
beat of that line and ID. A beat whose line and ID match such a beat is held, and the older beat
records it as its successor. When the older beat's data reaches the port, the held beat is
released and goes to the banks ahead of new read beats. A beat without a match goes on in the
cycle after it was taken. Reads of one ID to one line therefore reach the banks one at a time, in
AR order. Their R beats leave in that order anyway, so the later read loses at most the time of
its own bank pass. This includes beats of one narrow or FIXED burst that fall on one line.

A write burst takes one of 128 write-burst entries when its AW is accepted. Responses from the
banks arrive on one response bus at one per cycle and always find their slot or entry, so the bus does not wait on
R or B. R sends the oldest beat of each ID once its data is in, choosing among IDs in round-robin
order. B is sent for the oldest burst of an ID once all its beats have completed.

The choice among IDs is made a cycle ahead. A pick register holds the ID and the slot or burst
entry that R or B sends next, so the take and the read address of the return buffer come from
flops. The ID in the pick register was granted last and has the lowest priority, so while its
head is taken, another ready ID is picked if there is one. Otherwise the successor of the taken
head is picked if its response is in, and one ID can still send a beat every cycle.

While a flip blocks a region, the port holds at its channel any AR or AW whose start address is
in the region and reports drained once the read slots and write bursts that were busy when the
block began have completed. A legal burst stays within one 4 KiB page and therefore within one
region, so the start address decides. The compare takes address bits [47:21] against the
sequencer's register of window base and region, and it lies in the path from the channel's
address to its ready output.


Tag pipeline
============

Each bank accepts one operation per cycle. Operations are cluster reads and writes, fills,
snoops, flush steps, init steps, parked writes and parked reads. A cluster operation enters the
bank's read or write input queue as ``op_i.write`` selects, and each input queue signals its own
ready (``op_rd_ready_o``, ``op_wr_ready_o``), which is high once the init walk has ended and while
that queue is not full.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - Arbitration, tag RAM read address, pseudo-LRU read, response queue place reserved
   * - S1
     - Tag row returns, bypass from the tag write registers, same-set hold, 16-way compare
   * - S2
     - Decide: tracker and table searches, rule tables, victim choice, tag row write, LRU update,
       tracker and table updates, data RAM read address
   * - S3
     - Data row returns, bypass of the rows written by S4 in this and the previous cycle, fill
       buffer read address
   * - S4
     - Merge, data RAM write, fill buffer data, response queue write, victim data, snoop and flush
       results

Arbitration
-----------

S0 takes, in order of priority, a snoop or a fill, the head of the write park, the head of the
read park, a flush or init step, and a new cluster operation from the input queues. When a snoop
and a fill both wait they alternate, so neither starves, and a new read and a new write alternate
in the same way. When both parks have a head that can go, they take turns, so that write misses
streaming through the write park do not take every tracker spare from the parked reads. A park
head that leaves because its spare is valid goes ahead of new cluster operations, and one that a
change of the tags woke alternates with them, so operations that wake together in a park take at
most every other slot from new work. The write park decides its turn from a register alone, so on
its turn it yields for one cycle even when no new operation waits. Parked operations, fills and
new cluster operations each need a free place in the response queue.

A new read needs nothing more. A new write enters only while the write park has room for itself,
for every write in S1 and S2 and for the write in the park's push register, and while fewer than
four parked writes wait for trackers. The heads of the input
queues and of both parks, and the flags that say whether a park head can leave, are registers,
which keeps the arbitration path short.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Queue
     - Entries
     - Contents
   * - Port read queue, one per bank
     - 3
     - Line, local bit, read slot
   * - Port write queue, one per bank
     - 3
     - Line, local bit, write-burst entry, strobes, data
   * - Bank read input queue
     - 4
     - Line, local bit, read slot
   * - Bank write input queue
     - 4
     - Line, local bit, write-burst entry, strobes, data
   * - Write park
     - 128
     - Rejected writes with their payload, wait reason and count of older writes of their line
   * - Read park
     - 128
     - Rejected reads with their wait reason
   * - Response queue
     - 8
     - Answers of S4 with their request lists

Decisions for cluster operations
--------------------------------

* When a tracker for the line exists, the operation is appended to its secondary list. A write
  also merges its bytes into the P way and sets them in the tracker's byte mask. A write that
  joins a RdShared tracker before it has issued turns it into RdOwn.
* On a hit on M or E, a read returns the line and a write merges and sets M.
* On a hit on S, a read returns the line. A write allocates a tracker with RdOwn, moves the way
  to P and merges.
* On a miss, a tracker is allocated and a victim way is chosen (an invalid way first, else the
  pseudo-LRU choice among ways not in P). The victim moves to P with the new tag, and a write
  merges into it. A valid victim takes a table entry in the same cycle, unless it is a clean
  local line, which is dropped.
* A miss on a line that has a table entry is handled as a miss, and the tracker waits for that
  entry to retire before it issues.

The kind of a table entry follows from the victim. A dirty home line is a DirtyEvict with data, a
clean home line a CleanEvict, and a dirty local line an HBM write.

Bypasses and the same-set interlock
-----------------------------------

A RAM read of the word being written in the same cycle returns undefined data, so each array
is bypassed from registers that hold its recent writes. S1 replaces the tag row read from the RAM
with the row from the write registers when the same set was written in either of the previous
two cycles. An operation in S1 whose set equals the set in S2 is held for one cycle and then
takes the row from the write register. Forwarding straight from the decide logic would put the
searches, the rule tables and the 16-way compare in one path that does not close at 333 MHz.
The set compares that select the bypass are made one cycle early, against the set that S1 will
hold, so the wide row multiplexer is driven from flops. The data array bypasses the row that S4 writes in the same cycle and the row written one cycle
earlier.

Rejection
---------

A cluster operation that cannot finish in S2 is rejected without changing any state. The reasons
are: no spare tracker or table entry, a full secondary list (four secondaries), all 16 ways of the
set in P, or a busy victim register, and for a new write also an older write of its line in the
write park. The bank counts its own evictions in S3 and S4 together with the register's busy
flag, so it does not send a victim to an occupied register. A rejected write goes to the write
park and a rejected read to the read park. Each records why it waits, and it becomes ready again
as below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Reason
     - Ready again when
   * - No spare tracker
     - The bank's tracker spare is valid.
   * - No spare table entry
     - The bank's table spare is valid, or a fill or an invalidation has passed S2 of the bank
       since the rejection.
   * - Full secondary list, or all ways in P
     - A fill or an invalidation has passed S2 of the bank since the rejection.
   * - Busy victim register
     - At once.
   * - An older write of its line in the write park (new writes only)
     - Every older write of its line has left the park.

A snoop that cannot finish is rejected back to the snoop engine and keeps its queue entry. The
reasons are a tracker that has its GO but not its fill, and a dirty table entry whose data has
not yet been written. The data-in flag is registered, so S2 sees it in the cycle after the victim
register writes the table data RAM. A rejected snoop does not hold back RSP messages that arrive
after it.

Parks
-----

Each bank has two parks of 128 places, one for reads and one for writes, built from one module
(``chc_bank_park``). A park is a FIFO held in the RAM wrapper with a registered head. Every
operation that S2 rejects, new or from the park, is pushed at the tail with its reason in the
following cycle, through a register that keeps the S2 decision off the park's flags. Only the head
is judged. It leaves for S0 once its reason has cleared, and a head that cannot leave is moved to
the tail in the same cycle without a bank pass, so an operation whose reason has cleared reaches
the head within as many cycles as there are operations in the park. The FIFO takes a push in the
cycle of a pop even while it is full, so a full write park rotates as well. A full read park keeps
its head in place instead.

The read park has one place per read slot of the port, so a rejected read always finds a place.
All 128 read slots are parked in this bank when it is full, so no read waits behind the head
except other parked reads. The write park holds each write with its data and strobes, and the
admission rule for new writes in S0 gives every rejected write a place. A master of single-beat
writes therefore meets a full write park only once all 128 write-burst entries of the port wait in
one bank. A full write park must keep rotating, because its head can wait for an older write of
its line further back.

An operation that waits for a table entry or for a fill sleeps, and a sleep flag is kept per place
in flops. A fill or an invalidation (a snoop, a flush step or a failed fill writing a way to I) in
S2 of the bank wakes every parked operation of that park in the following cycle, because either
can make the line a hit or give it a way that needs no eviction. The wake is registered like the
push, so an operation in S2 behind a rejected one still wakes it. An operation that waits for a
table entry also leaves while the table spare is valid. One that waits for a tracker leaves only
while the tracker spare is valid. The head's copies of its flags are registered.

While four or more parked reads of a bank wait for trackers, the bank's read input signals no
room, so new reads wait at the port, and the same holds for writes. Every tracker is busy then,
and parked operations would otherwise hold the read slots and write-burst entries that the port's
miss stream needs.

Order on one line
-----------------

Writes to one line take effect in the order in which the bank took them, which is the order in
which the port accepted their W beats. The write park keeps per place, in flops, the line and the
number of older writes of that line in the park. S1 compares its line with every place and with
the push of that cycle, and S2 rejects a new write for which the count is not zero and parks it
with that count. A write that leaves the park and completes in S2 lowers the count of every write
of its line in the park in the following cycle, and a parked write leaves only with a count of
zero. A head whose count is not zero stays at the head, instead of moving to the tail, while a
write of its line from the park is in S1 or S2 or is being counted off, because it can leave a
few cycles later. The count is exact because two operations of one line share a set, so the same-set hold
never lets them occupy S1 and S2 together, and a rejected write is at the park's push input in
the cycle after its S2, where the compare sees it.

Reads of one ID to one line take effect in the order of their ARs, because the port passes such a
read to the banks only after the data of the earlier one has reached the port. Reads of different
IDs to one line can pass each other inside a bank. Reads are not ordered against writes of their
line. The interface leaves the order of a read and a write to one line free unless B of the write
was sent before the AR of the read was accepted, and a write that waits in the bank has not had its
B. A read can therefore pass a waiting write of its line, and a parked read can return the bytes of
a write that the bank took after it.

Response queue
--------------

Each bank has a response queue after S4. A place is reserved in S0 for each operation that will
respond, which is a read, a write or a fill, so S4 does not wait. A rejected operation releases its
place when it is rejected. An operation that allocates a tracker or joins its list releases its
place in S2, because the fill will answer it. A fill takes one place, and its entry holds its
whole list (up to five requests) and the merged line. The entry is unrolled onto the response bus
at one request per cycle. A fill is not taken into S0 while S1 holds an operation of its set, so
the last read that can join the list is in S2 in the cycle in which the fill enters S0. The fill
takes the list in its own S2 and answers that read from its entry, while the read gives back its
own place, so the queue never holds more entries than it has reserved places.


Allocation
==========

Trackers and table entries are allocated from central free pools. Each bank holds one spare of
each, taken in S2 and replaced for the next cycle while the pool has a free entry, so a bank can
allocate in consecutive cycles and S2 does not wait on an allocator. A bank without a spare rejects
the operation, which waits in its park until the spare is valid.


Miss trackers and fills
=======================

A tracker holds the line address, the reserved way, the request type, the destination (home or
HBM), the byte mask, the table entry it waits on, the primary request and up to four secondaries
in arrival order, and its GO, grant, data and error flags. A tracker issues RdShared for a read
and RdOwn for a write on REQ, or an HBM read for a local line. A tracker that waits on a table
entry issues only after that entry retires.

The fill buffer has one 512-bit word per tracker, reserved at allocation, so the link and the HBM
master can always sink fill data. FDAT beats take priority for its write port, and HBM read data
is held off in a cycle in which FDAT writes.

A tracker offers a fill once it has its GO and data, a GO_ERR, or its HBM read response. At most
one offer is made per cycle across the banks, and an offer that is not taken can move to another
bank in the next cycle. A fill starts only in the cycle in which S0 of its bank takes the offer.
In S2 the fill searches the trackers by its line (a tracker still matches in the S2 of its own
fill and stops matching after it) and takes the list, mask, grant and error flag. It writes the
tag as E or S from the grant (an HBM fill counts as GrantE), as M when the mask is not zero, or
as I on an error. On GrantS with a nonzero mask the way stays P, the tracker clears its GO and
data flags and issues RdOwn again, and no request is answered. Otherwise the tracker retires. In
S3 the bank sends the fill buffer read address, and the data arrives in S4 through the single
read port. Bytes whose mask bit is set keep the P way's data and the other bytes take the fill
data. Each read of the list gets the merged line and each write its completion, or all requests
get SLVERR on an error.


Ordering table
==============

An entry holds the victim's line address, its kind and the flags data-in, issued and snooped. It
is allocated in S2 of the evicting operation. The victim data leaves S4 into the victim register
of its bank, and the four victim registers write the table data RAM in round-robin order, one per
cycle, so a victim reaches the table within four cycles.

An entry issues once its data is in (a CleanEvict needs none) and the link or the HBM master
grants it. A DirtyEvict needs a REQ and an EDAT credit in the same cycle. The data RAM has one
read port, and snoop reads take priority over eviction issue. An entry retires on WbAck or on the
HBM write response. The table drives a mask of the entries retiring in each cycle. A retiring
entry does not match in that cycle's S2, and trackers waiting on it are released in that cycle.
The same holds for a retiring tracker.

Each bank searches the trackers and the table with the full line address in its own S2, so both
units have four search ports. A full table stalls only operations that evict. Hits, fills and
snoops go on.


Snoop engine
============

The snoop queue has ``SnpCredits`` entries, at most eight. Each entry keeps its SNP message in
flops, with the home's tag of ``SnoopTagWidth`` bits (9), which the SRSP returns unchanged. A
snoop for a region owned by an instance is answered RspI from the queue without a bank access.
Other snoops are offered to their banks, at most one per cycle, and each bank holds at most one
snoop from the time it is offered until its SRSP is sent. Queued snoops take turns in
round-robin order and go ahead of a snoop that arrives in the same cycle. An arriving snoop is
offered to its bank straight away when the bank is free, no older snoop holds it back and no
queued snoop is offered in that cycle.

A snoop waits while an older snoop to the same line is in the queue, both for its bank offer and
for its SRSP, so the snoops to one line are answered in arrival order. The same holds for snoops
answered without a lookup.

The bank returns its result in S4. A reject frees the bank and leaves the snoop in its entry,
which sits out four cycles before it is offered again so that the fill or victim write it waits
for can take the bank. A response carries its data from the data array or a table index. For a
table index the engine reads the table data RAM, one read per cycle with the lowest bank first,
and the data arrives in the next cycle. Answered snoops take turns for the link in round-robin
order, and a response that finds no SRSP credit is held until one arrives. The SNP credit returns
when the SRSP goes to the link. Snoop responses have a data path and channel of their own and do
not wait on REQ or EDAT.

Without a conflict and with an SRSP credit at hand, a snoop is answered within the cycles below,
counted from ``snp_valid_i`` to ``srsp_valid_o``.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Case
     - Cycles
     - Path
   * - Data from the data array, or no data
     - 8
     - Link input register (0), owner lookup and bank offer (1), S0 to S4 (2 to 6), SRSP choice
       into the link (7), ``srsp_valid_o`` (8)
   * - Data from the table
     - 10
     - As above, with the table read and its data (7, 8) before the SRSP choice (9)
   * - Region owned by an instance
     - 3
     - Link input register (0), owner lookup (1), SRSP choice (2), ``srsp_valid_o`` (3)


Host link
=========

The link registers all channels on both sides. REQ, EDAT and SRSP leave from output registers,
and RSP, FDAT and SNP enter through input registers, as do the credit pulses from the home. REQ
is arbitrated round-robin between the trackers, the table and the flip sequencer, and a source
takes part only while the credits that its message needs are at hand. An RSP is routed by its
opcode to the trackers (GO, GO_ERR), the table (WbAck) or the flip sequencer (RegionAck) and
applied in the cycle after it arrives. A snoop needs more cycles than that to reach S2, so it
always sees the GOs that arrived before it. Until ``link_active_o`` rises the link drops incoming
messages and credit pulses and returns no credits.

Each outgoing channel has a 6-bit credit counter, which saturates at 63 and carries an assertion
against overflow. The credits owed to the home are held as a count for each incoming channel and
leave at one pulse per cycle. The initial credits are loaded into these counts when
``link_active_o`` rises, so the first pulse comes one cycle after the rise and later returns
queue behind the initial ones.


Ownership unit
==============

The owner table holds 1,024 owners of 3 bits in flops, reset to the home. It answers one lookup
per cycle for the port and one for the snoop engine, both combinational, and it is read through
the APB registers.

The HBM master turns tracker reads and table writes into single-beat AXI4 transfers. The read ID
is the tracker index and the write ID is the table entry index, so responses need no reordering.
AR, AW, W and R each pass through a two-entry buffer. A write enters the AW and W buffers
together, and R data waits in its buffer while FDAT beats hold the fill buffer's write port. B is
always accepted and reaches the table one cycle later. To report the address of a failing
transfer, the master keeps the window offset of each outstanding read and write in two small
RAMs indexed by ID, and reads the entry when an error response arrives.

The flip sequencer runs the steps given in the interface specification. It blocks the region at the
port, waits for the port's drained signal and for the trackers of the region to retire, then sends
one flush step per set to each bank, with one step in flight per bank. The sequencer registers the
window base with the region when the flip starts, and every region match (port hold, flush step,
tracker and table flags) compares address bits [47:21] with that register. In S1 the flush step
compares each way's tag bits above bit 21 in the same way as the hit compare does. A flush step
evicts, in S2, the first valid way of its set that is not in P and whose line is in the region,
through the table or by dropping it, and reports in S4 whether it evicted, whether the line was
dirty, and whether more ways of the set are still in the region. The sequencer repeats the step for
a set until none remain, counting dirty evictions as written back and clean ones as invalidated. It
then waits until no table entry of the region is busy, exchanges the region message if the region
enters or leaves this instance, and writes the owner. The drain and retire conditions come from
registered flags in other units, so each is sampled only from the fourth cycle of its step. The
trackers and the table each OR the compares of their 64 entries into a flop, so those flags lag
their entries by one cycle. A RegionAck that arrives while the sequencer is not waiting for one is
flagged here as a protocol error, because the link cannot tell whether it was expected.

The register file latches the read data and PSLVERR in the setup phase of each transfer and
drives them in the access phase from registers. It records error events from the link, the
trackers, the table, the HBM master and the sequencer, and registers ``irq_o``. The reserved
opcode and RegionAck checks act on the link's input registers, and the HBM master registers its
error flags after the R or B handshake, so these errors reach the register file one cycle after
their port event. The trackers and the table judge a GO, GO_ERR, FDAT beat or WbAck after the
link's input register and register their unexpected-message flags once more, which adds a cycle.


RAMs
====

Each array goes through ``chc_ram_1r1w``, which has separate read and write ports, a registered
read address with data in the next cycle, no write mask and no reset. An array of at most 4,096
bits is built from flops. A larger one is tiled from the platform's 1R1W register-file macros,
chosen by depth: ``fakeregfile_32x46`` up to 32 words, ``fakeregfile_64x64`` up to 64 words, and
``fakeregfile_128x64`` above that. The wrapper ties the macro's bit mask to all ones and both of
its clocks to ``clk_i``. A tag row holds 16 ways of tag, 3-bit state and local bit, which is 36
bits per way at 256 sets and 40 bits at 16 sets, because the tag widens as ``Sets`` shrinks.

.. list-table::
   :header-rows: 1
   :widths: 20 8 22 10 22 10

   * - Array
     - Count
     - Sets = 256
     - Macros
     - Sets = 16
     - Macros
   * - Tag rows
     - 4
     - 256 x 576, 2 x 9 of 128x64
     - 72
     - 16 x 640, 1 x 14 of 32x46
     - 56
   * - Data
     - 4
     - 4,096 x 512, 32 x 8 of 128x64
     - 1,024
     - 256 x 512, 2 x 8 of 128x64
     - 64
   * - Fill buffer
     - 1
     - 64 x 512, 1 x 8 of 64x64
     - 8
     - 64 x 512, 1 x 8 of 64x64
     - 8
   * - Table data
     - 1
     - 64 x 512, 1 x 8 of 64x64
     - 8
     - 64 x 512, 1 x 8 of 64x64
     - 8
   * - Read return buffer
     - 1
     - 128 x 512, 1 x 8 of 128x64
     - 8
     - 128 x 512, 1 x 8 of 128x64
     - 8
   * - Read park
     - 4
     - 128 x 52, 1 x 1 of 128x64
     - 4
     - 128 x 52, 1 x 1 of 128x64
     - 4
   * - Write park
     - 4
     - 128 x 626, 1 x 10 of 128x64
     - 40
     - 128 x 626, 1 x 10 of 128x64
     - 40
   * - Response queue data
     - 4
     - 8 x 512, flops
     - 0
     - 8 x 512, flops
     - 0
   * - Total
     -
     -
     - 1,164
     -
     - 188

The pseudo-LRU state (15 bits per set, 3,840 bits per bank at 256 sets) and the owner table
(3,072 bits) stay in flops. Queue depths inside the port and the banks are set by those units,
and a queue above 4,096 bits follows the same rule. The response queue of a bank holds its line
data and its request lists (8 x 44 bits) in two FIFOs of eight entries, so that both stay within
the flop limit.


Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Figure
     - How the design meets it
   * - Read hits
     - One issue per cycle, four banks at one lookup each, one response per cycle, R at one beat
       per cycle.
   * - Streaming misses with dirty victims
     - A tracker lives about 132 cycles against a 120-cycle round trip, so 64 trackers give 0.48
       lines per cycle. A table entry lives about 128 cycles. REQ carries 0.9 messages per cycle,
       and the read return buffer covers the 63 reads in flight.
   * - Write streams
     - 128 write-burst entries against about 62 bursts in flight (0.45 lines per cycle for 138
       cycles).
   * - REQ credit loop
     - The home frees a credit on receipt, so 16 credits over a loop of about 6 cycles carry 0.9
       messages per cycle.


Reset and the init walk
=======================

All control registers are reset asynchronously by ``rst_ni``. RAM contents are not reset. The
tag rows are cleared by the init walk, and the other arrays are written before they are read.

After reset each bank issues one init step per cycle through the flush and init slot of its
arbiter, from set 0 to ``Sets`` - 1. An init step writes all ways of its set invalid and clears
the set's pseudo-LRU bits. A bank raises its init done flag when its last step has written, and
the instance's init done is the AND of the four flags. Until then the port keeps its ready
signals low, the link keeps ``link_active_o`` low, and a flip waits. ``link_active_o`` is
registered from init done and rises one cycle later.


Observation point
=================

Each bank drives ``tag_obs[b]`` (``tag_obs_t``) inside ``chc_dcc`` for the testbench's checkers.
It pulses in S2 for each tag way written there with a new line, state or local bit. A write that
leaves all three unchanged can pulse as well, so a checker must accept a repeated value. The init
walk is not reported, and a checker treats all ways of an instance as I from the assertion of
``rst_ni``. When a way is given a new line, the line it held before has left the way in the same
cycle, into the table or dropped.

.. list-table:: ``tag_obs_t`` (51 bits)
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Contents
   * - ``valid``
     - [50]
     - A way was written in this cycle.
   * - ``line``
     - [49:8]
     - Line address now held by the way.
   * - ``way``
     - [7:4]
     - Way index.
   * - ``state``
     - [3:1]
     - ``line_state_e``: StI 0, StS 1, StE 2, StM 3, StP 4.
   * - ``local_line``
     - [0]
     - Local bit of the way.
