=========================================
Chiclayo-DCC home agent microarchitecture
=========================================

All units of the home run on ``clk_i`` and are reset by ``rst_ni``. The decide stage (S2) of each
slice is the one place where the state of a line changes. A line belongs to one slice, all
operations on it pass that stage, and a transaction keeps its line locked from its S2 until it ends.
The operations on one line are therefore ordered by the order in which they reach S2.

.. list-table::
   :header-rows: 1
   :widths: 18 24 58

   * - Unit
     - Module
     - Contents
   * - Device link
     - ``chc_home_link`` (4)
     - Receive registers, REQ lists per slice and for region messages, EDAT buffer, SRSP lists
       per slice, credit returns, RSP and SNP send arbiters, credit counters toward the device,
       ``link_active`` handling
   * - Host port
     - ``chc_home_host``
     - AXI4 slave, burst checks, read and write tables, read return and write data buffers,
       per-slice operation queues, per-ID response order
   * - Slice
     - ``chc_home_slice`` (4)
     - Intake arbiter, snoop filter pipeline, transaction table, data buffer, snoop issue and
       collection, memory master
   * - Region unit
     - ``chc_home_region``
     - Owner table, region message queue, claims and releases, claim and directory walks, device
       masks
   * - Registers
     - ``chc_home_regs``
     - APB4 registers, event counters, error capture, ``irq_o``

The RAM wrapper ``chc_ram_1r1w``, the FIFO ``chc_fifo``, the round-robin arbiter ``chc_rr_arb``
and the assertion macros are the primitives of the device.


Unit interfaces
===============

The top ``chc_home`` fixes all ports of the units. The rules below hold at each boundary.

Device requests
---------------

Each link keeps the REQ messages of its device in one buffer per slice, in arrival order, and
presents the head of each with ``slice_req_valid_o``. A DirtyEvict is presented only together
with its EDAT beat (``home_req_t.data``). The payload is stable while valid is high. The slice
pops the head with a one-cycle ``slice_req_pop_i`` in its S2 once the message has entered a
transaction (allocated, chained as a waiter, or answered at once). The pop frees the head and
returns a REQ credit, and an EDAT credit for a DirtyEvict. The next head can be valid in the next
cycle. A message that cannot be placed is not popped and stays at the head. The link ignores a pop
while valid is low, and it discards all buffered messages of its device, without credit returns,
in the cycle in which ``active_o`` falls.

Region messages leave the link on ``region_valid_o`` with valid and ready, and the transfer
returns a REQ credit. RegionAck comes back as RSP source 4, never with data.

Snoop responses
---------------

SRSP messages pass to the slice named by tag bits [8:7] with valid and ready, and each transfer
returns an SRSP credit. The slice takes the SRSPs of its four links one at a time, round robin and
within a bounded time. A snoop is outstanding to a device from the cycle in which that device's
link grants it. An SRSP whose transaction has no snoop outstanding to that device is dropped by the
slice and reported as ``ErrSrspUnexpected``.

Responses and snoops to the links
---------------------------------

Each slice has one answer lane and one snoop lane per device. Answer lane *d* offers one message
at a time on ``rsp_valid_o[d]``, ``rsp_o[d]``, ``rsp_with_data_o[d]`` and ``rsp_data_o[d]``, and
snoop lane *d* on ``snp_valid_o[d]`` and ``snp_o[d]``. Link *d* takes lane *d* of every slice. A
lane holds its message stable until its link grants it, and in the grant cycle the link takes it
into its output registers. The RSP leaves in the next cycle, with its FDAT beat in the same cycle
when the data flag is set. Each link grants one source per cycle, round-robin over the four
slices and the region unit, GO ahead of WbAck as given under Sending, and only with an RSP credit
and, for data, an FDAT credit. The SNP arbiter of link *d* grants one slice per cycle while it
holds an SNP credit.

A lane waits only on its own link. While a device is masked its lanes offer nothing, and a message
they held is dropped. An inactive link grants one offer per cycle without credit and drops it, so
an offer waits at most four cycles before the mask rises.

Host operations
---------------

The host port presents one queue per slice with the same head and pop rule as the device
requests. Operations of one slice are in acceptance order, and a write accepted in the same cycle
as a read to that slice goes first. A response returns per slice with valid and ready, and the
port takes it within a bounded time because it reserved the space at acceptance. The port accepts
nothing until ``enable_i``, which is the end of all slices' init walks.

Owner lookup
------------

Each slice drives a line on ``owner_line_o`` in S1 and registers the owner that the region unit
returns in the same cycle from its flops. A line outside the window returns the home. The region
unit has one lookup port per slice and none for the host port, because the decide stage of the
slice checks the owner for host accesses too.

Walks
-----

