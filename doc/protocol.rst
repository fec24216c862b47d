=====================
Chiclayo-DCC protocol
=====================

Chiclayo-DCC keeps coherence with the host through a home-snoop protocol. The host's home agent
owns the directory of all lines outside the device-owned regions. A device asks the home for a
line, the home snoops the other holders and grants the line, and the device later posts its
eviction, which the home acknowledges. Four device instances and one host agent share the home.
The host agent caches lines like a device and reaches memory through the home. Message formats,
encodings and credits are given in the interface specification.


Messages
========

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Message
     - Channel
     - Use
   * - RdShared
     - REQ
     - Read miss. Answered by GO with GrantE when no other agent holds the line, and by GO with
       GrantS otherwise, after the other holders are downgraded by SnpData. An M holder's data
       is then written to memory.
   * - RdOwn
     - REQ
     - Write miss, or write to an S line. Answered by GO with GrantE after all other holders are
       invalidated by SnpInv. A RdOwn from a device that the directory holds as sharer is legal.
   * - DirtyEvict
     - REQ, EDAT
     - Eviction of an M line, sent with its data in the same cycle. Answered by WbAck.
   * - CleanEvict
     - REQ
     - Eviction of an E or S line. Answered by WbAck.
   * - RegionClaim, RegionRelease
     - REQ
     - Sent by a flip that moves a region to or from the sending device. Answered by RegionAck.
   * - GO
     - RSP
     - Grant of a line in S or E, followed by one FDAT beat that can arrive before or after it.
   * - GO_ERR
     - RSP
     - Refusal of a line request. It has no data beat.
   * - WbAck
     - RSP
     - Acknowledgment of an eviction. The table entry retires.
   * - RegionAck
     - RSP
     - Answer to a region message, with ``err`` set on a refusal. After a refusal the device
       keeps its owner table as it was.
   * - SnpInv
     - SNP
     - Invalidate. A dirty holder returns its data. The home also sends it to back-invalidate a
       line that leaves its snoop filter and to recall the lines of a claimed region.
   * - SnpData
     - SNP
     - Downgrade to S. A dirty holder returns its data.
   * - SnpProbe
     - SNP
     - Non-invalidating read used by the host agent. It is sent only to the device that the
       directory holds as owner. The holder keeps its state and returns its data if the line is
       dirty.
   * - RspI, RspS, RspV
     - SRSP
     - The line is now invalid, shared, or unchanged (RspV answers SnpProbe).


Device line states
==================

Each way of a device holds one of five states and a local bit.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - State
     - Meaning
   * - I
     - Invalid.
   * - S
     - Clean, other agents can hold copies.
   * - E
     - Clean, no other agent holds a copy.
   * - M
     - Dirty, no other agent holds a copy.
   * - P
     - Reserved for a fill. The way holds the new tag, and write bytes that arrive before the
       fill are merged into it.

The local bit is set at fill from the destination of the tracker. It says that the line belongs
to a region owned by this instance, so it was read from HBM and its eviction goes to HBM. A local
line is not snooped and takes only E or M.


Transitions
===========

.. list-table::
   :header-rows: 1
   :widths: 12 38 12 38

   * - From
     - Event
     - To
     - Message sent
   * - I
     - read or write miss
     - P
     - RdShared for a read, RdOwn for a write, or an HBM read for a local line
   * - S
     - write hit
     - P
     - RdOwn, and the write is merged into the way
   * - E
     - write hit
     - M
     - none
   * - S, E, M
     - read hit, or write hit on M
     - unchanged
     - none
   * - P
     - fill with GrantE or HBM data, no bytes merged
     - E
     - none
   * - P
     - fill with GrantE or HBM data, bytes merged
     - M
     - none
   * - P
     - fill with GrantS, no bytes merged
     - S
     - none
   * - P
     - fill with GrantS, bytes merged
     - P
     - RdOwn again, so a merged write is never published under S
   * - P
     - GO_ERR or HBM read error
     - I
     - none, and the waiting requests complete with SLVERR
   * - M, home line
     - chosen as victim, or flushed by a flip
     - I
     - DirtyEvict with data
   * - E or S, home line
     - chosen as victim, or flushed
     - I
     - CleanEvict
   * - M, local line
     - chosen as victim, or flushed
     - I
     - HBM write
   * - E, local line
     - chosen as victim, or flushed
     - I
     - none, the line is dropped
   * - M
     - SnpInv, SnpData, SnpProbe
     - I, S, M
     - RspI, RspS or RspV, each with data
   * - E
     - SnpInv, SnpData, SnpProbe
     - I, S, E
     - RspI, RspS or RspV, without data
   * - S
     - SnpInv, SnpData, SnpProbe
     - I, S, S
     - RspI, RspS or RspV, without data
   * - I
     - any snoop
     - I
     - RspI

