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
     - Receive registers, REQ and EDAT buffers split by slice, SRSP routing, credit returns, RSP
       and SNP send arbiters, credit counters toward the device, ``link_active`` handling
   * - Host port
     - ``chc_home_host``
     - AXI4 slave, burst checks, read return and write data buffers, per-slice operation queues,
       per-ID response order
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
when ``link_active_i`` falls.

Region messages leave the link on ``region_valid_o`` with valid and ready, and the transfer
returns a REQ credit. RegionAck comes back as RSP source 4, never with data.

Snoop responses
---------------

SRSP messages pass to the slice named by tag bits [8:7] with valid and ready, and each transfer
returns an SRSP credit. The slice takes each SRSP within a bounded time, at least one per cycle
over its four links. An SRSP whose transaction has no snoop outstanding to that device is dropped
by the slice and reported as ``ErrSrspUnexpected``.

Responses and snoops to the links
---------------------------------

A slice offers one response at a time (``rsp_valid_o``, ``rsp_o`` with device, message and a
data flag, and ``rsp_data_o``) and holds it stable until the grant. In the grant cycle the link
takes it into its output registers, and the RSP leaves in the next cycle, with its FDAT beat in
the same cycle when the data flag is set. Each link grants one source per cycle, round-robin over
the four slices and the region unit, and only with an RSP credit and, for data, an FDAT credit.

A slice offers one snoop at a time with a mask of devices. Each link named in the mask competes,
link *d* grants one slice per cycle round-robin while it holds an SNP credit, and the slice clears
bit *d* of the mask after that grant. The message is stable while valid. While a link is inactive
it grants each offer at once and drops it, and a slice does not wait on a device that is down.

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
returns in the same cycle from its flops. A line outside the window returns the home.

Walks
-----

The region unit sends walk steps to each slice with valid and ready, one step in flight per
slice. The slice gives walk steps a fixed share of its intake, at least one cycle in eight while
a step waits. Each accepted step is answered by one ``walk_done_o`` pulse from S2 or later, with
``walk_more_o`` when the set must be visited again.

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
init walk ends, and stays high until the directory walk of *d* has ended. While it is high, a slice
treats the presence bits of *d* as clear in S2, answers as RspI at once each snoop to *d*,
outstanding or new, and discards the transactions requested by *d*. Such a transaction still
collects its snoops to others and writes their data to memory, sends nothing to *d*, and ends
without its GO or WbAck. On the fall the region unit returns the regions of *d* to the home and
abandons a claim or release of *d* in progress, whose RegionAck is dropped.

``dev_ready_o[d]`` is high when the init walk has ended, ``active_o[d]`` is high and the walk of
*d* has ended. The link returns its full initial credits, one pulse per cycle per channel, when
``credits_enable_i`` rises, and none while it is low. Its counters of the device's RSP, FDAT and
SNP credits are zero while inactive and then count the device's returns.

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
     - A GO_ERR was decided.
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

Each unit reports at most one error per cycle on ``err_o`` (``home_err_t`` with valid, cause,
device and the byte address of the line, or of the region for region messages). A unit with two
errors in one cycle reports the second in a later cycle. The links report reserved opcodes, orphan
EDAT beats and DirtyEvicts without data. The slices report unexpected SRSPs, requests from a device
already present, and memory errors. The region unit reports refused region messages.


Slice
=====

Each slice takes one operation per cycle. Operations are new device requests and evictions, host
operations, woken waiters and walk steps. Snoop responses and memory responses do not use the
pipeline and go straight to their transaction.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - Intake arbitration, filter row read address
   * - S1
     - Filter row returns, bypass of the rows written in the previous two cycles, same-set hold,
       transaction search by line, locked-way mask of the set, owner lookup
   * - S2
     - Decide: filter hit and state, owner, rule for the operation, transaction allocation or
       chaining, victim choice, filter row write with the new state and pseudo-LRU, snoop and
       memory requests, intake pop

Intake
------

S0 takes a woken waiter first, then a walk step when its share is due, then new device messages and
host operations in round-robin order. The slice keeps at most one message of each intake in its
pipeline. A device intake therefore sends at most one message every three cycles. A message that
cannot be placed in S2 is not popped and is offered again from its intake.

Bypasses and the same-set hold
------------------------------