The region unit sends walk steps to each slice with valid and ready, one step in flight per
slice. A step that has waited seven cycles goes ahead of the intakes of the slice, and only woken
waiters and filter corrections go before it. Each accepted step is answered by one ``walk_done_o``
pulse from S2 or later, with ``walk_more_o`` when the set must be visited again.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Step
     - Work in the set
   * - Claim
     - Recall at most one line of the region that no transaction locks, with a recall
       transaction (SnpInv to all holders, dirty data to memory, filter entry freed). More is
       answered while a line of the region is still in the set, locked, or left because no
       entry was free.
   * - Device
     - Clear the presence and exclusive bits of ``walk_i.devices`` in all ways, locked or not,
       and free the ways left with no holder that no transaction locks. More is never answered.

A claim walk starts no earlier than four cycles after the owner table changed, so that all S2
decisions made before the claim have written the filter.

Claims in progress
------------------

While a claim is open, the region unit drives ``claim_valid_o`` and the region. Each slice drives
``claim_live_o`` from a registered compare of its live transactions against that region, two
cycles behind its entries. Transactions that only refuse their request (GO_ERR, SLVERR) do not
count. The region unit sends RegionAck only once its walk has ended and ``claim_live_i`` has been
low for all slices in a cycle at least three cycles after the last ``walk_done``.

Devices going down
------------------

The link registers ``link_active_i`` into ``active_o``, which the region unit and the registers use.
``dev_masked_o[d]`` rises in the cycle after ``active_o[d]`` falls, is high from reset until the
cycle after the init walk ends, and stays high until two cycles after the last ``walk_done`` of the
directory walk of *d*. While it is high, a slice treats the presence bits of *d* as clear in S2,
answers as RspI at once each snoop to *d*, outstanding or new, and discards the transactions
requested by *d*. Such a transaction still collects its snoops to others and writes their data to
memory, sends nothing to *d*, and ends without its GO or WbAck. The decide stage reads the mask itself, so a woken
waiter of *d* whose discard flag was taken before the mask rose also ends at once, and no eviction
of *d* is counted as stale. On the fall the region unit returns
the regions of *d* to the home and abandons a claim or release of *d* in progress, whose RegionAck
is dropped.

``dev_ready_o[d]`` is high when the init walk has ended, ``active_o[d]`` is high and the walk of *d*
has ended. The link returns its full initial credits, one pulse per cycle per channel, when
``credits_enable_i`` rises while the link is up, and none while it is low. Its counters of the
device's RSP, FDAT and SNP credits are zero while inactive and then count the device's returns.

Events and errors
-----------------

Each slice drives ``evt_o`` (``slice_evt_t``), one-cycle pulses for the events below. The
registers count the first four, and the rest are observation points for the testbench.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Event
     - Pulse
   * - ``back_inval``
     - A back-invalidation transaction started.
   * - ``recall``
     - A recall transaction started.
   * - ``stale``
     - An eviction was answered as stale.
   * - ``go_err``
     - The number of GO_ERR answers granted by the links.
   * - ``back_inval_evict``
     - An eviction of a back-invalidated line met that transaction, chained on it or answered
       stale against it.
   * - ``chained``
     - An operation was chained as a waiter.
   * - ``host_probe``, ``host_inval``
     - SnpProbe or SnpInv was sent for a host access.
   * - ``set_locked``
     - An operation could not be placed because all ways of its set were locked.
   * - ``table_full``
     - An operation could not be placed because no entry was free.

Each unit reports at most one error per cycle on ``err_o`` (``home_err_t`` with valid, cause, device
and the byte address of the line, or of the region for region messages). A unit with two errors in
one cycle reports the second in a later cycle. A link keeps one spill register for this and drops an
error when two such cycles follow each other (Device link, Errors). The links report reserved
opcodes, orphan EDAT beats and DirtyEvicts without data. The slices report unexpected SRSPs,
requests from a device already present, and memory errors. The region unit reports refused region
messages.


Slice
=====

