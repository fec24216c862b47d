=================================
Chiclayo-DCC home agent interface
=================================

The home agent ``chc_home`` is the host-side end of the links of the four Chiclayo-DCC instances
on one die. It is the point of coherence for all lines outside the device-owned regions. It
orders the transactions on each line, keeps a snoop filter of the lines that the devices hold,
snoops only the devices that the filter names, and reads and writes memory through four AXI4
masters. It answers the region messages of the devices, serves host agents through an
I/O-coherent AXI4 slave, and reports its state through APB4 registers.

The home is split into four slices by line address. Each slice has its own snoop filter, transaction
table and memory master. Every state change of a line is made in the decide stage of its slice. The
requests on one line are therefore served one at a time, in the order in which that stage takes
them.

All ports are synchronous to ``clk_i`` (333 MHz). Types and encodings are those of the packages
``chc_pkg`` and ``chc_home_pkg``. The link messages, their formats and the credit scheme are
those of the device interface specification (Host link), and the home follows the home rules of
the protocol specification with the changes given there under The home agent. Packed structures
are listed from the most significant field down.


Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Parameter
     - Default
     - Meaning
   * - ``SfSets``
     - 2,048
     - Snoop filter sets per slice, a power of two from 16 to 2,048. The layout run uses 64.

The other sizes are fixed: four devices, four slices, 16 filter ways, 128 transactions per
slice, 32 host reads and 32 host writes outstanding, and the credits given under Device links.


Addresses
=========

Addresses are 48-bit byte addresses, and a line address is bits [47:6]. The slice of a line is
address bits [7:6], as is the bank in a device. Each device bank therefore talks to one slice.

Each slice has ``SfSets`` filter sets of 16 ways. With k = log2(``SfSets``) and the line address
L, the set is ``L[k+1:2] ^ L[2k+1:k+2]`` and the tag is ``L[41:k+2]``. The function
``chc_home_pkg::sf_set_of`` computes the set, so that tests can aim lines at a few sets.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - ``SfSets``
     - Set
     - Tag
   * - 2,048
     - Address bits [18:8] XOR bits [29:19]
     - Address bits [47:19] (29 bits)
   * - 64
     - Address bits [13:8] XOR bits [19:14]
     - Address bits [47:14] (34 bits)

The HBM window and its regions are those of the device. An address lies in the window when its
bits [47:31] equal ``hbm_base_i``, and bits [30:21] give one of 1,024 regions of 2 MiB. The home
keeps an owner table with one owner code per region, ``3'b000`` for the home and ``{1'b1, d}``
for device *d*. An address outside the window belongs to the home. A line is a home line when its
region is owned by the home or it lies outside the window. Devices are numbered by their link,
so the instance on link *d* must have ``instance_id_i`` equal to *d* and the same
``hbm_base_i`` as the home.


Ports
=====

Clock, reset and straps
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Timing and use
   * - ``clk_i``
     - in
     - 1
     - Single clock of the home.
   * - ``rst_ni``
     - in
     - 1
     - Active low. Asserted asynchronously, released synchronously to ``clk_i`` by a reset
       synchronizer outside the block.
   * - ``hbm_base_i``
     - in
     - ``window_base_t`` (17)
     - Bits [47:31] of the HBM window base. Static while ``rst_ni`` is high.

Device links
------------

Each port is a vector of four, and index *d* belongs to device *d*. The channels are those of the
device, mirrored. The home registers the incoming channels before use and drives the outgoing
channels from registers.

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Timing and use
   * - ``dev_req_valid_i``, ``dev_req_msg_i``
     - in
     - 1, ``req_msg_t`` (51)
     - Requests, evictions and region messages.
   * - ``dev_req_credit_o``
     - out
     - 1
     - One REQ credit per cycle high.
   * - ``dev_edat_valid_i``, ``dev_edat_msg_i``
     - in
     - 1, ``dat_msg_t`` (518)
     - Eviction data, valid in the same cycle as its DirtyEvict and with its tag.
   * - ``dev_edat_credit_o``
     - out
     - 1
     - One EDAT credit per cycle high.
   * - ``dev_srsp_valid_i``, ``dev_srsp_msg_i``
     - in
     - 1, ``srsp_msg_t`` (524)
     - Snoop responses.
   * - ``dev_srsp_credit_o``
     - out
     - 1
     - One SRSP credit per cycle high.
   * - ``dev_rsp_valid_o``, ``dev_rsp_msg_o``
     - out
     - 1, ``rsp_msg_t`` (11)
     - GO, GO_ERR, WbAck and RegionAck.
   * - ``dev_rsp_credit_i``
     - in
     - 1
     - One RSP credit per cycle high.
   * - ``dev_fdat_valid_o``, ``dev_fdat_msg_o``
     - out
     - 1, ``dat_msg_t`` (518)
     - Fill data, in the same cycle as its GO.
   * - ``dev_fdat_credit_i``
     - in
     - 1
     - One FDAT credit per cycle high.
   * - ``dev_snp_valid_o``, ``dev_snp_msg_o``
     - out
     - 1, ``snp_msg_t`` (53)
     - Snoops.
   * - ``dev_snp_credit_i``
     - in
     - 1
     - One SNP credit per cycle high.
   * - ``dev_link_active_i``
     - in
     - 1
     - The device's ``link_active_o``. It falls when the device's reset is asserted and rises
       after the device's init walk. It can fall asynchronously and rises synchronously to
       ``clk_i``. The home registers it before use, and messages and credit pulses of the cycle
       in which it falls are dropped.