A victim way becomes P for the new line in the same step in which the old line leaves it. Each
eviction passes through the ordering table, where it stays until WbAck or the HBM write response.
A write to an E line makes it M without a message.


Home rules
==========

The home obeys the rules below, and the behavioral home of the testbench implements them.

1. The home handles one transaction per line at a time.
2. The home never sends a snoop for a line to a device ahead of a GO for that line that it has
   already sent to the same device. The link keeps RSP and SNP in send order, and the device
   applies an RSP before a SNP that arrives in the same cycle.
3. Data for a GO is sent without waiting on anything else.
4. SRSP and EDAT are accepted within a bounded time. The home holds a response buffer for each
   snoop that it sends.
5. A DirtyEvict or CleanEvict from a device that the directory does not hold as owner (or, for a
   CleanEvict, as sharer) is stale. It is acknowledged and its data is dropped.
6. Snoop data from a device that the directory holds as owner is written to memory.
7. REQ and EDAT buffers are freed when the home takes the message into its own tracking, not when
   it answers, and the home advertises at least 16 REQ, 8 EDAT and 8 SRSP credits. The home's
   tracking can be full, and its credit returns then wait. No home transaction waits on a REQ or
   EDAT message, so a full tracking slows a device's requests but never blocks a transaction.
8. On RegionClaim the home recalls all copies of the region's lines from the other agents with
   SnpInv, writes dirty data to HBM, records the region as owned by the claiming device and
   answers RegionAck. A claim from the device that already owns the region is answered RegionAck
   without ``err``.
   On RegionRelease from the owning device it records the region as its own and answers
   RegionAck. A claim of a region owned by another device, or a release by a device that does not
   own the region, is answered RegionAck with ``err`` set and changes nothing. The home answers
   GO_ERR to a RdShared or RdOwn from any device for a line of a device-owned region, and it
   refuses such accesses from its own agents.
9. When the ``link_active_o`` of a device falls, the home drops all messages in flight to that
   device. It discards each request, eviction and response received from the device and not yet
   answered, together with their pending credit returns. Snoops that such a request has already
   sent to other agents are still collected, and their data is written to memory under rule 6,
   but no GO is sent. It answers its own pending snoops to the device as RspI, removes the device
   from the directory, takes back all regions that the device owned and sets its credit counters
   toward the device to zero. It returns its full initial credits once ``link_active_o`` rises
   again. Dirty data that the device held is lost.


Snoop conflicts
===============

A snoop for a region owned by an instance is answered RspI without a lookup. Any other snoop
enters its bank and is resolved in the decide stage by the first row of the table below that
matches. A rejected snoop stays in its snoop queue entry and is retried, and its SNP credit is
returned only when it is answered. Snoops to one line are answered in the order in which they
arrive.

.. list-table::
   :header-rows: 1
   :widths: 22 22 10 46

   * - Table entry
     - Tracker
     - Way
     - Response and action
   * - dirty, data not yet in
     - any
     - any
     - reject and retry
   * - dirty, not snooped
     - any
     - any
     - SnpInv and SnpData get RspI with data and mark the entry snooped. SnpProbe gets RspV with
       data.
   * - clean, or snooped
     - any
     - any
     - RspI
   * - none
     - GO received, fill not done
     - P
     - reject, retry after the fill
   * - none
     - no GO yet
     - P
     - RspI
   * - none
     - none
     - M
     - SnpInv gets RspI with data and the way goes to I. SnpData gets RspS with data and the way
       goes to S. SnpProbe gets RspV with data.
   * - none
     - none
     - E or S
     - SnpInv gets RspI and the way goes to I. SnpData gets RspS and the way goes to S. SnpProbe
       gets RspV.
   * - none
     - none
     - I
     - RspI