Each slice takes one operation per cycle into a three-stage pipeline, and a fourth stage writes
eviction and host data into the data buffer. Operations are new device requests and evictions,
host operations, woken waiters, filter corrections, walk steps and the steps of the init walk.
Snoop responses and memory responses do not use the pipeline and go straight to their
transaction.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - Intake arbitration, filter row read address
   * - S1
     - Filter row returns with the bypass of the last two row writes, same-set hold, tag compare,
       region compare for claim steps, owner lookup, transaction search by line, locked-way mask
       of the set
   * - S2
     - Decide: way choice, rule for the operation, allocation, chaining or update of a
       transaction, registered filter row write with the new state and pseudo-LRU, snoop and
       memory requests, intake pop
   * - S3
     - Eviction or host data written into the buffer entry of the transaction

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``chc_home_slice``
     - Pipeline registers, same-set hold, owner lookup register, S3 data register, error and
       event outputs
   * - ``chc_home_slice_intake``
     - Init walk, S0 arbitration, in-flight and parked flags of the intakes
   * - ``chc_home_slice_filter``
     - Filter row RAM, row bypass, S1 compares, S2 way choice and row update
   * - ``chc_home_slice_decide``
     - S2 rule table and placement
   * - ``chc_home_slice_txn``
     - Transaction table, S1 search and locked-way mask, ends and wake-up, re-entry register,
       claim compare
   * - ``chc_home_slice_spare``
     - Spare entries for allocation
   * - ``chc_home_slice_data``
     - Data buffer banks and their port arbitration
   * - ``chc_home_slice_out``
     - Pick and output register of the memory writer
   * - ``chc_home_slice_lane``
     - One answer lane: GO and WbAck picks, candidate and output registers
   * - ``chc_home_slice_snp_lane``
     - One snoop lane: pick and output register
   * - ``chc_home_pick``
     - Two-level round-robin pick over the 128 transactions, one-hot grant
   * - ``chc_home_slice_srsp``
     - Snoop response intake and host write merge
   * - ``chc_home_slice_send``
     - Snoop lanes, device answer lanes and the host answer lane, memory read bypass
   * - ``chc_home_slice_mem``
     - Memory master
   * - ``chc_home_slice_pkg``
     - Slice types and sizes

The pseudo-LRU logic is ``chc_plru`` of the device banks, and the bank package supplies its state
type. Apart from the filter rows and the data buffer, all slice state is in flops.

Intake
------

During the init walk S0 issues one step per cycle, each of which clears one set, and takes nothing
else. After the walk S0 picks in this order:

#. a walk step that has waited six cycles,
#. a woken waiter or a filter correction, from one re-entry register that the transaction
   table loads round robin,
#. any walk step when no intake has a message,
#. the intakes: device reads and host accesses round robin ahead of evictions, which have a
   round robin of their own. An eviction goes ahead of the reads once after four reads have gone
   ahead of it, and the count restarts when an eviction is taken or none waits.

A walk step is taken a cycle before its share of one slot in eight is due, because a same-set hold
can take that cycle, and a hold never lasts two cycles, so a step waits at most seven.

The slice keeps at most one message of each intake in its pipeline, from S0 until it leaves S2.
A device intake therefore sends at most one message every three cycles. A message that cannot be
placed in S2 is not popped. Its intake is parked until any transaction ends, or offered again at
once when a transaction ended while the message was in the pipeline. A woken waiter that cannot be
placed is parked in the same way. New intake messages are also held back for one cycle after a
buffer write lost its bank (Data buffer).

Bypasses and the same-set hold
------------------------------

Because a RAM read of the word written in the same cycle is undefined, S1 replaces the row read
from the RAM with the row of a write register when the same set was written in either of the
previous two cycles. The set compares are made one cycle early against the set that S1 will hold,
so that only flops drive the select of the wide row multiplexer. An operation in S1 whose set
equals the set in S2 is held for one cycle and then takes the row from the write register, which
keeps the decide logic out of the bypass path. S0 does not advance during the hold.

Snoop filter
------------

A filter row holds the 16 ways of one set and the 15 pseudo-LRU bits of the set. A way holds the
tag, four presence bits and the exclusive bit. A way is valid when any presence bit is set, so
there is no separate valid bit. The set index and the tag come from the index function of the
interface specification (Addresses), and the line address is rebuilt from them for victims and
claim steps. With k = log2(``SfSets``) the tag has 40 - k bits and the row 16 x (45 - k) + 15
bits.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - ``SfSets``
     - Tag bits
     - Way bits
     - Row bits
   * - 2,048
     - 29
     - 34
     - 559
   * - 64
     - 34
     - 39
     - 639
   * - 16
     - 36
     - 41
     - 671

In S1 the tag is compared in all ways with a presence bit set, and for a claim step the region of
every way is compared with the region of the step. S2 chooses the way of a line that misses from
these candidates, in order:

#. a free way, which has no presence bit of an unmasked device and is not locked,
#. a pseudo-LRU victim among the unlocked ways with an unmasked holder, whose line is then
   back-invalidated,
#. none, and the operation cannot be placed.

A way whose only holders are masked devices is therefore taken without a back-invalidation. A
claim step takes the lowest unlocked way of its region. S2 writes the row of each operation that
changes a way or touches the pseudo-LRU state into a write register, from which it reaches the
RAM in the next cycle.

A way is locked by a transaction whose final filter entry exists, from its S2 until it ends, and
the lock passes to its successor with the way. Because the line is locked, the filter state of a
request is written in its own S2, and a later change goes back through the pipeline as a
correction (Corrections).

Transactions
------------

Each slice holds 128 transactions in flops, each with one entry of the data buffer. A transaction
holds the line, the kind (device read shared or own, dirty or clean eviction, host read or write,
back-invalidation, recall), the requester and its tag or host index, the filter way and its lock,
the snoops still to send and still outstanding, the exclusive holder, data and answer flags, its
memory read and write state and its successor.