Host AXI4 slave
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Timing and use
   * - ``host_aw_valid_i``, ``host_aw_i``
     - in
     - 1, ``axi_ax_t`` (75)
     - Write address.
   * - ``host_aw_ready_o``
     - out
     - 1
     - Low in reset, during the init walk and while 32 writes are outstanding.
   * - ``host_w_valid_i``, ``host_w_i``
     - in
     - 1, ``axi_w_t`` (577)
     - Write data.
   * - ``host_w_ready_o``
     - out
     - 1
     - Low in reset and during the init walk. Low until the AW of the beat's write has been
       accepted, and high one cycle after that AW at the earliest.
   * - ``host_b_valid_o``, ``host_b_o``
     - out
     - 1, ``axi_b_t`` (8)
     - Write response.
   * - ``host_b_ready_i``
     - in
     - 1
     -
   * - ``host_ar_valid_i``, ``host_ar_i``
     - in
     - 1, ``axi_ax_t`` (75)
     - Read address.
   * - ``host_ar_ready_o``
     - out
     - 1
     - Low in reset, during the init walk and while 32 reads are outstanding.
   * - ``host_r_valid_o``, ``host_r_o``
     - out
     - 1, ``axi_r_t`` (521)
     - Read data.
   * - ``host_r_ready_i``
     - in
     - 1
     -

Memory AXI4 masters
-------------------

Each port is a vector of four, and index *s* is the master of slice *s*. The system routes
addresses in the window to HBM, which the devices also reach through their own masters, and all
other addresses to host memory.

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Timing and use
   * - ``mem_aw_valid_o``, ``mem_aw_o``
     - out
     - 1, ``mem_ax_t`` (76)
     - Write address.
   * - ``mem_aw_ready_i``
     - in
     - 1
     -
   * - ``mem_w_valid_o``, ``mem_w_o``
     - out
     - 1, ``axi_w_t`` (577)
     - Write data, one beat per write.
   * - ``mem_w_ready_i``
     - in
     - 1
     -
   * - ``mem_b_valid_i``, ``mem_b_i``
     - in
     - 1, ``mem_b_t`` (9)
     - Write response.
   * - ``mem_b_ready_o``
     - out
     - 1
     - Low in reset. Each response is taken within a bounded time.
   * - ``mem_ar_valid_o``, ``mem_ar_o``
     - out
     - 1, ``mem_ax_t`` (76)
     - Read address.
   * - ``mem_ar_ready_i``
     - in
     - 1
     -
   * - ``mem_r_valid_i``, ``mem_r_i``
     - in
     - 1, ``mem_r_t`` (522)
     - Read data, one beat per read.
   * - ``mem_r_ready_o``
     - out
     - 1
     - Low in reset. Each beat is taken within a bounded time.

APB4 slave and interrupt
------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Timing and use
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1 each
     - APB4 transfer control.
   * - ``apb_paddr_i``
     - in
     - 12
     - Byte address. Bits [1:0] are ignored.
   * - ``apb_pwdata_i``, ``apb_pstrb_i``
     - in
     - 32, 4
     - Write data and byte strobes. Bytes with a clear strobe are not written.
   * - ``apb_pprot_i``
     - in
     - 3
     - Ignored.
   * - ``apb_prdata_o``
     - out
     - 32
     - Read data, valid in the access phase.
   * - ``apb_pready_o``
     - out
     - 1
     - High in the access phase of each transfer (no wait states). Low in reset.
   * - ``apb_pslverr_o``
     - out
     - 1
     - High with ``apb_pready_o`` for the error cases given under Registers.
   * - ``irq_o``
     - out
     - 1
     - Driven from flops. High while ``IRQ_STATUS`` and ``IRQ_ENABLE`` have a bit set in common,
       except that a write of ``IRQ_ENABLE`` reaches ``irq_o`` one cycle after the register.
       Low in reset.

Structures
----------