A snooped entry still sends its DirtyEvict, and the home drops it as stale under rule 5. The
decide stage is atomic for a line, so a snoop in the cycle in which its line moves into the table
sees either the way before the eviction or the entry after it, and in the second case it is
retried until the victim data has reached the table.


Why no cycle of waits can form
==============================

Messages from the home are always sunk, because an RSP is applied in one cycle, fill data has
buffer space reserved when its tracker was allocated, and snoops are bounded by the SNP credits
and wait in their own queue entries rather than in a bank. A snoop needs a bank slot, which has
the top priority, and an SRSP credit, which the home returns without condition under rule 4. A
rejected snoop waits on a fill whose GO has arrived or on victim data that a victim register
writes into the table within four cycles. That fill needs its data beat, which the home sends
without condition under rule 3, a bank slot, which fills share with snoops by alternation, and
one response queue place, which drains into read slots and write-burst entries reserved at issue
and so does not wait on the cluster master. Trackers retire on fills, and table entries retire on
WbAck or on the HBM write response, which the home and the HBM controller give without waiting on
the device. Cluster operations wait on trackers and table entries but hold nothing that those
need, because a rejected write waits in the write park and a rejected read in the read park,
outside the stages that fills and snoops use. REQ credits, which the home frees on receipt under rule 7, are never needed to answer
a snoop or to finish a fill. Each wait therefore ends at the home or the HBM controller, neither
of which waits on the device.


Reset of one instance
=====================

A reset of one instance discards everything that the instance holds, and ``link_active_o`` falls
with it. The home then applies rule 9, so no message from before the reset reaches a tracker or
table entry of the instance after it, and the instance holds no region. Other instances go on
with the lines and regions they hold. While ``link_active_o`` is low the instance drops all
messages that arrive. Once its init walk ends and ``link_active_o`` rises, both sides start from
zero credits and exchange their full initial credits. The owner table of the reset instance
starts with all regions owned by the home, and under rule 8 the home refuses its requests for
lines of a region that another instance owns. The ports during and after the reset are described
in the interface specification.


The home agent
==============

The home agent ``chc_home`` follows rules 1 to 9 with rule 7 as given above. Its ports,
registers and ordering are given in the home agent interface specification, and its units in the
home agent microarchitecture. The device keeps its size, its ports and its rules.

Snoop tag
---------

The home snoop tag has 9 bits. ``chc_home`` puts the slice in bits [8:7] and the index of the
transaction in bits [6:0]. The device only stores the tag and returns it in the SRSP. The split is
the home's own.

Back-invalidation and recall
----------------------------

The snoop filter of ``chc_home`` is inclusive and has a fixed size. When a request needs a way
in a full filter set, the home takes the way of a line that no transaction holds and
back-invalidates that line. It sends SnpInv to every device that holds the line and writes dirty
data to memory. A RegionClaim recalls the lines of its region in the same way. The device sees an
ordinary SnpInv, which can find the line in any state, in its ordering table or absent, and
answers it by the snoop rules above. A DirtyEvict that crosses the SnpInv is stale under rule 5.
A back-invalidation costs the device a line that it may miss on again, but it changes no rule.

Host accesses
-------------

Two homes are legal as the device sees them. The behavioral home of the testbench models a
caching host agent, which holds lines like a device. ``chc_home`` instead serves host agents
I/O-coherently through an AXI4 slave and keeps no host copies. A host read of a line that a device
holds exclusive sends SnpProbe to that device, and a host write sends SnpInv to every device that
holds the line before memory is written. Either home sends SnpProbe only to the owner and
SnpInv to every holder, and the device handles both alike.

Rule 9 in ``chc_home``
----------------------

From the fall of a device's ``link_active_o`` until the home has removed the device from every
filter set, ``chc_home`` treats the device as holding nothing and answers every snoop to it as
RspI at once. A line that the reset device held therefore never waits for that device's reset to
end. The home returns its credits only after the removal, so a request from the device never meets
its old directory state.

Why no cycle of waits can form at the home
------------------------------------------