Because a RAM read of the word written in the same cycle is undefined, S1 replaces the filter row
read from the RAM with the row from the write registers when the same set was written in either of
the previous two cycles. An operation in S1 whose set equals the set in S2 is held for one cycle and
then takes the row from the write register, as in the device banks, which keeps the decide logic out
of the bypass path.

The transaction search runs in S1 and is corrected in S2 for an allocation made by the operation one
cycle ahead. The S1 search skips a transaction that ends in that cycle, and S2 treats a predecessor
that ends in its own cycle as absent and decides the operation directly. An operation is therefore
never chained behind a transaction that has already ended.

Snoop filter
------------

A filter row holds the 16 ways of one set and the set's 15 pseudo-LRU bits. A way holds a valid bit,
the tag, four presence bits and the exclusive bit. The set index and the tag come from the published
index function of the interface specification (Addresses). The tag has 40 - log2 (``SfSets``) bits,
and a row has 16 x (46 - log2(``SfSets``)) + 15 bits, which is 575 at 2,048 sets and 655 at 64 sets.

S2 writes the row of each operation that changes a way, with the new pseudo-LRU state. A request
that misses in a full set takes the victim way by pseudo-LRU among the ways that no transaction
locks, gives it to the new line at once and starts a back-invalidation of the old line. Because
the line is locked, the filter state of a request is written in its own S2, and a later failure
(a memory read error) writes the correction through the pipeline.

Transactions
------------

Each slice holds 128 transactions in flops, each with one 512-bit entry of the data buffer. An
entry holds the line, the kind (device read shared or own, dirty or clean eviction, host read or
write, back-invalidation, recall), the requester and its tag or host index, the filter way it
locks, the mask of snoops still outstanding, data and send flags, its outstanding memory read and
write, and the waiter link. A transaction locks its line from its S2 until it ends.

A transaction ends when its last message has left the link output register and all memory reads and
writes it issued have their responses. Because the index is the memory ID and AXI4 orders nothing
across IDs, the line stays locked until the write response, and a later read of the line cannot pass
the write. GO and WbAck can leave earlier (WbAck once the write is accepted on AW and W). A snoop
for the line cannot pass a GO of the transaction, because the next transaction starts only after the
GO has left.

A GO and its FDAT beat are offered together once all snoops are answered and the data is in the
buffer. The data is read from the buffer into the response register before the offer, so that it
is stable until the grant.

Chaining and wake-up
--------------------

A request that finds its line locked is allocated an entry as a waiter behind the youngest
transaction of that line, which records it as its successor. The waiter's eviction or host data is
written into its buffer entry at once, and a chained DirtyEvict frees its EDAT buffer and credit on
entry. When a transaction ends it wakes its successor, which re-enters S0 ahead of new requests and
is decided in its own S2 against the filter and owner of that cycle. A woken waiter that cannot be
placed keeps its entry and is tried again. Requests on one line are therefore served in arrival
order, and a chain always ends at a transaction that is not waiting.

Reserved entry
--------------

Entry 127 is taken only by back-invalidations. A request that needs a back-invalidation needs two
entries, its own and one for the back-invalidation, which takes any free entry and entry 127 when
no other is free. A new request is placed only when both are available. A woken waiter already has
its own entry and needs only the second. A back-invalidation never waits behind another
transaction, because its victim way is one that no transaction locks. It therefore progresses and
frees its entry, and a waiter that wakes into a table full of waiters gets its back-invalidation
in the end.

Snoops and memory
-----------------

A transaction offers its snoop with the mask of devices from S2. Snoops to a masked device count
as answered RspI at once. Each SRSP clears its device from the outstanding mask, and data from
the exclusive holder is written into the buffer entry, merged under the host strobes for a host
write.

The memory master issues the transaction's read on AR and its write on AW and W with the
transaction index as ID, and routes R and B back to the entry by ID. A read error completes the
request with GO_ERR or SLVERR, and a write error is reported and the data is lost.

Data buffer
-----------

At the four-stream target each slice takes in 0.45 memory read lines and 0.45 eviction lines per
cycle and sends out 0.45 FDAT lines and 0.45 memory write lines per cycle. That is 0.9 writes and
0.9 reads per cycle, beside snoop data, host data and host read returns. One 1R1W RAM would run
both ports near 90%, with no room for bursts.