The link messages and the host port use the structures of the device interface specification
(``req_msg_t``, ``dat_msg_t``, ``srsp_msg_t``, ``rsp_msg_t``, ``snp_msg_t``, ``axi_ax_t``,
``axi_w_t``, ``axi_b_t`` and ``axi_r_t``). The memory masters carry a 7-bit ID.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Structure
     - Fields, most significant first
   * - ``mem_ax_t`` (76)
     - ``id`` [75:69], ``addr`` [68:21], ``len`` [20:13], ``size`` [12:10], ``burst`` [9:8],
       ``lock`` [7], ``cache`` [6:3], ``prot`` [2:0]
   * - ``mem_b_t`` (9)
     - ``id`` [8:2], ``resp`` [1:0]
   * - ``mem_r_t`` (522)
     - ``id`` [521:515], ``data`` [514:3], ``resp`` [2:1], ``last`` [0]


Device links
============

Credits
-------

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Channel
     - Credits
     - Returned by the home
   * - REQ
     - 16, from the home
     - When the message enters a transaction of its slice (allocated, placed behind another
       transaction of its line, or answered at once), when the region unit takes a region
       message, or when the message is dropped as unexpected.
   * - EDAT
     - 8, from the home
     - With the REQ credit of its DirtyEvict, or when the beat is dropped as unexpected.
   * - SRSP
     - 8, from the home
     - When its slice has taken the response, within a bounded time.
   * - RSP, FDAT, SNP
     - as the device returns them
     - The home sends only while it holds a credit and spends one per message. A GO needs an
       RSP and an FDAT credit in the same cycle.

The home returns its initial credits, one pulse per cycle on each of the three channels, once the
init walk has ended, ``dev_link_active_i`` of the device is high, and any directory walk of the
device (given under Reset) has ended. Credits owed for later messages queue behind the initial ones,
and none leave before the initial return. While ``dev_link_active_i`` is low the home drops all
messages and credit pulses that arrive from the device and holds zero credits toward it. From the
cycle after the first cycle in which it is low, the home drives no message and no credit pulse
toward the device. Once it is high, the home counts the credits that the device returns.

A message that cannot enter a transaction (its slice's table is full, or all ways of its filter set
are locked) keeps its buffer and its credit. Later messages from the same device to the same slice
wait behind it, and messages to other slices go on. The region messages wait only for the region
unit's four-entry queue.

Messages from a device
----------------------

The home keeps the REQ messages of each device to each slice in arrival order. A DirtyEvict must
arrive with its EDAT beat in the same cycle, and the beat must carry the tag of the DirtyEvict. The
home accepts RdOwn from a device that the filter holds as a sharer. SRSP messages are routed by the
slice field of their tag.

The messages below are unexpected. Each is dropped and recorded as a protocol error of its device
(see Registers), and the credits that it used are returned.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Message
     - Outcome
   * - REQ with opcode 6 or 7
     - Dropped.
   * - EDAT beat with no DirtyEvict of its tag in its cycle
     - Dropped. A CleanEvict or request in the same cycle is served.
   * - DirtyEvict with no EDAT beat of its tag in its cycle
     - Dropped, so no WbAck is sent. With a beat of another tag in its cycle, the beat is dropped
       too and both errors are recorded. The DirtyEvict's error is recorded first, so
       ``ERR_FIRST`` takes cause 2 with its line.
   * - SRSP whose transaction has no snoop outstanding to the device
     - Dropped. This includes the tag of a free transaction, a second response to one snoop and a
       response to a snoop that has not yet left toward the device. A snoop is outstanding from
       the cycle in which it leaves on the link of the device until its response.
   * - RdShared from a device that the filter holds, or RdOwn from the device that the filter
       holds as exclusive
     - Recorded, then served as if the device held nothing, so that the device does not hang.

The home counts the REQ, EDAT and SRSP credits that each device holds. A credit counts from the
cycle after its pulse, and a message spends one in the cycle it arrives. A message that arrives
while the device holds no credit of its channel is dropped and recorded as a protocol error of its
device with cause ``ErrCreditOverflow``, and no credit is returned for it. Such a message is
judged only as an overflow, whatever it carries. A DirtyEvict and its EDAT beat are dropped
together when either overflows, so no WbAck is sent for it. The messages
already buffered are served as usual. When an overflowing SRSP or EDAT beat meets an orphan EDAT
beat in one cycle, only the orphan beat's cause is captured, and the device's protocol error bit is
set either way.

Messages to a device
--------------------

GO and GO_ERR carry the tag of the request, WbAck the tag of the eviction and FDAT the tag of its
GO. A GO and its FDAT beat leave in the same cycle. A snoop carries the 9-bit home tag, which is the
slice in bits [8:7] and the transaction index in bits [6:0], and the device returns it in its SRSP.
A snoop to several devices leaves on each link when that link has a credit, and its copies can leave
in different cycles. Each slice sends to each device through its own answer lane and snoop lane, so
a message that waits for a credit of one device holds back only the later messages of that slice
to the same device. On each link, GO and GO_ERR go ahead of WbAck and RegionAck, and a waiting
WbAck or RegionAck is passed over by at most three of them. The order of answers to different
requests of one device is otherwise free.