A transaction of ``chc_home`` waits only on snoop responses, memory responses, send credits toward a
device, the transaction ahead of it on its line, and a free entry. A device answers every snoop in a
bounded time, because inside the device a snoop waits only on a fill whose GO and data the home has
already sent, or on a victim register. A device whose link is down counts as having answered. Memory
answers without condition. A device returns RSP and FDAT credits when it applies the message, and
SNP credits when it answers. Each slice sends to each device through an answer lane and a snoop
lane of that device alone, so a message that waits for a credit holds back only messages to the
same device, which need the same credit. The link grants a GO only when both its RSP and FDAT
credits are there, so a grant never holds one credit while it waits for the other, and GOs pass a
waiting WbAck at most three times, so no answer waits forever behind the others. The requests on
one line wait in arrival order behind a transaction that itself waits only on the items above. Entries are held only by transactions that progress, and
a back-invalidation always gets an entry, because one entry per slice is kept for it even when
waiters fill the table. No transaction waits for a REQ or EDAT message to arrive, so credits held
back under rule 7 never stop one. The host port reserves read return space when it accepts a read,
and a host that holds R back therefore holds nothing that a slice needs. Walk steps get a fixed
share of each slice and therefore end, and a claim walk waits only on locked ways, whose
transactions progress. At a change of region owner, the device's own HBM writes have their responses
before its RegionRelease, and the recall writes of the home have theirs before RegionAck, so neither
side reads HBM ahead of the other's last write.


Model checking
==============

Two Murphi models check the protocol. ``make model`` translates each with rumur, compiles the
verifier with ``-O2 -mcx16`` and runs it with three threads. The target fails when rumur is
missing, when a model reports an error, a deadlock or a cover point that is never reached, and
when a check does not end within five minutes. It is not part of CI.

Both models check the properties below.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Property
     - Protocol model
     - Pipeline model
   * - Single writer or many readers
     - No two instances hold the line in E or M, and no instance holds it in S beside a writer.
       A device that holds a home line is in the directory.
     - The bank holds no copy of a line when another agent's write is performed. A way that
       holds a line is in the directory.
   * - Data
     - Every valid copy, read hit, fill, probe answer and host read has the last value written.
     - Read hits, fills, victims, snoop answers and evictions carry the last value written, and a
       write merged into a P way is not lost.
   * - Order
     - No request leaves while its line has a table entry.
     - No request leaves while its line has a table entry.
   * - Deadlock
     - From every reachable state, all trackers, table entries, flips and messages can drain.
     - From every reachable state, the replay queue, the snoop, the trackers and the table can
       drain. The stages and the victim register empty by themselves.
   * - Unexpected messages
     - A GO, GO_ERR, fill beat, WbAck or RegionAck that the instance does not expect, and a snoop
       response or line request that the home does not expect, are errors.
     - Not modeled, because the home is part of the environment.

Protocol model
--------------

The protocol model (``model/protocol.m``) holds two instances and the home, with one line in one
region and a line of one byte that takes two values. Each instance has one way, one tracker and
one table entry for the line, an owner table, a flip sequencer, one REQ and one EDAT credit and a
single SRSP output register. The RSP and SNP messages to an instance share a queue of two places,
in which an RSP can pass a waiting snoop but never an older RSP. The home keeps the directory,
memory and one transaction per line, and it follows rules 1 to 9. Cluster reads and writes,
evictions, flips to any owner and one reset of either instance can happen in any state. The host
agent caches nothing. It reads with SnpProbe, writes with SnpInv, and is refused while an
instance owns the region.

The model leaves out the items below.

* The bank pipeline. An instance handles each message in one atomic step.
* Secondary requests. A read waits while its line has a tracker, and a write merges into it.
* Conflicts between lines. With one line, a victim is evicted at any time rather than chosen.
* The cluster and HBM ports. An HBM read or write is one atomic step.
* The third and fourth instances, a caching host agent, and credit counts above one.

Pipeline model
--------------

