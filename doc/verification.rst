=========================
Chiclayo-DCC verification
=========================


Formal proofs
=============

The miss trackers (``chc_mshr``) and the ordering table (``chc_wbt``) are proved with SymbiYosys
at eight entries each, with four banks. Both units take their entry count as the parameter
``Entries`` (64 in the product), and the trackers take the table size as ``WaitEntries``.
``make formal`` runs every proof, ``FORMAL_JOBS`` at a time (``JOBS`` by default), and fails on
anything but a pass: a failed, undecided or timed-out proof (``FORMAL_TIMEOUT``, 900 s a task) and
a task left with no property all fail the target. It prints one line per task with its engine,
depth, property count, result, and wall and processor seconds. Every task passed in a run of
``make formal`` with eight jobs, which took 234 s of wall time, most of it in the longest task,
``chc_wbt:progress``.

Each unit is wrapped with models of its neighbours (``formal/chc_mshr_formal.sv`` and
``formal/chc_wbt_formal.sv``). The banks search before they update, allocate only after a miss and
only through their spare, and run a fill through S0 to S3 with its own S2 retiring the tracker or
sending RdOwn again. The home answers only outstanding requests, each with one GO and one data
beat or with GO_ERR, and acknowledges only evictions it has received. The HBM answers only reads
and writes it has taken. The tracker wrapper holds a model of the table, whose entries are
allocated for lines that no tracker holds and may retire at any time. Reset is asserted in the
first cycle only. A checker module for each unit (``formal/chc_mshr_check.sv`` and
``formal/chc_wbt_check.sv``) rebuilds the unit's state from its ports and states the properties
against that copy.

Each task proves its own properties by k-induction and assumes the other properties of the unit,
apart from the progress bounds, one cycle late. Every property is proved by some task, so all of
them hold together by induction over time. Helper lemmas (the unit against its copy, the pick
registers, the output queues and the victim path) make the properties inductive. The properties of
the tracker wrapper that range over every tracker and table entry (the wait of each tracker and the
lines of the table model) are proved for one tracker and two entries chosen freely at the start and
then held. The solvers decide that far faster than the whole array, and because the choice is free
it stands for every tracker and entry. The table's progress proof replaces the data RAM, its read
register and the victim data registers by free values. Line data does not steer issue, and free
values can only add behaviour, so the proof still holds for the unit. Passing k-induction is an
unbounded proof, and the depth given is the length of the induction.

.. list-table::
   :header-rows: 1
   :widths: 18 22 36 12 6 6

   * - Task
     - Requirement
     - Properties
     - Engine
     - Depth
     - Result
   * - ``chc_mshr:lines``
     - One tracker per line
     - ``ProveOneTrackerPerLine``
     - smtbmc bitwuzla
     - 2
     - pass
   * - ``chc_wbt:lines``
     - One table entry per line
     - ``ProveOneEntryPerLine``, ``ProveSearchSkipsRetiring``
     - smtbmc yices
     - 2
     - pass
   * - ``chc_mshr:order``
     - No request for a line leaves while its table entry is valid
     - ``ProveRequestAfterWriteback`` (REQ and HBM read), ``ProveReqNotWaiting``,
       ``ProveHbmRdNotWaiting``, ``ProveWaitBeforeIssue``
     - smtbmc yices
     - 2
     - pass
   * - ``chc_wbt:once``
     - Every allocated entry retires exactly once, every eviction is issued exactly once
     - ``ProveRetireOnAck``, ``ProveRetireIssued``, ``ProveReqNamesUnsentEntry``,
       ``ProveHbmWriteNamesUnsentEntry``, ``ProveReqNothingLost``, ``ProveHbmNothingLost``,
       ``LemmaIssueSlots``
     - smtbmc yices
     - 2
     - pass
   * - ``chc_mshr:once``
     - The same for the requests and fills of the trackers
     - ``ProveReqNamesReadyTracker``, ``ProveHbmReadNamesReadyTracker``,
       ``ProveExpectedResponsesTaken``, ``ProveHbmDataTaken``, ``ProveSingleFillOffer``,
       ``ProveFillOfferReady``
     - smtbmc yices
     - 2
     - pass
   * - ``chc_mshr:wait``
     - A waiting tracker is released when its entry retires, never before and never missed
     - ``ProvePairWaitMatchesModel``, ``ProvePairWaitOnLiveEntry``, ``ProveWaitReleasedOnRetire``
     - smtbmc bitwuzla
     - 2
     - pass
   * - ``chc_mshr:wait_table``
     - A tracker whose line is in the table waits on that entry
     - ``ProvePairWaitWhileInTable``, ``ProvePairTableLines``
     - smtbmc bitwuzla
     - 2
     - pass
   * - ``chc_mshr:progress``
     - Progress of the trackers
     - ``ProveIssueProgressBound``
     - smtbmc yices
     - 19
     - pass
   * - ``chc_wbt:drain``
     - Progress of the victim registers
     - ``ProveVictimDrainBound``
     - smtbmc yices
     - 7
     - pass
   * - ``chc_wbt:progress``
     - Progress of the table
     - ``ProveIssueProgressBound``
     - smtbmc yices
     - 28
     - pass