A transaction ends only after its last message has left the home, and the next transaction on
the line starts after that. A snoop for a line therefore never reaches a device ahead of a GO for
that line that the home sent to it earlier (home rule 2).


Lines
=====

Snoop filter
------------

For each line that it tracks, the filter holds a presence bit per device and an exclusive bit. The
exclusive bit says that the one device present may hold the line in E or M. The filter is inclusive,
which means that a device holds a home line only while its presence bit is set. Host agents hold no
copies and are not recorded.

A device request for a line that has no filter entry takes a way of its set. When all ways hold a
line, a victim is chosen among the ways that no transaction holds, and its line is back-invalidated.
SnpInv goes to each device present, dirty data from the exclusive device is written to memory, and
the way goes to the new line at once. The choice of victim is free. A checker accepts the
back-invalidation of any line held in the same set of the same slice, and only when that set was
full. A request for the victim line waits until its back-invalidation has ended. When all ways of
the set are held by transactions, the request waits at the head of its buffer until a transaction of
that set ends.

Rules
-----

Requests, evictions and host accesses to a home line are served by the first row below that
matches, in the decide stage of their slice. "Holders" are the devices present in the filter,
the requester left out. Snoop data from the exclusive holder is always written to memory (home
rule 6), also where the table does not say so, and it replaces the memory read of the row.

.. list-table::
   :header-rows: 1
   :widths: 14 24 62

   * - Operation
     - Filter state
     - Action and result
   * - RdShared
     - exclusive holder
     - SnpData to the holder. Its data, or memory if it returns none, goes to the requester with
       GO and GrantS. The holder stays present without the exclusive bit if it answered RspS.
   * - RdShared
     - holders, none exclusive
     - Read memory, GO with GrantS. The requester becomes present.
   * - RdShared
     - no holder
     - Read memory, GO with GrantE. The requester becomes the exclusive holder.
   * - RdOwn
     - holders
     - SnpInv to all holders. The exclusive holder's data, or memory if there is none, goes to
       the requester with GO and GrantE. The requester becomes the only, exclusive holder.
   * - RdOwn
     - no holder
     - Read memory, GO with GrantE. The requester becomes the exclusive holder.
   * - DirtyEvict
     - requester exclusive
     - Write the data to memory. WbAck once memory has accepted the write. The requester's
       presence and exclusive bits are cleared.
   * - CleanEvict
     - requester present
     - Clear the requester's presence and exclusive bits, WbAck.
   * - DirtyEvict or CleanEvict
     - otherwise
     - Stale. WbAck, and the data is dropped. A requester that is present is cleared.
   * - Host read
     - a holder exclusive
     - SnpProbe to that holder. Its data, or memory if it returns none, is returned on R. The
       filter is unchanged.
   * - Host read
     - otherwise
     - Read memory and return the line on R.
   * - Host write
     - holders
     - SnpInv to all holders. The host bytes are merged over the exclusive holder's data if it
       returns any, and the line is written to memory. The filter entry is freed.
   * - Host write
     - no holder
     - Write memory with the host strobes.

An entry left with no device present is freed. A GO leaves once all snoops of its transaction are
answered and its data is in. Data in an SRSP from a device that is not the exclusive holder is
ignored.

Device-owned regions
--------------------

A RdShared or RdOwn for a line of a region that a device owns is answered GO_ERR, whichever device
sends it, and the filter is not changed. A host access to such a line completes with SLVERR and no
memory access. Evictions and snoop responses are served by the rules above whatever the owner,
so that a line recalled late is not lost.

Memory errors
-------------

A memory read answered SLVERR or DECERR completes the request with GO_ERR (a device request,
without a data beat) or with SLVERR (a host read, with zero data), and the requester is not
recorded in the filter. Snoops already made for the request keep their effect. A memory write
answered SLVERR or DECERR loses its data, and the GO, WbAck or B of its request is not changed.
Both errors are recorded in the error registers.


Host port
=========

Host agents (the CPU complex through its coherent fabric, and DMA engines) reach the shared space
through the host port as I/O-coherent masters. A read returns the current value of the line, also
when a device holds it in M. A write is visible to all later accesses of any agent once its B has
been sent. Because the home keeps no record of host copies, the host fabric must not keep a line of
the shared space in a cache across accesses.