The pipeline model (``model/pipeline.m``) holds one bank, cycle by cycle from S1 to S4, with two
trackers, two table entries, one victim register, a replay queue of two places and secondary
lists of two requests. The bank has one set of two ways, so every operation meets the same-set
hold, and three lines, so that victims are evicted. The model contains the S3 bypasses of the
rows written by S4 in the same and the previous cycle, the replay of rejected cluster operations,
the reject and retry of snoops, the data-in flag, and the rule that an entry or tracker retiring
in a cycle does not match in that cycle's S2. The home grants any issued request and acknowledges
any eviction at any time, and another agent reads or writes a line through a snoop. The victim
way is a free choice.

The model leaves out the items below.

* The other three banks, their searches and the one-offer-per-cycle fill arbitration.
* S0. Arbitration places an operation straight into S1, which shortens the path of every
  operation by one cycle and leaves the same-set hold as it is.
* The response queue, which is taken to have room always.
* The four-cycle sit-out of a rejected snoop, so a snoop can be offered again at once.
* The round robin of four victim registers. The register of the bank writes the table in the
  cycle after S4.
* The tag RAM and its bypass. S2 reads the tag row as the last decide stage left it, which the
  same-set hold and the tag bypass provide in the design.
* Local lines, the HBM master, flush and init steps, and byte masks (a line is one byte).
* The two parks, the split of the bank input into reads and writes, and the port's line order
  stage. A rejected read or write waits in one replay queue, so the model keeps reads and writes
  of one line in order, which the design does only for writes and for the reads of one ID.

Runs with these limits alone did not end within five minutes, so the model was cut down further:

* At most one cluster operation is in the bank at a time, from S1 to S4 or in the replay queue.
* Other agents make one access in a run, a write (SnpInv) or a read (SnpData), and no new cluster
  operation enters while that snoop is pending.
* The home gives GrantS only to a RdShared that a write has joined. Other S lines come from
  SnpData.
* When two fills are ready, the same tracker always goes first.

The model therefore does not check two cluster operations in the pipeline at once, and with them
the order of cluster operations to one line (the model keeps that check, but it cannot fail with
one operation), a full replay queue, SnpProbe (which the protocol model covers), a second snoop,
or a fill in S without a merged write.

Results
-------

The figures below were measured by ``make model`` with three threads on a shared machine. The
whole target, with translation and compilation, took 4 minutes 34 seconds.

.. list-table::
   :header-rows: 1
   :widths: 22 18 18 14 28

   * - Model
     - States
     - Rules fired
     - Check time
     - Result
   * - Protocol model
     - 1,699,004
     - 10,463,596
     - 84 s
     - No error, every cover point reached
   * - Pipeline model
     - 1,138,798
     - 3,948,458
     - 96 s
     - No error, every cover point reached

Decisions
---------

Writing the models required the decisions below, which the specification did not state. Each is
now stated where it belongs.

* The home recalls the copies of a claimed region with SnpInv (rule 8).
* A claim from the device that already owns the region is answered RegionAck without ``err``
  (rule 8).
* The home sends SnpProbe only to the device that the directory holds as owner (Messages).
* Snoops that a discarded request of a reset device has already sent are still collected, and
  their data is written to memory (rule 9).
* A rejected snoop does not hold back RSP messages that arrive after it (microarchitecture
  specification, Rejection).
* A replayed operation keeps its place in the model's replay queue until it completes. A park of
  the design gives up the place when the operation leaves and takes one again if S2 rejects it.
* The data-in flag of a table entry is registered, so S2 sees it in the cycle after the victim
  register writes the table (microarchitecture specification, Rejection).

Findings
--------

Neither model found a case that breaks a property, so no counterexample has become a directed
test. The decisions listed above are the only changes that the models brought to the
specification.

To show that the checks can fail, each model was also run on copies with one fault planted by
hand. These runs are not part of ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Model
     - Planted fault
     - Result
   * - Protocol
     - A fill with GrantS and merged bytes sets S instead of asking for RdOwn again.
     - Caught: fill returns a stale value.
   * - Protocol
     - The home snoops only the owner on RdOwn and leaves sharers alone.
     - Caught: single writer or many readers.
   * - Pipeline
     - S3 takes no bypass from the row written by S4 in the previous cycle.
     - Caught: fill merges a collided row.
   * - Pipeline
     - A miss to a line with a table entry does not wait for it.
     - Caught: request leaves while its line's writeback is pending.
   * - Pipeline
     - The victim register check ignores dirty victims in S3 and S4.
     - Not caught, because with one cluster operation in the bank no second victim can meet the
       first in S3 or S4. The bank testbench must cover this case.