The S1 search finds the tail of the chain of the line, which is the valid entry of the line that
has no successor. It skips refusals (GO_ERR or SLVERR for a device-owned line) and any entry that
ends in that cycle. S2 treats a predecessor that ends in its own cycle as absent and decides the
operation directly, so an operation is never chained behind a transaction that has already ended.
A refused operation is answered at once and never chained.

A transaction ends when its last message has left the output register, all memory reads and writes
that it issued have their responses, and no correction of it is pending. Because the index is the
memory ID and AXI4 orders nothing across IDs, the line stays locked until the write response, and a
later read of the line cannot pass the write. A DirtyEvict's WbAck and a host write's B leave once
memory has accepted the write on AW and W. A snoop for the line cannot pass a GO of the
transaction, because the next transaction starts only after the GO has left.

At most two transactions end per cycle. The two are picked from flops one cycle after their last
event, as the lowest and the highest index that are done, so that the wake-up of their successors
stays a small decode.

Chaining and wake-up
--------------------

A request that finds its line locked is allocated an entry as a waiter behind the youngest
transaction of that line, which records it as its successor. The eviction or host data of the
waiter is written into its buffer entry in S3, so a chained DirtyEvict frees its EDAT slot and
credit when it is popped. When a transaction ends it wakes its successor, which re-enters S0 ahead
of new messages and is decided in its own S2 against the filter and owner of that cycle. Requests
on one line are therefore served in arrival order, and a chain always ends at a transaction that is
not waiting. An assertion checks that the number of waiters not yet woken equals the number of
entries with a successor.

Reserved entry and spares
-------------------------

Entry 127 serves only back-invalidations. A new message takes the first spare entry, and a
back-invalidation takes the second spare, or entry 127 when no second spare is left. A new request
that needs a back-invalidation is placed only when both are available. A woken waiter already has
its own entry and takes the first spare, or entry 127, for its back-invalidation. A
back-invalidation never waits behind another transaction, because its victim way is one that no
transaction locks. It therefore progresses and frees its entry, and a waiter that wakes into a
table full of waiters gets its back-invalidation in the end.

The spares are kept two per half of the data buffer and refilled from the free entries of each
half. The first spare alternates between the halves, and the second comes from the other half
when it has one, so a stream spreads evenly over the two halves.

Corrections
-----------

A correction re-enters S0 like a woken waiter and clears presence bits of the line in S2. There
are two cases:

* the requester of a device read after a memory read error,
* the exclusive holder that answered SnpData with RspI.

The transaction ends only after its correction has passed S2.

Snoops
------

A transaction offers its snoop from S2 with its mask of devices. Each named device's snoop lane
picks the transaction on its own, round robin over the transactions that have a snoop for that
device, and holds the snoop until its link grants it. A snoop counts as outstanding to a device only
from the cycle in which that link grants it, and an SRSP that arrives before its snoop was sent is
unexpected. Snoops to a masked device are removed from the mask and count as answered RspI.

The slice takes SRSPs one at a time, round robin over its links, and looks up the transaction of
each in a registered stage ahead of the stage that applies it. A response judged expected at lookup
is compared with the one being applied, so a duplicate is still caught. An SRSP of a masked device
is dropped without a record. Data counts only from the exclusive holder that was snooped, and data
from that holder is always written to memory, from probes too. For a host write the slice reads the
entry of the transaction, merges the host bytes over the holder's line and writes the line back
with all strobes set.

A memory read that depends on the exclusive holder's answer waits until every snoop of the
transaction is answered, and it starts only when no data came. With only sharers snooped the read
is requested in S2.

Memory and answers
------------------