The port serves single-beat transfers of a whole line, with ``len`` 0 and ``size`` 6. The access
covers the line that contains ``addr``, and a write writes the bytes whose strobe is set. The burst
type, ``cache`` and ``prot`` are ignored. An exclusive access (``lock`` set) is performed as a
normal access and answered OKAY, so the port appears as a slave without an exclusive monitor. The
``last`` flag of W is ignored, and each write takes exactly ``len`` + 1 W beats. A write with no
strobe set is performed like any other write. It invalidates the holders, and memory takes the
line of the exclusive holder if that holder returns data, or is left unchanged otherwise.

A write's B is sent once memory has accepted its line on AW and W, which orders the write ahead of
all later accesses to its line. The memory write can still be outstanding then, and a memory write
error is recorded in ``ERR_STATUS`` but not reported on B.

Responses
---------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - SLVERR case
     - Response
   * - ``len`` is not 0 or ``size`` is not 6
     - All beats of the burst, with no memory access. A read returns ``len`` + 1 R beats with
       zero data, the last with ``last`` set.
   * - The line lies in a region that a device owns
     - The beat, with no memory access and zero read data.
   * - A memory read error on a host read
     - The R beat, with zero data.

All other transfers are answered OKAY. The port returns neither EXOKAY nor DECERR.

Ordering
--------

R beats of one ID are returned in the order in which their ARs were accepted, and B responses of one
ID in the order in which their writes were accepted. Their order across IDs is free. A write counts
as accepted in the cycle of its last W beat, which the port takes only after the write's AW. Reads
and writes to one line are performed in the order in which the port accepted them, and a write
accepted in the same cycle as a read counts as older.

Up to 32 reads and 32 writes are outstanding. Because read return space is reserved when the AR is
accepted, a master that holds R back delays only its own reads.


Memory ports
============

Each slice reads and writes whole lines of its own addresses through its master.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Channel
     - Contents
   * - AR
     - ``id`` is the transaction index and ``addr`` the line address with bits [5:0] zero.
       ``len`` is 0, ``size`` 6, ``burst`` INCR, ``lock`` 0, ``cache`` 0b0011 (normal,
       non-cacheable, bufferable) and ``prot`` 0.
   * - R
     - One beat. OKAY or EXOKAY data serves the request. SLVERR or DECERR is a memory read error.
   * - AW
     - ``id`` is the transaction index, and the other fields are as on AR.
   * - W
     - The line with ``last`` set. ``strb`` is all ones, except for a host write whose line no
       device returned data for, which carries the host strobes.
   * - B
     - OKAY or EXOKAY completes the write. SLVERR or DECERR is a memory write error.

The responses can return late and in any order across IDs. A transaction issues at most one read and
one write, and its index is reused only after both have their responses. At most one read and one
write are therefore outstanding per ID. ID 127 carries only the writes of back-invalidations.

The home keeps a line busy until all its memory writes have their responses, so a read or write of
the line is never issued while an earlier write of it is outstanding. The memory system needs no
ordering across IDs, but a write that has its response must be visible to all later reads from any
master, the devices' HBM masters included.


Regions
=======

The region unit holds the home's owner table, reset to all regions owned by the home. It takes
the RegionClaim and RegionRelease messages of all devices through one four-entry queue and
handles them one at a time in arrival order. Messages from two devices that reach it in the same
cycle are taken in either order.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Message
     - Outcome
   * - RegionClaim from device *d* for a region owned by the home
     - The region is recorded as owned by *d* at once. Each line of the region in the filter
       is then recalled with SnpInv to each device present, and dirty data is written to HBM.
       RegionAck is sent once the recall has ended and no transaction on a line of the region is
       left in any slice. By then all writes of the region's lines have their responses.
   * - RegionClaim from the owner
     - RegionAck at once, without ``err``.
   * - RegionClaim of a region that another device owns
     - RegionAck with ``err``. Nothing changes, and a region error is recorded.
   * - RegionRelease from the owner
     - The region returns to the home. RegionAck.
   * - RegionRelease from a device that does not own the region
     - RegionAck with ``err``. Nothing changes, and a region error is recorded.

A claim takes effect for requests decided after the owner table changed. Requests decided
before keep their result, and their lines are recalled before RegionAck. Because the data that a
device writes through its own master before its RegionRelease has its response before the
release, and the home's recall writes have theirs before RegionAck, neither side reads HBM ahead
of the other's last write.


Registers
=========

The registers form an APB4 slave with a 12-bit byte address and 32-bit words. Software sees the
same map in the register header ``sw/chc_home_regs.h``.

Each transfer completes in its access phase without wait states. The address is decoded and the
read data is taken in the setup phase, so a read returns the register as it was in that cycle. A
write takes effect at the end of the access phase, and a byte whose ``apb_pstrb_i`` bit is clear
is not written.