The remaining tasks prove the supporting lemmas (``chc_mshr:lemma_model``, ``lemma_fill`` and
``lemma_pool``, ``chc_wbt:lemma_model``, ``lemma_victims``, ``lemma_pipes`` and ``lemma_state``,
all at depth 2) and reach the cover points (``chc_mshr:cover`` and ``chc_wbt:cover``).

The properties read as follows.

- A request names a tracker that is valid, not waiting and not yet sent in this round, and an
  eviction names an entry that is valid and not yet sent, with the entry's line and data. Each
  entry that can issue is held by exactly one place on its way to the link or the HBM master
  (pick register, read stage or output queue), so none is dropped or doubled. An entry retires
  exactly in the cycle in which the acknowledgment for its sent eviction arrives.
- A tracker's wait is set at allocation when the bank names a table entry that does not retire in
  that cycle, and is cleared exactly in the cycle that entry retires. The entry it waits on is
  valid and holds its line, and a tracker whose line is in the table waits on that entry.
- A tracker free to issue leaves within 16 cycles while its own channel (REQ or HBM read) stays
  ready. An entry of the table that can issue leaves within 24 cycles while its own channel stays
  ready and no snoop reads the table, and a loaded victim register is written into the table
  within 4 cycles.

The cover tasks search 16 cycles from reset and show that the assumptions leave these corners
reachable: all trackers or all entries busy, a miss in the cycle its entry retires, a full
secondary list, RdOwn sent again after a shared grant, an error fill, a released wait, dirty and
HBM retirements, a snoop read and a search in the cycle of a retirement.

The proofs take as given the banks' rule that a victim line has no tracker. They do not show that
the home answers every request or acknowledges every eviction, so a tracker or entry can wait for
its answer as long as the home takes. Line data is followed through bits 0 and 511 only.


Assertions in simulation
========================

The same properties run as concurrent assertions in the tracker and table testbench
(``dv/unit/trk``, ``make test ONLY='^trk\.'``), at 64 entries. The invariants of the units
themselves sit in the RTL, the checker modules are bound into ``chc_mshr`` and ``chc_wbt``, and
the properties that relate the two units (``WaitOnLiveEntry``, ``WaitWhileInTable``,
``RequestAfterWriteback``) sit in the testbench top. The bounds scale with the entry count (128
and 192 cycles at 64 entries).


Full ordering table
===================

The top-level tests ``table_full_hits`` and ``table_full_write_hits`` (suites ``top`` and
``top16``) check that a full ordering table stalls only the operations that evict. One instance
makes every way of 16 sets of bank 0 dirty (15 sets at ``Sets=16``, where the last set holds the
bank-0 lines that are kept) and reads three other lines in each bank. The home then withholds
every WbAck while 76 read misses, or 76 full-line write misses, go to the dirty sets. Each test
requires exactly 61 evictions followed by 2,000 cycles without one, because each of the three
idle banks keeps a spare table entry, and requires every miss that took an entry to be answered.

While the table is full, each read of the twelve kept lines must return its R within 64 cycles of
being handed to the cluster master (a hit needs only a few), and no request may be sent for those
lines. A host read of a kept line in bank 1 and one in bank 0 must each be answered
within 12 cycles of the SNP. Once the WbAcks are released, every access must complete with the
data that the scoreboard expects, and all 76 evictions must be acknowledged.

Two more tests start from the same full table, with 15 read misses waiting for an entry.
``table_full_joined_read`` sends eight single-beat reads with distinct IDs to a new line of the
kept set of bank 0, whose miss needs no victim, and the home holds the GO of that line for 200
cycles. Exactly four reads must join the miss, one request must be sent for the line, and every
read must return its R within 64 cycles after the GO and its data beat have reached the instance,
before any WbAck is released. In ``table_full_invalidated`` the host writes an M line of a dirty
set in which a read waits, so the instance answers SnpInv with RspI and data and the way goes to
I. A waiting read of that set must then send its request and return its R within the home's
round trip plus 64 cycles of the RspI (75 cycles at the default latency), again with every WbAck
withheld. The set is chosen so that no older read of the same ID holds back the R of its waiting
reads, and the run must end with 75 evictions, all acknowledged.