The memory master issues reads on AR from a one-hot register loaded round robin over the
transactions, and the table takes the pick in the cycle after, when the read first goes out. A read
whose entry was dropped in between (its device's link fell) is cancelled. A write is picked a cycle
ahead, read from the buffer and offered on AW and W together, and the two can be accepted in
different cycles. R enters a two-entry buffer, so that its ready comes from flops, and is held there
until it is written into the data buffer or its error has been reported. B waits while a write
error is held for reporting. Every request carries the transaction index as its ID.

Each device answer lane picks among the transactions whose answer for its device is ready, a cycle
before it reads the data buffer. GO and GO_ERR go ahead of WbAck, and a waiting WbAck goes once
after four GOs went ahead of it. A GO is offered together with its FDAT beat. Memory read data of a
GO that waits for nothing else goes straight into the output register of its lane when the lane is
empty, without the buffer read. The host answer lane picks in the same way among host answers. The
lanes hold the one-hot vector of their transaction, and the transaction table takes their picks and
holdings as vectors. A message in a lane counts as not yet sent, so a transaction ends only when no
lane holds it. The answer and W output registers show the RAM output in their first cycle and then
hold it, so the data stays stable until the grant.

Data buffer
-----------

At the four-stream target each slice takes in 0.45 memory read lines and 0.45 eviction lines per
cycle and sends out 0.45 FDAT lines and 0.45 memory write lines per cycle. That is 0.9 writes and
0.9 reads per cycle, beside snoop data, host data and host read returns. One 1R1W RAM would run
both ports near 90%, with no room for bursts.

The buffer is therefore split by entry parity into two banks of 64 x 576 bits, which hold the line
and the host strobes. Each bank takes one read and one write per cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Port
     - Users and arbitration
   * - Write
     - The S3 write always wins its bank. Snoop response and memory read writes take turns
       when they meet. A writer that lost its bank holds new intake messages back for one cycle
       so that S3 leaves a gap.
   * - Read
     - Seven readers (four device answer lanes, host answer, memory W, host write merge), with
       data in the next cycle. The answer lanes and the merge take turns round robin and go ahead
       of memory W, which wins once after it has lost four times.

Event and error timing
----------------------

The event pulses of ``evt_o`` come one cycle after the S2 of their operation. ``go_err`` counts the
GO_ERR answers that the links granted in the cycle before, at most one per device lane. The slice reports one error per cycle. An
``ErrReqHeld`` from S2 goes first because it cannot wait, and unexpected SRSPs, memory read errors
and memory write errors follow in that order, each held at its source until reported.


Walks
=====

Init walk
---------

After reset each slice writes all filter rows empty, one set per cycle from set 0, and raises
``init_done_o`` after the last write. It takes nothing from its intakes before. The home's init
done is the AND of the four slices, and until it rises the host port accepts nothing, no credit
is returned and all devices are masked. The masks fall in the cycle after it rises.

Claim walk
----------

A claim is decided in cycle *t*, in which the owner table is written. From the next cycle the
lookups return the claiming device, and every operation that reaches S1 from then on, woken waiters
included, decides against the new owner in its own S2.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Event
   * - *t*
     - Decision, owner table written
   * - *t* + 1
     - New owner seen by the lookups, ``claim_valid_o`` high
   * - *t* + 5
     - First claim step offered to each slice
   * - End of the claim
     - RegionAck register set, ``claim_valid_o`` low from the next cycle

The four cycles before the first step let every S2 decision made with the old owner write its
filter row. The RegionAck register is set in the first cycle in which the claim walk of every
slice has ended, no claim step was answered in that cycle or the two before, and
``claim_live_i`` is low for all slices. The three quiet cycles cover the registered live compare
of the slices.

Each slice is walked in passes over its sets in ascending order. The first pass covers every set.
Each later pass covers the range from the first to the last set that answered ``walk_more_o`` in
the pass before, and the walk of the slice ends after a pass with no such answer. A line locked
by a transaction decided before the claim is therefore recalled after that transaction ends.

When the claiming device goes down during the claim, no new claim step is offered. A step already
offered stays valid until the slice takes it, and the steps in flight are answered.
``claim_valid_o`` stays high until then, and no RegionAck is sent. The region returns to the home
with the other regions of the device, and recall transactions that have started run to their end.

Directory walk
--------------

When ``active_o`` of a device falls after the init walk has ended, the device is masked from the
next cycle and waits for a directory walk. The walk sends one device step per set to each slice
with the mask of the devices that it serves, and one step clears all of them. Devices that go
down while a walk runs share the next walk. A device that goes down again during its own walk is
walked once more. ``dev_masked_o`` and ``walk_busy_o`` of a device fall two cycles after the last
``walk_done`` of its walk, and ``dev_ready_o`` rises in the same cycle if its link is active. A
device that goes down before the init walk has ended needs no directory walk.

Sharing and timing
------------------

The walk engine of each slice has a claim cursor and a device cursor and keeps one step in
flight. When both walks have work, claim and device steps take turns. A claim step carries the
region with no devices, and a device step carries the device mask with region zero.

.. list-table::
   :header-rows: 1
   :widths: 46 22 16 16

   * - Walk
     - Cycles
     - ``SfSets`` = 2,048
     - ``SfSets`` = 16
   * - Claim walk with no line of the region, owner table write to RegionAck offered
     - 4 x ``SfSets`` + 8
     - 8,200
     - 72
   * - Directory walk, fall of ``active_o`` to ``dev_masked_o`` low
     - 4 x ``SfSets`` + 3
     - 8,195
     - 67

The figures assume four cycles per step, with each slice taking a step as soon as it is offered.
When a claim walk and a device walk run together, each gets every other step. A busy slice that
gives walk steps one slot in eight can add up to 7 cycles per step. Each extra claim pass costs 4
cycles per set in its range.


Device link
===========

The link is ``chc_home_link`` with three submodules. ``chc_home_link_lists`` keeps the linked
lists of a buffer, ``chc_home_link_return`` holds the credits owed to the device of one channel
and returns them, and ``chc_home_link_send`` holds the send arbiters, the credit counters toward
the device and the output registers.

Receiving
---------

All three input channels are registered, and the checks act on the receive registers. An EDAT
beat pairs with the DirtyEvict in the REQ register of the same cycle only when their tags are
equal. A DirtyEvict without such a beat is dropped as ``ErrEvictNoData``, and a beat without such
a DirtyEvict as ``ErrEdatOrphan``. A pair with different tags therefore records both errors. A
reserved opcode is dropped as ``ErrReservedOp``. A message that passes is written into its buffer
at the end of the cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Buffer
     - Entries
     - Organization
   * - REQ
     - 16, flops, each a 51-bit message and a one-hot EDAT slot
     - Five linked lists over one pool, one per slice and one for region messages. Any list can
       hold all 16 entries.
   * - EDAT
     - 8 x 512, flops
     - The slot is named in the entry of its DirtyEvict and freed when the slice pops that
       DirtyEvict.
   * - SRSP
     - 8 x 524, flops
     - Four linked lists over one pool, one per slice, chosen by tag bits [8:7].

The head of each list is presented to its slice or to the region unit, and a DirtyEvict is
presented with the data of its slot. A full slice therefore holds back only the messages of its
own list.

Credits
-------

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Counter
     - Bits
     - Contents
   * - REQ owed
     - 5
     - Credits owed to the device, 0 to 16
   * - EDAT owed, SRSP owed
     - 4 each
     - Credits owed to the device, 0 to 8
   * - RSP, FDAT and SNP held
     - 4 each
     - Credits of the device held by the link, at most 8

A buffer is freed by a slice pop, a region transfer, a slice taking an SRSP or a dropped message.
Each free is registered before it is added to the owed count, so that the pops of the slices
reach only a flop, and the credit pulse leaves two cycles after the pop at the earliest. Owed
credits leave one pulse per cycle on each channel. The initial credits are loaded into the owed
counts on a rise of ``credits_enable_i`` while ``active_o`` and ``link_active_i`` are both high.
A link that goes down and comes back must see the enable fall and rise again, which keeps every
credit back until the directory walk of the device has ended.

Sending
-------

The RSP arbiter grants one of the four slices and the region unit per cycle, round robin, with an
RSP credit and, for a message with data, an FDAT credit. GO and GO_ERR offers go ahead of WbAck
and RegionAck offers. A counter of the cycles in which a WbAck or RegionAck waited while a GO was
granted turns the next grant to them after three, so an eviction's answer waits at most three
grants behind reads. The SNP arbiter grants one slice per cycle while it holds an SNP credit. A granted message enters the output registers and leaves in
the next cycle, and a GO leaves with its FDAT beat.

Link state
----------

The link registers ``link_active_i`` into ``active_o`` and is inactive while ``active_o`` is low.
In the cycle in which ``active_o`` falls, the outputs to the slices and the region unit drop, and
the buffers are cleared at the end of that cycle. The credit counters toward the device are zero
while the link is inactive. An inactive link grants one offer per cycle, round robin and without
credit, and drops it, so a sender waits at most four cycles.

The receive registers, the credit inputs and the output registers are also gated by
``link_active_i`` itself. In the first cycle in which ``link_active_i`` is low, one cycle before
``active_o`` falls, nothing from the device is received or counted, nothing is loaded into an
output register, and the owed credits are cleared.

Errors
------

The link reports at most one error per cycle on ``err_o``, from a register. A reserved opcode or a
DirtyEvict without data can meet an orphan beat in one cycle, and the orphan error then waits in a
spill register for the next cycle. When the next cycle also has two errors, one of them is
dropped. The ``PROTOCOL`` bit of the device in ``ERR_STATUS`` is still set, because the other
errors come from the same device. ``ErrEvictNoData`` carries the byte address of the line of the
DirtyEvict, and ``ErrEdatOrphan`` carries zero.

Three counters per link hold the REQ, EDAT and SRSP credits that the device has. Each counts up
with a credit pulse as it leaves and down with each message received, and is zero while the link
is inactive. A message received at zero is an overflow (``ErrCreditOverflow``). It takes no buffer
and returns no credit, and a DirtyEvict and its beat are dropped together when either overflows.
Because buffered messages plus held and owed credits never exceed the buffer size, a list is never
pushed when full, and an assertion checks it.


Host port
=========

The host port is ``chc_home_host`` with two submodules. ``chc_home_host`` holds the AXI4
channels, the read and write tables and the 32 x 512 read return buffer. ``chc_home_host_order``
keeps the per-ID response order, with one instance for reads and one for writes.
``chc_home_host_issue`` holds the per-slice queues, the 32 x 576 write data buffer with the
strobes, and the operation head register of each slice.

Acceptance
----------

An access is legal when ``len`` is 0 and ``size`` is 6. The burst type, ``cache``, ``prot`` and
the ``last`` flag of W do not matter, and a locked access is served as a normal one. The line is
``addr[47:6]``, and an unaligned address is accepted. A read takes an entry of the read table, and
with it a slot of the return buffer, at its AR handshake. A write takes an entry of the write
table, and with it a slot of the write data buffer, at its AW handshake. Refused bursts take
entries too. ``ar_ready_o`` and ``aw_ready_o`` are low before ``enable_i`` and while all 32
entries of their table are taken.

W beats are matched to writes in AW order through a 32-entry FIFO, and ``w_ready_o`` is high only
while a write waits for its beats, from one cycle after its AW handshake at the earliest. An
illegal read returns ``len`` + 1 beats of zero data with SLVERR and ``last`` on the final beat,
without a slice operation. An illegal write takes ``len`` + 1 W beats and then gets one B with
SLVERR. An error answer from a slice gives SLVERR, with zero data on a read.

Slice queues
------------

A legal read enters the queue of its slice at its AR handshake and a legal write at its W
handshake, which is when it counts as accepted. Each slice has a read queue and a write queue.
An entry carries the number of accesses of the other kind accepted before it for that slice, and
a queue head goes only when that many of the other kind have gone. Each slice is therefore
served in acceptance order with one push per queue and cycle. A write whose W beat is taken in the
same cycle as an AR to the same slice counts as older. A write still waiting for its W beat holds
back nothing, and reads accepted before that beat go ahead of it.

Each slice has one head register. A read head is loaded from its queue, and a write head from the
data buffer one cycle later, because the buffer read takes a cycle. One read head and one write
head are loaded per cycle, each by its own arbiter round robin over the slices whose head register
is free, so a read waits at most three loads behind other slices. The next head is loaded once
the slice pops the current one.

Responses
---------

Write responses from the slices are taken in the cycle in which they arrive, from all four at once.
Read responses are taken one per cycle, round robin over the slices, and written into the return
buffer. Each entry of an order engine records its ID and the entry accepted just before it with that
ID. An entry is ready when its response is in and its predecessor has gone, and the engine picks
ready entries round robin. R and B therefore keep per-ID order and are served round robin across
IDs, and the beats of one burst are never interleaved with other beats. R sustains at most two beats
in three cycles, because a beat is issued only when the output buffer has room for it and for the
beat still being read from the return buffer. B sustains one response per cycle.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Path
     - Minimum cycles
   * - AR handshake to the slice head valid
     - 2
   * - W handshake to the slice head valid
     - 3
   * - Slice pop to the next head valid, read
     - 2
   * - Slice pop to the next head valid, write
     - 3
   * - Read response taken to ``r_valid_o``
     - 4
   * - Write response taken to ``b_valid_o``
     - 3


Region unit
===========

The region unit is ``chc_home_region`` with one walk engine, ``chc_home_region_walk``, per slice.
The owner table holds 1,024 owners of 3 bits in flops, reset to the home. It answers the four
lookup ports of the slices combinationally and one owner word of eight regions for the
registers. The host port has no lookup port, because the decide stage of the slice checks the
owner for host accesses as it does for device requests.

Region messages
---------------

The unit takes region messages from the links round robin, one per cycle. A link is ready only when
it is granted, the queue has room, the init walk has ended and its device is active and not masked.
The queue holds four messages in arrival order, and beside each entry the sending device and a valid
flag. The flag clears when that device goes down, and the entry is then dropped at the head, even if
the device is up again by then. Only bits [9:0] of the message address are used. An opcode other
than RegionClaim is handled as a release, and an assertion flags it.

A message at the head takes two cycles. The owner of its region is read in the first, and the
message is decided in the second. An owner naming a device that has gone down counts as the home.
The RegionAck register of the device is set at the end of the decision cycle, and RegionAck is
offered to the link from the next cycle. A refusal is reported on ``err_o`` in that cycle with the
base address of the region, whose bits [20:0] are zero. Each device has one RegionAck register,
which is cleared when the device goes down. A message waits at the head while the RegionAck of its
device has not been granted.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Message
     - Owner
     - Decision
   * - RegionClaim
     - home
     - The owner table is written with the requester, and the claim walk follows (Walks, Claim
       walk).
   * - RegionClaim
     - requester
     - RegionAck without ``err``. There is no walk, and ``claim_valid_o`` stays low.
   * - RegionRelease
     - requester
     - The owner table is written with the home, RegionAck.
   * - Any other case
     -
     - RegionAck with ``err``, and the refusal is reported.


Registers
=========

The register block decodes the APB4 map of the interface specification and answers in the access
phase without wait states. The address is decoded and the read data registered in the setup
phase.

An error reported on an ``err_o`` in cycle *t* shows in ``ERR_STATUS``, ``ERR_FIRST``,
``ERR_ADDR_LO``, ``ERR_ADDR_HI``, ``IRQ_STATUS`` and ``irq_o`` from cycle *t* + 1. The error capture
takes the reports of the four links, the four slices and the region unit, and loads the first error
from the lowest source in a cycle. Event pulses are registered before they are added, so a counter
shows an event two cycles after the slice pulses it. Each counter adds up to four pulses per cycle,
or up to sixteen GO_ERR answers, and saturates. ``WALK_DONE`` is set when any bit of ``walk_busy_i`` falls. ``irq_o`` is registered
from the next value of ``IRQ_STATUS`` and the current ``IRQ_ENABLE``, and it therefore follows a
write of ``IRQ_ENABLE`` one cycle after the register.


RAMs
====

Each array goes through ``chc_ram_1r1w``. An array of at most 4,096 bits is built from flops. A
larger one is tiled from the platform's 1R1W register-file macros, chosen by depth:
``fakeregfile_32x46`` up to 32 words, ``fakeregfile_64x64`` up to 64 words, and
``fakeregfile_128x64`` above that.

.. list-table::
   :header-rows: 1
   :widths: 20 8 24 10 24 10

   * - Array
     - Count
     - ``SfSets`` = 2,048
     - Macros
     - ``SfSets`` = 64
     - Macros
   * - Filter rows
     - 4
     - 2,048 x 559, 16 x 9 of 128x64
     - 576
     - 64 x 639, 1 x 10 of 64x64
     - 40
   * - Transaction data with host strobes, even and odd halves
     - 8
     - 64 x 576, 1 x 9 of 64x64
     - 72
     - 64 x 576, 1 x 9 of 64x64
     - 72
   * - Host read return buffer
     - 1
     - 32 x 512, 1 x 12 of 32x46
     - 12
     - 32 x 512, 1 x 12 of 32x46
     - 12
   * - Host write data buffer, data and strobes
     - 1
     - 32 x 576, 1 x 13 of 32x46
     - 13
     - 32 x 576, 1 x 13 of 32x46
     - 13
   * - EDAT buffers
     - 4
     - 8 x 512, flops
     - 0
     - 8 x 512, flops
     - 0
   * - SRSP buffers
     - 4
     - 8 x 524, flops
     - 0
     - 8 x 524, flops
     - 0
   * - Total
     -
     -
     - 673
     -
     - 137

Synthesis of the full-size home maps 576 macros of 128x64, 72 of 64x64 and 25 of 32x46, 673
in all, as the table gives. The column for 64 sets follows from the same tiling rule, and at 16
sets each filter takes 15 macros of 32x46 for its 16 x 671 bits.

The EDAT and SRSP buffers of the links are flops outside the wrapper, because the four slices read
their heads in the same cycle. The SRSP buffer is therefore built from flops although its 4,192
bits exceed the limit. The owner table (3,072 bits), the REQ buffers and the transaction state
stay in flops. Other queues are sized by their units and follow the same rule.


Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Figure
     - How the design meets it
   * - Four instances streaming, 0.45 lines per cycle each, every victim dirty
     - Each slice sees 0.45 requests and 0.45 evictions per cycle against one S0 slot per cycle.
       Walk steps get one slot in eight while traffic competes, and a walk slows a full stream
       by up to an eighth while it lasts.
   * - Intake per device and slice
     - 0.225 messages per cycle against one every three cycles.
   * - Memory port
     - 0.45 reads and 0.45 writes per cycle per slice, on separate AR and AW channels.
   * - Transactions
     - 0.9 per cycle per slice, each living about one memory round trip plus a few cycles of the
       slice (about 110 cycles within the 120-cycle round trip), give about 100 live
       transactions against 127 general entries.
   * - Data buffer
     - 0.9 writes and 0.9 reads per cycle per slice, about 0.45 on each port of each half.
   * - RSP per device link
     - 0.45 GO and 0.45 WbAck, 0.9 messages per cycle against one. FDAT carries 0.45.
   * - REQ and EDAT credit loops
     - A credit returns when its message enters a transaction, about 8 cycles after it left the
       device. 16 REQ credits carry up to 2 messages per cycle against 0.9, and 8 EDAT credits
       up to 1 against 0.45.
   * - Filter reach
     - 131,072 entries at 2,048 sets against the 65,536 lines that the four devices hold, because
       stencil sweeps alias heavily and a back-invalidation costs a device a live line.
   * - Snoop without conflict
     - The device's path of 12 cycles, from SNP in to SRSP out, is unchanged.
   * - Clock, slow corner
     - 333 MHz. The transaction search sits in S1 and the decide logic in S2, and the same-set
       hold keeps the decide logic out of the filter row bypass.


Reset
=====

All control registers are reset asynchronously by ``rst_ni``. RAM contents are not reset. The
filter rows are cleared by the init walk, and the data buffer and host buffers are written before
they are read.