A read has no side effect. A transfer completes with PSLVERR when its offset is not in the map, and
when it writes a read-only register. Its read data is zero, and a refused write changes nothing.
Reserved bits read zero, and writes to them are ignored.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 16 20 10 16 38

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4348_484D
     - Block identity, ASCII "CHHM" from the most significant byte down.
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0100
     - Version 1.1.
   * - 0x008
     - ``CONFIG``
     - RO
     - straps
     - Window base and filter sets.
   * - 0x010
     - ``LINK_STATE``
     - RO
     - 0
     - Link and walk state of each device.
   * - 0x020
     - ``CNT_BACK_INVAL``
     - RO
     - 0
     - Back-invalidations started.
   * - 0x024
     - ``CNT_RECALL``
     - RO
     - 0
     - Recalls started by claims.
   * - 0x028
     - ``CNT_STALE``
     - RO
     - 0
     - Evictions answered as stale.
   * - 0x02C
     - ``CNT_GO_ERR``
     - RO
     - 0
     - GO_ERR answers.
   * - 0x030
     - ``ERR_STATUS``
     - W1C
     - 0
     - Sticky errors.
   * - 0x034
     - ``ERR_FIRST``
     - RO
     - 0
     - Cause and device of the first error.
   * - 0x038
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - Address of the first error, bits [31:0].
   * - 0x03C
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - Address of the first error, bits [47:32].
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Interrupt causes.
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enables.
   * - 0x200 to 0x3FC
     - ``OWNER0`` to ``OWNER127``
     - RO
     - 0
     - Owner table.

The four counters count the events of their kind from reset, in all slices, and saturate at
0xFFFF_FFFF. They are cleared only by reset. A counter and the error registers follow their events
by a few cycles, and a checker compares them while the home is idle.

Fields
------

.. list-table::
   :header-rows: 1
   :widths: 16 10 16 10 48

   * - Register
     - Bits
     - Field
     - Access
     - Meaning
   * - ``VERSION``
     - [31:16]
     - ``MAJOR``
     - RO
     - Major version, 1.
   * - ``VERSION``
     - [15:8]
     - ``MINOR``
     - RO
     - Minor version, 1.
   * - ``CONFIG``
     - [16:0]
     - ``BASE``
     - RO
     - ``hbm_base_i``. The window starts at ``BASE`` times 2 GiB.
   * - ``CONFIG``
     - [31:20]
     - ``SF_SETS``
     - RO
     - ``SfSets`` (2,048 or 64 in the shipped builds).
   * - ``LINK_STATE``
     - [3:0]
     - ``ACTIVE``
     - RO
     - Bit *d* is ``dev_link_active_i`` of device *d*, registered.
   * - ``LINK_STATE``
     - [11:8]
     - ``WALK``
     - RO
     - Bit *d* is set from the cycle after ``ACTIVE`` bit *d* falls until the directory walk of
       device *d* has ended, also while it waits behind the walk of another device. A fall before
       ``INIT_DONE`` needs no walk and sets nothing.
   * - ``LINK_STATE``
     - [16]
     - ``INIT_DONE``
     - RO
     - The init walk of all slices has ended.
   * - ``CNT_BACK_INVAL``
     - [31:0]
     - ``COUNT``
     - RO
     - Filter entries taken for a new line whose old line had to be back-invalidated.
   * - ``CNT_RECALL``
     - [31:0]
     - ``COUNT``
     - RO
     - Lines of a claimed region recalled from the filter.
   * - ``CNT_STALE``
     - [31:0]
     - ``COUNT``
     - RO
     - DirtyEvict and CleanEvict messages answered as stale.
   * - ``CNT_GO_ERR``
     - [31:0]
     - ``COUNT``
     - RO
     - GO_ERR answers, for a device-owned line or after a memory read error.
   * - ``ERR_STATUS``
     - [3:0]
     - ``PROTOCOL``
     - W1C
     - Bit *d* is set when a message of device *d* was unexpected (causes 0 to 4 and 8 below).
   * - ``ERR_STATUS``
     - [4]
     - ``MEM_READ``
     - W1C
     - A memory read returned SLVERR or DECERR.
   * - ``ERR_STATUS``
     - [5]
     - ``MEM_WRITE``
     - W1C
     - A memory write returned SLVERR or DECERR.
   * - ``ERR_STATUS``
     - [6]
     - ``REGION``
     - W1C
     - A region message was refused.
   * - ``ERR_FIRST``
     - [3:0]
     - ``CAUSE``
     - RO
     - Cause code of the first error, from the table below.
   * - ``ERR_FIRST``
     - [9:8]
     - ``DEVICE``
     - RO
     - Device of the first error for causes 0 to 4, 7 and 8, zero for causes 5 and 6.
   * - ``ERR_FIRST``
     - [31]
     - ``VALID``
     - RO
     - An error has been captured since reset.
   * - ``ERR_ADDR_LO``
     - [31:0]
     - ``ADDR``
     - RO
     - Bits [31:0] of the address of the first error.
   * - ``ERR_ADDR_HI``
     - [15:0]
     - ``ADDR``
     - RO
     - Bits [47:32] of the address of the first error.
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - [0]
     - ``ERROR``
     - W1C, RW
     - Set by each error recorded, also when its bit in ``ERR_STATUS`` is already set.
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - [1]
     - ``WALK_DONE``
     - W1C, RW
     - Set when a bit of ``LINK_STATE.WALK`` falls.
   * - ``OWNERn``
     - [4j+2:4j]
     - ``OWNER``
     - RO
     - Owner code of region 8n+j, for j from 0 to 7. Bit 4j+3 reads zero.