``table_full_spread_hits`` fills the table from all four banks. Every way of four sets per bank
is made dirty, three other lines per bank are read, and with every WbAck withheld 28 read misses
go to the dirty sets of each bank. After 2,000 cycles without an eviction the test requires
exactly 64 evictions and at least four accepted misses per bank waiting for an entry. One read of
a kept line per bank must then return its R within 64 cycles, and once the WbAcks are released
every read must complete with the expected data and all 112 evictions must be acknowledged.

Three top-level tests (suites ``top`` and ``top16``) check that write hits go on while write
misses wait for table entries. Lines are made M first, then every way of 16 sets of bank 0
(12 at ``Sets=16``), and with every WbAck withheld single-beat full-line write misses of IDs 0 to
31 go to those sets. After 2,000 cycles without an eviction each test requires exactly 61
evictions, one RdOwn for each, and more than four misses waiting for an entry. In
``table_wait_write_hit_same_bank`` (70 misses) 12 lines held M in other sets of bank 0 are then
written one at a time with IDs from 32, and in ``table_wait_write_hit_other_banks`` (76 misses)
four lines held M in each of banks 1 to 3. ``table_full_write_miss_write_hits`` (76 misses) writes
four M lines of every bank in the same cycle, and adds three more writes to a line whose miss
waits, from another ID, that ID again and the first ID, with strobes that cover less of the line
each time. Every hit must have its B within 64 cycles of being handed to the cluster master. Once
the WbAcks are released every write must complete, and the host's read-back of every line must
show the writes applied in the order in which their W beats were accepted.

``read_order_one_id`` (suites ``top`` and ``top16``) checks that a later read of one ID returns a
line as the earlier read of that ID saw it, or newer. With the table full of 61 evictions and 43
read misses waiting, read A of ID 48 misses on a new line X of a dirty set and must still wait 100
cycles later. The host then writes an M line of that set, so the instance answers SnpInv with RspI
and frees a way, read B of ID 48 goes to X, and a write of ID 56 goes to X when the home answers
the first request for X. The test repeats this in eleven trials that move the write by four cycles
each, counts the trials in which A was still waiting when B was accepted and when the write had
its B, and fails if there is none. In every trial, if A returned the write's data, B must return
it too. Once the WbAcks are released every access must complete with the expected data.

The bank tests ``write_park_*`` check the write park. ``write_park_hits`` parks write misses
behind a table without spares and requires write hits to M and E lines of the bank within 16
cycles each. ``write_park_order`` and ``write_park_leave`` stream writes of a few lines per set
through a table with few entries and check that the writes of every line take effect in the order
in which the bank took them, and ``write_park_leave`` counts the cycles in which a leave meets the
kept head of its line, a probe of its line in S1, and a push meets a probe, fails if any of them is
never reached, and fails if a leave meets a rotation of its line. ``write_park_full`` fills the
park with 128 writes of one line so that its head waits behind an older write, and requires the
park to drain once the table frees. ``write_park_wake_hits`` keeps 100 write misses asleep in the
park while an invalidation wakes them every 60 cycles, and requires every read hit of the bank
within 64 cycles.

The unit runs ``port.random`` drive the port's line order stage with beats of few lines and IDs and
random completions, and fail when a beat reaches the issue side while an earlier beat of its line
and ID has not completed. With a stage that passes every beat straight on, they fail.

The bank test ``park_full`` fills one bank's read park. Eight sets are made dirty, the table
model offers no spare, and 128 read misses (one per read slot) go to those sets. The park must
hold 128 reads on each of 200 cycles, and once the spare returns every slot must be answered
exactly once with its line's data within 4,000 cycles.

The bank test ``park_turn`` reaches the one pick in which the write park head and a woken read
park head can both go on the read park's turn while a new read waits with its own turn due. Write
misses wait in the write park for a tracker, reads of one line sleep in the read park behind its
fill, and hits wait in the input queue when the fill frees a tracker and wakes the parks. The test counts the cycles of
that case, fails if there is none, and requires the park head to be picked in each of them.


Gate-level simulation
=====================

``make gls`` runs top-level tests with the synthesized ``Sets=16`` netlist of ``make pnr`` in
place of the RTL in all four instances. The netlist is simulated with the ASAP7 cell models and
the project's own macro models, in four states and with zero delay. No start value is given to
any flop or macro word, so every one of them starts at X. The testbench is built with
``+define+CHC_SETS=16 +define+CHC_GLS``.

The scoreboard, the home with its directory, the link checkers and the assertions of the cluster
AXI interface run as in RTL simulation. A netlist has no internal signals to watch, so the
``CHC_GLS`` build leaves out the event monitor (no event counts are printed) and the line-state
checker, which follows the banks' tag writes. The invariant of one writer or many readers across
instances is therefore not checked in these runs. The RTL's own assertions are not present in a
netlist either.

Control outputs
---------------