Home models
===========

For the home agent, ``make model`` checks the message protocol with back-invalidation and host
accesses through the home, and a cycle-by-cycle model of one slice, for ownership, data, order
and deadlock.

The protocol model holds two instances and one of two homes, chosen by the start state, so that
one run checks both. The behavioral home keeps a directory of one line and a host agent that
caches the line. The filter home has two lines of one region that share one filter way, so a
request for one line back-invalidates the other. It writes the final filter state when it takes
a request and locks each line for one transaction at a time. Its host port reads with SnpProbe
to an exclusive holder and writes after SnpInv to every holder. Beyond what the device's model
leaves out, it leaves out the following:

* With the behavioral home, the host agent's probe read, and flips of a device to a region that
  another instance owns.
* With the filter home, ownership flips, claims, device resets, a second filter way, memory
  latency and memory errors. Each instance has one miss or one eviction at a time.
* A write to a line already in M. A line is one byte with two values, and a host write replaces
  the whole line.
* Arrival order at the filter home. Waiting requests are taken in any order.

The slice model holds one slice cycle by cycle from S0 to S2, with two instances, one filter set
of two ways, three lines that map to the set, and two ordinary transaction entries beside the
reserved one. As in the slice, a back-invalidation takes a free ordinary entry when there is one
and the reserved entry only when none is left, and nothing else takes the reserved entry. An
operation that reaches S2 after a back-invalidation has taken the last free entry is not placed
and waits until a transaction ends. The model has the intake priority, the S1 search and
locked-way mask that skip a transaction ending in that cycle, the same-set hold, chaining behind
the youngest transaction, back-invalidation, a transaction that ends only when its snoops, its
message and its memory responses are done, one claim walk and one falling link with presence
masked and pending snoops answered RspI. A request refused for the claimed region leaves the
filter as it was. The model leaves out the following:

* The filter RAM and its bypass, and the S2 correction of the search (the hold makes it
  unreachable with one set, which the model asserts).
* Other slices, link arbitration and credits, the host port, memory errors and region messages.
* Runs longer than three operations, one link fall and one claim. Each instance has one
  operation outstanding at a time.
* A full table met in any other way. S0 takes a new request or a claim step only while an
  ordinary entry is free for it and for each allocating operation in S1 and S2, while the slice
  finds a full table only in S2.
* The stall on a fully locked set, a woken waiter parking on a busy reserved entry, and the
  deadlock that the reserved entry prevents, which needs four operations. A new request that
  waits for a busy reserved entry is reached.

The figures below were measured with three threads on a machine shared with other jobs, whose
load average stood between 40 and 75 on eight cores. Under that load ``make model`` passed the
slice model, and it stopped the protocol model twice at the five-minute limit while the protocol
model proved liveness. The protocol model's figures come from a run of the same verifier without
the limit.

.. list-table::
   :header-rows: 1
   :widths: 22 18 18 14 28

   * - Model
     - States
     - Rules fired
     - Check time
     - Result
   * - Protocol model, both homes
     - 1,850,204
     - 9,905,910
     - 244 s
     - No error, every cover point reached
   * - Slice model
     - 1,136,779
     - 3,796,129
     - 162 s
     - No error, every cover point reached

Writing and running the models settled four points, which the home must follow. Snoop data from
the device that the filter held as exclusive is written to memory for RdOwn as well, and the
requester gets the line with GrantE. A DirtyEvict from a device held only as a sharer is stale,
so its data is dropped and its presence is cleared, while the other holders stay. A request
refused for a device-owned line leaves the filter as it was, so a sharer refused on RdOwn stays
present until the claim walk recalls the line, and after a memory read error the requester is not
recorded. Snoop data from the exclusive holder replaces the memory read, which the slice starts
only when no data came, and data from a sharer is ignored even while the read is out. The slice
unit tests ``model_rdown_owner_data``, ``model_stale_sharer_evict``, ``model_go_err_presence`` and
``model_snoop_data_wins`` check these points against the RTL.