Errors and interrupts
---------------------

.. list-table::
   :header-rows: 1
   :widths: 8 22 36 34

   * - Cause
     - Name
     - Event
     - Address captured
   * - 0
     - ``ErrReservedOp``
     - REQ with opcode 6 or 7
     - zero
   * - 1
     - ``ErrEdatOrphan``
     - EDAT beat with no DirtyEvict of its tag in its cycle
     - zero
   * - 2
     - ``ErrEvictNoData``
     - DirtyEvict with no EDAT beat of its tag in its cycle
     - the line of the DirtyEvict
   * - 3
     - ``ErrSrspUnexpected``
     - SRSP with no snoop outstanding to its device
     - zero
   * - 4
     - ``ErrReqHeld``
     - RdShared from a device present, RdOwn from the exclusive holder
     - the line of the request
   * - 5
     - ``ErrMemRead``
     - R with SLVERR or DECERR
     - the line as sent on AR
   * - 6
     - ``ErrMemWrite``
     - B with SLVERR or DECERR
     - the line as sent on AW
   * - 7
     - ``ErrRegionRefused``
     - RegionAck with ``err``
     - the base of the region, with bits [20:0] zero
   * - 8
     - ``ErrCreditOverflow``
     - REQ, EDAT or SRSP beyond the credits the device holds
     - the line of a REQ, zero for an SRSP

Recording an error sets its bit in ``ERR_STATUS`` and sets ``IRQ_STATUS.ERROR``. An error is
first when ``ERR_STATUS`` is zero in the cycle in which the error is recorded, after any software
clear of that cycle. Its cause and device are then loaded into ``ERR_FIRST`` and its address into
``ERR_ADDR_LO`` and ``ERR_ADDR_HI``, and they hold until a later error is first. When several
errors are recorded in one cycle, the first is taken from the device links in device order, then
the slices in slice order, then the region unit. When the hardware sets a W1C bit in the cycle in
which software clears it, the bit stays set.

A GO_ERR for a device-owned line and an SLVERR on the host port for an illegal burst or a
device-owned line record nothing. A memory read error is recorded once, whatever it answers.


Throughput and latency
======================

The targets below are measured at the top level with four instances, R and B always accepted,
and the memory models set so that a device's request sees a 120-cycle round trip.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measurement
     - Target
   * - Four instances streaming read misses at once, every victim dirty
     - 0.45 lines per cycle per instance
   * - Snoop that meets no conflict at the device, from ``dev_snp_valid_o`` to the device's
       ``srsp_valid_o``
     - at most 12 cycles


Requests that meet
==================