The buffer is therefore split by entry parity into two RAMs of 64 x 512, each with one read and
one write port. The free-entry pick alternates between the halves when both have a free entry, so
a stream spreads evenly and each port carries about 0.45 lines per cycle. In each cycle each RAM
takes at most one write and one read. A write that loses the port of its half waits in its input
register, and the S2 write (eviction or host data) goes first because its message leaves the
intake in that cycle. Reads for FDAT, memory writes and host returns that meet on one half take
turns.


Walks
=====

Init walk
---------

After reset each slice writes all filter rows empty, one set per cycle from set 0, and raises
``init_done_o`` after the last write. It takes nothing from its intakes before. The home's init
done is the AND of the four slices, and until it rises the host port accepts nothing, no credit
is returned and all devices are masked.

Claim walk
----------

A claim changes the owner table in the cycle in which the region unit takes it from its queue.
From then on, S2 of all slices sees the region as owned by the claiming device, also for woken
waiters, which decide in their own S2. After four cycles the region unit sends one claim step per
set to each slice, the slices in parallel, and repeats a set while the slice answers more. A line
locked by a transaction decided before the claim is therefore recalled after that transaction
ends. When all sets are clean and no slice reports a live transaction of the region, RegionAck is
sent.

Directory walk
--------------

When a device's link falls, the region unit sends one device step per set to each slice for that
device. A step clears the device in all ways of the set, and one step can clear several devices.
The walk ends after the last set of all slices, and the device's mask and ``LINK_STATE.WALK``
fall then.


Device link
===========

The link registers all channels on both sides. The REQ buffers are split by slice to keep a slice
that cannot take a message from blocking the device's messages to the other slices. The EDAT buffer
holds eight beats and pairs each with its DirtyEvict. The orphan and missing-data checks and the
reserved opcode check act on the input registers. SRSP messages are routed to their slice by tag.

The RSP and SNP arbiters grant one source per cycle each, round-robin, and only with the credits
that the message needs. The credits owed to the device are held as counts per channel and leave at
one pulse per cycle, and the initial credits are loaded into these counts when ``credits_enable_i``
rises. While inactive, the link drops all messages and credit pulses from the device and grants and
drops all offers toward it.


Host port
=========

The port checks ``len`` and ``size`` at AR and AW and answers a transfer that breaks them itself,
without a slice operation. Each accepted read takes one of 32 slots of the read return buffer and
each write one of 32 entries of the write data buffer, named by ``host_idx_t``. Operations go to
the queue of their slice in acceptance order, with the write first in a same-cycle tie. Responses
from the slices fill their slot or entry, and R and B leave per ID in acceptance order and in
round-robin order across IDs. The port has no owner lookup, and a slice refuses an access to a
device-owned line with an error response.


Region unit
===========

The owner table holds 1,024 owners of 3 bits in flops, reset to the home. It answers one lookup
per slice per cycle combinationally and one owner word of eight regions for the registers. Region
messages from the four links enter a four-entry queue and are handled one at a time. The unit
runs the claim walk of the message at the head, the directory walks of devices that went down,
and the device masks and ready flags.


Registers
=========

The register block decodes the APB4 map of the interface specification and answers in the access
phase without wait states. Each counter adds the pulses of its event from the four slices in a
cycle, up to four, and saturates. The error capture takes the ``err_o`` reports of the four links,
the four slices and the region unit, sets the sticky bits, and loads the first error from the
lowest source in a cycle. ``irq_o`` is registered from ``IRQ_STATUS`` and ``IRQ_ENABLE``.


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
     - 2,048 x 575, 16 x 9 of 128x64
     - 576
     - 64 x 655, 1 x 11 of 64x64
     - 44
   * - Transaction data, even and odd halves
     - 8
     - 64 x 512, 1 x 8 of 64x64
     - 64
     - 64 x 512, 1 x 8 of 64x64
     - 64
   * - Host read return buffer
     - 1
     - 32 x 512, 1 x 12 of 32x46
     - 12
     - 32 x 512, 1 x 12 of 32x46
     - 12
   * - Host write data buffer
     - 1
     - 32 x 512, 1 x 12 of 32x46
     - 12
     - 32 x 512, 1 x 12 of 32x46
     - 12
   * - EDAT buffers
     - 4
     - 8 x 512, flops
     - 0
     - 8 x 512, flops
     - 0
   * - Total
     -
     -
     - 664
     -
     - 132

The owner table (3,072 bits) and the transaction state stay in flops. Other queues are sized by
their units and follow the same rule.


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
