==========================
Chiclayo-DCC design review
==========================

The architecture was reviewed before design work by reading it against the requirements with
concrete cases worked step by step: operations that meet on one line, full queues, errors and
resets in mid-operation, and the budgets. Each fault below was fixed in the architecture before
the RTL was written. The last column names the runs of ``make test`` that cover it, as suite and test
name without the seed.


Findings
========

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A dirty victim enters the table in S2 of cycle t. A snoop to the same line reaches S2 in
       t+1 and is answered from the table data RAM before the victim register has written it, so
       the home receives the previous contents and then drops the real DirtyEvict as stale.
     - high
     - Each entry has a data-in flag. A snoop on a dirty entry without data is rejected and
       retried from its queue entry, and snoop reads take priority on the table read port.
     - Bank unit run ``bank.snoop_rules`` checks every rule row, a dirty entry without its data
       included. Top-level runs ``top.race_snoop_evict`` (SnpInv, SnpData and SnpProbe swept
       across the eviction's S2, each also arriving in that cycle) and ``top.race_snoop_burst``
       (four banks evicting in consecutive cycles, each victim snooped as it leaves).
   * - DR-2
     - A secondary write to a P way is in S4 at t+2 while the fill of that line reads the row at
       the same edge. The RAM returns the old row and the write is lost under M. A read two cycles
       behind a write hit gets stale data the same way.
     - high
     - A RAM read of the word written in the same cycle is undefined, and the RAM model returns X.
       The data array bypasses the row written by S4 and the row written one cycle earlier, and the
       other arrays follow the same rule.
     - Bank unit runs ``bank.gaps`` (same-line operations 0, 1 and 2 cycles apart) on RAM models
       that return X on a collision, and ``prims.ram`` for the collision itself. Top-level run
       ``top.race_write_fill_edge`` (a partial write joins its tracker in S2 two and three cycles
       before the fill's decide cycle, seen on the pipeline's own events. One cycle cannot occur,
       because a fill does not enter S0 while its set is in S1).
   * - DR-3
     - Forwarding the tag row to S1 straight from the decide logic of S2 puts the searches and the
       16-way compare in one path of about 3.3 ns against a 3.0 ns clock.
     - high
     - An S1 operation whose set equals that of S2 is held one cycle and takes the row from the
       write register.
     - Bank unit runs ``bank.same_set``. ``make synth`` times the full-size instance, whose written
       netlist meets 3.0 ns on every register-to-register path (worst slack +61.4 ps, +8.3 ps by
       the estimate after repair).
   * - DR-4
     - A fill answering five reads in bank 0 reaches S4 while hits from banks 1 to 3 reach S4 in
       the next cycles. Eight responses meet a bus of one per cycle with no queue, and a dropped
       response leaves its read slot empty, which hangs the ID.
     - high
     - Each bank has a response queue after S4, with a place reserved in S0 for each operation
       that will respond. The final form of the reservation is given under DR-18.
     - Bank unit run ``bank.secondaries`` (four secondary reads with the response bus stalled).
       Top-level run ``top.race_secondaries`` (four secondary reads while banks 1 to 3 hit every
       cycle, R ready 30% of cycles).
   * - DR-5
     - WbAck for entry k is applied in cycle c. A miss to its line searches the table in the same
       cycle, still sees k, and waits on it forever.
     - high
     - An entry or tracker that retires in a cycle does not match in that cycle's S2. An assertion
       checks that the entry a tracker waits on is valid and holds the same line.
     - Tracker and table unit runs ``trk.dr5``. Top-level run ``top.race_wback_miss`` (a miss
       decided in the cycle in which its line's WbAck is applied).
   * - DR-6
     - S2 must choose between a DirtyEvict, a CleanEvict, an HBM write and a silent drop, but the
       tag row does not say whether the line came from HBM or from the home, and a wrong guess
       loses the line.
     - medium
     - Each way carries a local bit, set at fill from the tracker's destination.
     - Top-level runs ``top.region_flip`` and ``top.reset_region_owner`` (lines of an owned
       region filled from and written back to HBM) and ``top.evict_stream`` (home lines).
   * - DR-7
     - All trackers are busy and the replay queue of bank 0 is full. A snoop to a line whose
       tracker has its GO but not its data must be rejected but has no place, so it is either
       dropped, which hangs the home, or held in S2, which keeps the fill out.
     - high
     - A rejected snoop stays in its snoop queue entry and retries, and its SNP credit returns only
       when it is answered. A new cluster operation enters S0 only while the replay queue has room
       for every cluster operation in S0 to S2.
     - Tracker and table unit runs ``trk.full`` (every tracker busy). Top-level run
       ``top.race_granted_snoop`` (all 64 trackers busy, snoops on trackers with their GO and no
       data).
   * - DR-8
     - With all trackers busy, a read of region R is rejected into the replay queue. A flip of R
       passes its drain step and walks the set, and the replayed read later fills the line from the
       old owner after the flip has taken effect.
     - high
     - The drain step waits until the read slots and write bursts that were busy at the block have
       their responses and the trackers of the region have retired.
     - Top-level run ``top.own_replay_flip`` starts a flip while reads and writes of the region
       wait for a tracker, with every tracker busy.
   * - DR-9
     - A flip of region R from the home to instance 0 flushes only instance 0. The host agent still
       holds a line of R in M, and instance 0 then reads stale data from HBM.
     - high
     - RegionClaim and RegionRelease are sent on REQ and answered by RegionAck. On a claim the home
       recalls all copies and writes dirty data to HBM. A change of ownership is a software
       sequence over all instances.
     - Top-level run ``top.region_flip`` (the host agent and another instance hold lines of the
       region in M when the claim is made).
   * - DR-10
     - One instance is reset in mid-traffic with five snoops outstanding. The home waits for their
       responses forever, then receives eight more credits, and stale GO, data and WbAck messages
       land on reused trackers. A flip started in the first cycle after reset walks tags that were
       never initialized.
     - high
     - ``link_active_o`` stays low through reset and the init walk, and the home drops the
       device's state when it falls (rule 9). The cluster master and the HBM port are reset with
       the instance. A flip waits for the init walk.
     - Top-level runs ``top.reset_one_instance`` (reset with snoops outstanding, then an access in
       the first cycle after it) and ``top.reset_region_owner`` (a flip started in the first cycle
       after reset waits for the init walk).
   * - DR-11
     - A stream of single-beat write misses holds each of 32 write-burst entries for about 138
       cycles, which limits it to 0.23 lines per cycle.
     - high
     - The port has 128 write-burst entries.
     - Top-level run ``top.stream_miss_write``.
   * - DR-12
     - If the home frees REQ buffers only when it answers, 8 REQ credits carry 0.06 messages per
       cycle against the 0.9 needed.
     - medium
     - The home frees REQ and EDAT buffers on receipt and advertises at least 16 REQ and 8 EDAT
       credits (rule 7).
     - Top-level runs ``top.stream_miss_read`` and ``top.stream_miss_write`` with the home at 16 REQ
       and 8 DAT credits.
   * - DR-13
     - A fill offered to bank 0 loses S0 to a snoop and enters a cycle late, together with a fill
       to bank 1. Both read the single-port fill buffer in the same cycle.
     - medium
     - A fill starts only in the cycle in which S0 of its bank takes it, the fill buffer is read
       off that grant, and at most one fill is offered per cycle.
     - Assertion ``OneFillBufferRead`` in ``chc_dcc`` and bank unit run ``bank.fill_snoop``.
       Top-level run ``top.race_fill_snoop`` (a snoop takes the slot of a ready fill of bank 0
       while a fill of bank 1 is ready).


Later reading
=============

A second reading of the plan, with the interface decisions in hand, found the five cases below.
Each is settled in the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-14
     - A flip blocks its region while a write burst to the region has issued only some of its
       beats. The drain step waits for the burst, whose remaining beats are held by the block, so
       the flip hangs.
     - high
     - Bursts accepted before the block issue all their beats. New bursts that touch the region
       are held at AR and AW.
     - Top-level run ``top.flip_bursts`` (a 4-beat write to the region with two beats sent when
       the flip starts, 16-beat writes and 64-beat reads to the region and to another region in
       flight, and new bursts to both regions during the flip).
   * - DR-15
     - The home refuses a RegionClaim, and the instance still records itself as the owner of the
       region.
     - high
     - On a RegionAck error the owner table is left unchanged and the flip ends with its error
       status.
     - Top-level run ``top.region_flip`` (a refused claim ends with the error status, the home
       keeps its owner, and the whole owner table of the refused instance reads the same over APB
       before and after).
   * - DR-16
     - After a reset an instance sees all regions as the home's and can take lines of a region
       that another instance owns.
     - high
     - The home answers GO_ERR to any device's line request in a device-owned region, and a
       refused claim or release changes nothing (rule 8). On reset the home takes back the
       regions of the reset instance (rule 9).
     - Top-level runs ``top.region_flip`` (an instance with an old owner table gets GO_ERR) and
       ``top.reset_region_owner`` (the home takes back the regions of a reset owner).
   * - DR-17
     - Answers to requests sent before a reset arrive after it and reach new trackers and table
       entries that reuse the same indices.
     - high
     - When ``link_active_o`` falls the home discards every request, eviction and response
       received from the device and not yet answered, with their credit returns, and returns its
       full initial credits only when ``link_active_o`` rises again (rule 9).
     - Top-level run ``top.reset_one_instance`` (reset with requests and evictions in flight,
       credits returned again after the walk).
   * - DR-18
     - A read joins a tracker after the tracker's fill has entered S0. The fill reserved places
       only for the reads already in its list, so the late read has no response queue place.
     - high
     - A fill's whole list shares one response queue entry, and a read that joins a tracker
       releases its own place in S2.
     - Bank unit runs ``bank.secondaries`` and ``bank.rsp_window`` (a fill offered while a read
       of its line is in S1, with one response queue place left). Assertions ``NoOverflow`` and
       ``EntriesReserved`` in ``chc_bank_rspq``.


Findings in the RTL
===================

The cases below were found in the RTL after the reviews above, and the specification was brought
in line with the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-19
     - A flip of region R matches lines on address bits [30:21] only. The walk evicts home lines
       outside the window whose bits [30:21] equal R, and the port holds their bursts and every
       burst that starts in the last 16 KiB of region R-1. A cluster stream that misses on such
       lines keeps trackers and table entries busy, so the drain and retire steps can wait as
       long as the stream lasts.
     - high
     - Every region match compares bits [47:21] with the window base and region, which the
       sequencer registers at the start. The port holds only bursts that start in R, because a
       legal burst does not cross a 4 KiB page. The tracker and table flags leave from flops.
     - Top-level run ``top.flip_window`` (accesses to both kinds of line complete during the flip
       and are not evicted, and ``FLIP_COUNT`` holds only the region's lines). Bank unit run
       ``bank.flush`` and tracker and table unit runs ``trk.random`` (lines of another window).
   * - DR-20
     - The home withholds WbAck, and bank 0's read misses fill the table. Four misses waiting
       for an entry fill the bank's replay queue, so the bank takes no new operation, hits
       included. The port judges only the head beat of its one read stream and one write stream
       by that beat's bank, so the waiting head miss also holds every later beat of banks 1 to 3.
       Hits of every bank wait until a WbAck arrives.
     - high
     - The bank has a read input queue and a write input queue with their own ready signals.
       Rejected reads wait in a read park of 128 places, one per read slot, and only writes in
       the replay queue, so only writes need replay room. The port keeps a read queue and a
       write queue per bank, so a read never waits behind a stalled bank or a write.
     - Top-level runs ``top.table_full_hits`` and ``top.table_full_write_hits`` and their
       ``top16`` twins (table filled by misses of bank 0 with WbAck withheld, hits of all four
       banks within 64 cycles), bank unit run ``bank.park_hits``.


Read park
=========

The read park and the split of the bank and port queues (DR-20) were reviewed in the same way
before they were finished, against the requirements, the plan and the interface. The reading
worked reads and writes that meet on one line, full queues, flips, resets and the budgets, and
recomputed the streaming figure with a cycle model of the trackers, table and read slots.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-21
     - The table is full and WbAck withheld. Read A waits for an entry at the head of the park.
       Read B of line X waits behind it because X's miss has five beats already. X fills and B
       is now a hit, but only the head is judged, so B waits until a WbAck arrives.
     - high
     - A fill or an invalidation in S2 of the bank wakes every parked read that waits for a
       table entry or a fill, and a head that cannot leave moves to the tail without a bank pass,
       so B reaches the head and leaves.
     - Top-level run ``top.table_full_joined_read`` and its ``top16`` twin.
   * - DR-22
     - The table is full. Read R of line X waits for an entry in a set of dirty lines. A SnpInv
       turns a way of that set to I, which R could take without an eviction, but R waits for
       the table spare until a WbAck arrives.
     - high
     - The same wake: a read waiting for a table entry also leaves once a fill or an
       invalidation has passed S2 of its bank.
     - Top-level run ``top.table_full_invalidated`` and its ``top16`` twin.
   * - DR-23
     - Every tracker is busy and new misses stream into bank 0. When the spare is refilled,
       a new read already in S1 or S2 takes it ahead of the parked read that waited for it, and
       this can repeat.
     - medium
     - A park head that leaves on its spare goes ahead of new operations in S0, and the replay
       queue and the park take turns when both can go, so that a stream of write misses does not
       take every spare from the parked reads. Operations already in S1 and S2 can still take
       the spare first, which is listed as a known issue.
     - Top-level runs ``top.stream_miss_read`` and ``top.stream_miss_write``, and
       ``home.snp_credits_withheld`` (side reads of a device whose write stream keeps every
       tracker busy end within the window).
   * - DR-24
     - With reads no longer held at the port behind a full replay queue, over-driven read misses
       hold read slots in the park while every tracker is busy, and per-ID R order keeps
       answered reads in their slots. A cycle model gave 0.40 lines per cycle with one ID.
     - high
     - While four parked reads of a bank wait for trackers, the bank's read input signals no
       room, so new reads wait at the port as before.
     - Top-level runs ``top.stream_miss_read`` and ``top.stream_miss_write``.
   * - DR-25
     - Eleven reads of one line wait for its miss, which waits for the line's WbAck. Every fill of
       the bank wakes them all, each retry fails, and the park outranks new operations, so the
       bank takes no new work while they retry.
     - medium
     - A park head that a change of the tags woke alternates with new operations in S0.
     - Bank unit run ``bank.park_hits`` and top-level runs ``top.table_full_*``.
   * - DR-26
     - Issue picks round robin over eight queues, so beat 1 of a burst could take an earlier
       read slot than beat 0 and return first.
     - none
     - No fault in the design. The read slot and the ID's order are taken at the take stage in
       beat order, before the beat enters a bank queue.
     - Every top-level run checks R order per ID.
   * - DR-27
     - The table is full and WbAck withheld. Four write misses of bank 0 fill the replay queue,
       seven more write beats of bank 0 fill the bank's and the port's write queues, and the
       next write beat holds the in-order W channel, so writes of other banks wait.
     - high
     - Rejected writes wait in a write park of 128 places per bank with their data, so a write
       hit of any bank goes on while write misses wait for table entries. W beats are taken in
       order, so the W channel waits only once 128 write beats wait in one bank, which a master
       of single-beat writes cannot reach past the port's 128 write bursts.
     - Top-level runs ``top.table_wait_write_hit_same_bank``,
       ``top.table_wait_write_hit_other_banks`` and ``top.table_full_write_miss_write_hits``
       and their ``top16`` twins, and bank unit runs ``bank.write_park_*``.
   * - DR-28
     - The interface said that beats of one line reach the cache in AR order among the reads, so
       of the reads of a failed miss the earlier ones joined. A parked read can now pass a later
       one.
     - low
     - The interface states that order for writes and for the reads of one ID. Read beats of one
       line from different IDs can reach the cache in any order.
     - Top-level runs ``top.err_*`` (failed misses with beats that join).
   * - DR-29
     - The park's RAM could be read at the word it writes in the same cycle, which returns
       undefined data.
     - none
     - No fault in the design. The park is built on the FIFO primitive, which loads its head
       from the push while its RAM part is empty and never reads the word being written.
     - Unit runs ``prims.fifo``.
   * - DR-30
     - All 128 read slots are parked in one bank while the table offers no spare. The head cannot
       leave and is moved to the tail by a push and a pop in one cycle, but the FIFO takes no push
       while full, so the head read and its slot are lost.
     - high
     - A full park keeps its head in place. No read other than the parked ones can wait behind
       it then.
     - Bank unit run ``bank.park_full``.
   * - DR-31
     - Full-size synthesis missed 333 MHz on paths from the S2 decision into the park's sleep
       flags, and from the replay queue through the write queue's probe into the S0 pick and
       the tag and pseudo-LRU read address.
     - medium
     - A rejected read reaches the park a cycle after S2, with its payload loaded every cycle.
       The replay head yields to the park on the park's turn alone, so its pick does not depend
       on the new operations.
     - ``make synth`` (full size) and ``make pnr``, and the bank and top-level
       runs of the park and of the table-full cases.
   * - DR-32
     - Read A (ID 48, line X) waits in the read park for a table entry. A snoop invalidates
       another way of X's set, read B (ID 48, line X) takes that way and fills X, and a write of
       another ID makes X M. A leaves the park and hits, so R of ID 48 returns A with the write's
       bytes and then B with the line from before the write, against the AXI ordering model.
     - high
     - The port's line order stage passes a read beat to the banks only after the data of the
       earlier read beat of its ID and line has reached the port.
     - Top-level run ``top.read_order_one_id`` and its ``top16`` twin.
   * - DR-33
     - The table is full and WbAck withheld, and 128 writes of one line fill bank 0's write park.
       A wake sends the oldest write round again, so the head is a younger write of the line
       whose count of older writes is one, and the oldest sits further back. A full park did not
       rotate, so no write of the park could leave again.
     - high
     - The FIFO takes a push in the cycle of a pop while full, and a full write park rotates. The
       park keeps all 128 places.
     - Bank unit run ``bank.write_park_full``.
   * - DR-34
     - 100 write misses sleep in the write park for table entries while an invalidation reaches
       the bank every 60 cycles. Each wake sends every parked write through S0 again before new
       operations, so read hits of the bank waited up to 1,578 cycles.
     - high
     - A woken write park head alternates with new operations, as the read park head does. It
       takes its turn from a register, so its pick does not depend on the new operations.
     - Bank unit run ``bank.write_park_wake_hits`` (worst read hit 7 cycles).
   * - DR-35
     - A chain of parked writes of one line left at one per turn of the park, because the next
       write of the line had rotated to the tail before the leave of the one ahead lowered its
       count. 127 such writes took 5,320 cycles to drain.
     - medium
     - A head behind an older write of its line stays at the head while that write is in S1, S2
       or the leave register.
     - Bank unit runs ``bank.write_park_leave`` (a leave meets its kept head, and never a rotation
       of its line) and ``bank.write_park_full`` (128 writes of one line drain in 1,179
       cycles).


Home agent
==========

The architecture of the home agent was reviewed in the same way before its design work, for
ordinary operation, limits, errors and mode changes, and its budgets were recomputed and found to
add up. Each fault below was fixed in the architecture before the RTL was written. The last column
names the runs that cover it: slice unit runs ``slice.*``, top-level runs of the home with four
instances ``home.*``, and the home models of ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HR-1
     - Device A holds L in M. A RdShared from B snoops A, the slice writes A's data to memory and
       sends GO with GrantS, and the transaction ends while the write response is outstanding. A
       RdShared from C then reads memory under another ID and gets the old value. The freed index,
       reused as the ID of a write to another line, also takes the old write's response as its
       own.
     - high
     - A transaction ends only when its last link message has left and every memory write it
       issued has its response. GO and WbAck can leave earlier.
     - Top-level run ``home.hr1_late_write_response`` (a memory model that returns write
       responses late and lets reads pass writes across IDs, with snoop-data writes followed at
       once by reads of the line).
   * - HR-2
     - The table is full of waiters. A woken waiter for a line that misses in a full filter set
       needs an entry for a back-invalidation, while a new request has taken the last free entry
       as a waiter behind it. Nothing can progress.
     - high
     - One entry per slice is reserved for back-invalidations.
     - Slice unit run ``slice.hr2_reserved_entry`` and top-level run ``home.hr2_reserved_entry``
       (the table full of waiters on lines of one filter set), and the slice pipeline model.
   * - HR-3
     - A DirtyEvict of a line of region R frees its filter entry and is acknowledged before its
       HBM write response. The claim's walk finds no line of R and sends RegionAck, and the new
       owner reads HBM directly ahead of that write.
     - high
     - RegionAck waits until no transaction on a line of R is live in any slice.
     - Top-level run ``home.hr3_claim_live`` (a claim with HBM write responses delayed, while
       evictions, host writes and back-invalidations of the region's lines are in flight).
   * - HR-4
     - The S1 search of an operation finds transaction T on its line, T ends in the next cycle,
       and the operation is chained behind T in S2. Nothing wakes it, and its line hangs.
     - high
     - The S1 search skips a transaction that ends in that cycle, and S2 treats a predecessor
       that ends in its own cycle as absent.
     - Slice unit run ``slice.hr4_end_meets_chain`` (a transaction ended in each cycle around a
       request for its line), top-level run ``home.hr4_end_meets_chain``, and the slice pipeline
       model.
   * - HR-5
     - The link of a device falls before the directory walk has reached line L. A RdOwn of L from
       another device sends SnpInv to the reset device, which has no SNP credit until it leaves
       reset, so L hangs for as long as that reset lasts.
     - medium
     - From the fall to the end of the walk, S2 treats the device's presence bits as clear, and a
       snoop to a device whose link is down is answered RspI at once.
     - Top-level run ``home.hr5_reset_long`` (a device reset held long while the other devices
       request the lines that it held).
   * - HR-6
     - Device 1's RdShared X takes entry 5 and issues AR with ID 5. Device 1's link falls, the
       request is discarded, and with nothing left to send it ends. Device 2's RdShared Z takes
       entry 5, issues AR with ID 5, gets X's data first and receives it as Z.
     - high
     - A transaction ends only when every memory read and write that it issued has its response,
       as well as its last link message. A discarded request keeps its entry until then and drops
       the data.
     - Top-level run ``home.hr6_reads_outstanding`` (a device's link falls with home reads
       outstanding at slow memory, and other devices' requests reuse the entries).
   * - HR-7
     - With one round-robin pointer per channel, RSP grants slice 0's GO while FDAT grants slice
       1's GO. Neither can be sent, and the pointers repeat or alternate forever.
     - high
     - One answer arbiter per device link. A GO is granted together with its FDAT beat, and only
       when both the RSP and the FDAT credit are there. SNP has its own arbiter.
     - Port-level runs ``home.hr7_fdat_credits.1`` and ``.2`` (FDAT credits at zero and RSP credits
       available while GOs with data and WbAcks of several slices wait, WbAcks queued first and
       GOs queued first).
   * - HR-8
     - At 0.45 lines per cycle the device's 64 trackers allow 142 cycles of tracker life and the
       device spends about 133 of them with the 120-cycle round trip. Each device link carries 0.9
       answers per cycle, so a GO queues behind WbAcks at the link and at the data buffer's read
       ports, and the stream lands near 0.44.
     - medium
     - Reads go ahead of evictions and GO ahead of WbAck at the intake, the answer lanes, the link
       arbiter and the data buffer's read ports, each within a bound that never starves the
       other. Memory read data can go straight to an empty lane.
     - Top-level runs ``home.stream_read.1`` and ``home.stream_write.1``, which print the loaded
       and unloaded REQ-to-GO time, and ``home.rsp_credits_withheld`` and
       ``home.snp_credits_withheld``.