The table gives the outcome wherever two requests can meet on one line or resource. Where it says
the order is free, either order is correct and a checker must accept both. All agents see the
requests on one line in one order.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Requests from two devices for one line
     - Served one at a time in the order in which their slice decides them. A request that finds the
       line busy waits behind the last one waiting, and waiting requests are served in arrival
       order. For requests that reach the home in the same cycle the order is free. Each request
       sees the filter as the one before it left it.
   * - A device request and a host access to one line
     - Served one at a time as above, and the order is free. A host access accepted after the
       device received its GO is served after it, and a device request sent after the host's B or
       R is served after the host access.
   * - A host read and a host write to one line
     - Performed in the order in which the port accepted them. A write accepted in the same cycle
       as the read counts as older.
   * - Two host writes to one line
     - Performed in the order in which the port accepted them, whatever their IDs.
   * - A request and a back-invalidation of its line
     - The request waits until the back-invalidation has ended, with its memory write answered,
       and is then served from a filter that no longer holds the line. An eviction of the line
       waits the same way and is then stale.
   * - An eviction and a snoop of one line, crossing
     - The device answers the snoop from its ordering table. After SnpInv or SnpData the device
       no longer holds the line, and its eviction, served later, is stale. After SnpProbe it still
       holds it, and its DirtyEvict is written to memory. An eviction served before the snoop's
       transaction leaves the device out of that transaction's snoops.
   * - A request in the cycle in which the transaction ahead on its line ends
     - The request is served at once, as if nothing were ahead of it.
   * - A memory write and a later request of the same line
     - The later request is served only after the write has its response, so its memory read
       returns the written data.
   * - A new line for a filter set whose ways are all held by transactions
     - The request waits at the head of its buffer, with later messages from its device to that
       slice, until a transaction of the set ends.
   * - A full transaction table
     - New messages wait at the head of their buffers and keep their credits. Because one entry of
       each slice is kept for back-invalidations, a request that needs one is served in the end.
   * - A RegionClaim and requests for lines of its region
     - A request decided before the claim takes effect is served and its line recalled before
       RegionAck. A later one gets GO_ERR or SLVERR. Seen from the ports, a request answered
       before the RegionClaim was sent is served, and a request sent after RegionAck is refused.
       For a request between the two either outcome is correct. Evictions are served in all
       cases.
   * - A RegionRelease and requests for lines of its region
     - Refused before the release takes effect and served after. Seen from the ports, a request
       sent after RegionAck is served, and for a request sent before it either outcome is
       correct.
   * - Region messages from two devices
     - Handled one at a time in arrival order, each after the one ahead of it has ended.
   * - A device reset and traffic of other agents
     - Given under Reset. Other devices and the host go on. Requests for lines that the reset
       device held are served without snooping it.
   * - A device reset during its own claim or release
     - The claim or release is abandoned without RegionAck, and the region returns to the home.
   * - Two SRSP for one transaction, from different devices
     - Taken in any order.
   * - R and B of the memory ports
     - Taken in any order across IDs.
   * - An access in the first cycle after a home reset
     - A host AR, AW or W waits at its channel until the init walk ends. No device can send,
       because the home has returned no credits. An APB transfer is accepted.


Reset
=====

Reset of the home
-----------------

``rst_ni`` resets the whole home. The snoop filter, the transactions, the owner table and the
registers are lost with it, and all regions return to the home. The devices must be reset with the
home, because the home keeps no record of the lines that they hold. Because AXI4 has no abort, the
host masters and the memory controller ports must be reset with it too.

While ``rst_ni`` is low no port accepts a transfer. ``host_aw_ready_o``, ``host_w_ready_o``,
``host_ar_ready_o``, ``mem_b_ready_o``, ``mem_r_ready_o`` and ``apb_pready_o`` are low, all valid
and credit outputs are low, and ``irq_o`` is low.

When ``rst_ni`` rises, each slice clears its filter, one set per cycle. Until all slices have
finished, the host port keeps its ready signals low and no device gets a credit. APB transfers are
accepted from the first cycle after the release, and ``LINK_STATE.INIT_DONE`` shows the end of the
walk. A device whose ``dev_link_active_i`` is high at that point gets its credits. If it was not
reset with the home, it can still hold lines that the filter does not list, and those lines are no
longer coherent.

Reset of a device
-----------------

When ``dev_link_active_i`` of device *d* falls, the home applies home rule 9 of the protocol
specification as follows.

* Messages of *d* held in the home are discarded without credit returns, and messages that
  arrive from *d* while its link is down are dropped.
* Messages to *d* that have not left are dropped, and the home's credits toward *d* go to zero.
* The transactions requested by *d* are discarded. Their snoops to other devices are still collected
  and their data is written to memory, but no GO, GO_ERR or WbAck is sent. A memory write that it
  has issued completes, and a DirtyEvict whose write has not been issued is lost.
* Each snoop to *d*, outstanding or new, counts as answered RspI at once.
* The regions owned by *d* return to the home, and a claim or release of *d* in progress is
  abandoned without RegionAck. Recalls that the claim has started run to their end.
* From the cycle after the fall until the directory walk of *d* ends, the home treats the
  presence bits of *d* as clear. No request of another agent waits on *d*, however long its
  reset lasts. An entry whose only devices present are such devices is treated as empty, so a new
  line can take its way without a back-invalidation, and ``CNT_BACK_INVAL`` does not count it.
* The directory walk visits all sets of all slices, clears the presence and exclusive bits of
  *d* and frees entries left with no device present. It runs beside normal traffic and ends in a
  bounded time. ``LINK_STATE.WALK`` shows it, and ``IRQ_STATUS.WALK_DONE`` is set when it ends.
* The home returns the full initial credits of *d* only when ``dev_link_active_i`` is high again
  and the walk has ended, so a request of *d* never meets its old presence bits.

The data that *d* held dirty is lost. For a line that *d* held in M, whose DirtyEvict was not yet
acknowledged, or whose snoop answer with data from *d* had not yet been written to memory at the
fall, memory holds either its value before *d* took the line or the data that *d* sent, and a
checker must accept both. An answer still on its way through the home when the fall takes effect
is dropped, so the transaction that snooped *d* goes on with memory's value.