A checker is bound into every netlist instance. From the first clock edge in reset to the end
of the run, each control output below must be 0 or 1 at every edge, and 0 at every edge in
reset. The first X or Z stops the run with the output's name, the instance and the cycle, counted
from the start and from the release of reset.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Outputs
   * - Cluster AXI4 slave
     - ``s_aw_ready_o``, ``s_w_ready_o``, ``s_b_valid_o``, ``s_ar_ready_o``, ``s_r_valid_o``
   * - Host link
     - ``req_valid_o``, ``edat_valid_o``, ``srsp_valid_o``, ``rsp_credit_o``,
       ``fdat_credit_o``, ``snp_credit_o``, ``link_active_o``
   * - HBM AXI4 master
     - ``m_aw_valid_o``, ``m_w_valid_o``, ``m_b_ready_o``, ``m_ar_valid_o``, ``m_r_ready_o``
   * - APB4 and interrupt
     - ``apb_pready_o``, ``apb_pslverr_o``, ``irq_o``

While a valid is high, the fields of its payload must be known too: all of ``s_b_o``,
``req_msg_o``, ``m_aw_o`` and ``m_ar_o``, the ID, response and last flag of ``s_r_o``, the tag of
``edat_msg_o``, the opcode, data flag and tag of ``srsp_msg_o``, and the strobes and last flag of
``m_w_o``. Line data and ``apb_prdata_o`` are not checked. Each instance also reports how many
payload bits are unknown at its first clock edge, and a run in which that count is zero fails,
because it did not start from X.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 26 12 14 48

   * - Test, seed 1
     - Cycles
     - Run time
     - Result
   * - ``hot_set``
     - 12,934
     - 89 s
     - Passes. 9,547 reads checked, 2,315 evictions. Every control output known in all four
       instances.
   * - ``reset_one_instance``
     - 5,806
     - 56 s
     - Passes. One instance is reset in mid-traffic and every control output stays known
       through that reset.

The run times are those of the simulation with two threads, measured by ``make gls GLS_JOBS=2``,
which runs both tests in 2.6 minutes with a peak of 4.6 GB. That does not include the netlist synthesis that ``make gls`` starts when the netlist
is missing or older than the RTL (about 1.5 minutes with ``JOBS=2``).

Both checks were shown to fail on planted faults in copies of the netlist, each run once on
``hot_set``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault in the copy
     - Result
   * - Driver of ``s_b_valid_o`` replaced by X
     - Stopped at the first clock edge in reset, ``s_b_valid_o`` named
   * - Flop of ``link_active_o`` replaced by one without reset
     - Stopped at the first clock edge in reset, ``link_active_o`` named
   * - Bit 7 of the R data tied to 0
     - Test failed, 4,016 wrong reads reported by the scoreboard

The runs do not cover timing. Cell delays and timing checks are off, no SDF is read, and the
routed netlist is not simulated. Only the layout-size netlists are simulated (``Sets=16`` and 64
filter sets).

Home agent
----------

``make gls-home`` runs the synthesized home agent at 64 filter sets in place of the RTL in the
testbench of the home at its ports (``chc_hport_tb_top``), built with
``+define+CHC_HOME_SF_SETS=64 +define+CHC_GLS``. That testbench reaches nothing inside
``chc_home``, so it runs unchanged. The test ``port_home_reset`` brings the home up, runs traffic,
resets the home in mid-traffic and again during its init walk, checks an access in the first
cycle after each release, and then compares memory, every register, the credits and the data
with its model.

A checker bound into the netlist holds 52 control outputs to the same rule as the device's: the
six credit and valid bits of each device link, the five handshakes of the host port, the five of
each memory port, ``apb_pready_o``, ``apb_pslverr_o`` and ``irq_o``. While a valid is high, the
response and snoop messages of a link, the tag of its FDAT message, ``host_b_o``, the ID,
response and last flag of ``host_r_o``, the memory AW and AR channels and the W strobes must be
known, and ``apb_prdata_o`` on an APB read.

.. list-table::
   :header-rows: 1
   :widths: 26 12 14 48

   * - Test, seed 1
     - Cycles
     - Run time
     - Result
   * - ``port_home_reset``
     - 1,775
     - 16 s
     - Passes. 38 cycles in reset, every control output known, 5,092 payload bits unknown at
       the first edge.

The run time is that of the simulation with two threads, measured by ``make gls-home
GLS_JOBS=2``, which took 23 s with a peak of 2.1 GB. With seed 2 the same test and ``port_device_reset`` (7,556 cycles) also passed. Two faults in
copies of the netlist were each run once. With the reset pin of the ``irq_o`` flop tied off, the
run stopped at the first edge with ``irq_o`` named. With one inverter on the host read data
replaced by a buffer, the test's own scoreboard failed it on two reads.
