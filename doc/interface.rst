======================
Chiclayo-DCC interface
======================

Chiclayo-DCC is a write-back, write-allocate coherent device cache of 1 MiB with 64-byte lines,
organized as four banks of 256 sets by 16 ways. One instance serves one compute cluster through an
AXI4 slave. It keeps coherence with the host home agent over a credited message link and reaches
the HBM regions that it owns through an AXI4 master without host messages. Software flips region
ownership through APB4 registers.

All ports are synchronous to ``clk_i`` (333 MHz). Types, widths and encodings are those of the
``chc_pkg`` package. Packed structures are listed from the most significant field down, as they
are declared.


Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Parameter
     - Default
     - Meaning
   * - ``Sets``
     - 256
     - Sets per bank, a power of two from 16 to 256. The layout run uses 16 (64 KiB per
       instance).
   * - ``RspCredits``
     - 8
     - Credits that the device returns to the home on RSP after the link comes up, 1 to 8.
   * - ``FillCredits``
     - 8
     - Credits returned on FDAT, 1 to 8.
   * - ``SnpCredits``
     - 8
     - Credits returned on SNP, 1 to 8. The snoop queue has this many entries.


Addresses
=========

Addresses are 48-bit byte addresses, and a line address is bits [47:6]. The bank is bits [7:6]
and the set is the next log2(``Sets``) bits (bits [15:8] at 256 sets). The tag is the rest of the
line address. Byte *k* of a line is carried on bits [8k+7:8k] of each 512-bit data field.

The HBM window is 2 GiB. An address lies in the window when its bits [47:31] equal
``hbm_base_i``. Bits [30:21] give the region index, so the window holds 1,024 regions of 2 MiB.
Each region is owned by the home or by one instance, and each instance keeps its
view of that ownership in an owner table. Owner codes are ``3'b000`` for the home and ``{1'b1, n}`` for
instance *n*. An address outside the window always belongs to the home.

Seen from one instance, a line is one of the following:

* local, when its region is owned by this instance. It is read from and written back to HBM
  through the master, with no link traffic.
* foreign, when its region is owned by another instance. Cluster accesses to it are refused.
* a home line in all other cases. It is kept coherent through the link.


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
     - Single clock of the instance.
   * - ``rst_ni``
     - in
     - 1
     - Active low. Asserted asynchronously, released synchronously to ``clk_i`` by a reset
       synchronizer outside the block.
   * - ``instance_id_i``
     - in
     - ``inst_id_t`` (2)
     - Instance number. Static while ``rst_ni`` is high.
   * - ``hbm_base_i``
     - in
     - ``window_base_t`` (17)
     - Bits [47:31] of the HBM window base. Static while ``rst_ni`` is high.

Cluster AXI4 slave
------------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Timing and use
   * - ``s_aw_valid_i``, ``s_aw_i``
     - in
     - 1, ``axi_ax_t`` (75)
     - Write address, AXI4 handshake.
   * - ``s_aw_ready_o``
     - out
     - 1
     - Low in reset and during the init walk.
   * - ``s_w_valid_i``, ``s_w_i``
     - in
     - 1, ``axi_w_t`` (577)
     - Write data.
   * - ``s_w_ready_o``
     - out
     - 1
     - Low in reset and during the init walk.
   * - ``s_b_valid_o``, ``s_b_o``
     - out
     - 1, ``axi_b_t`` (8)
     - Write response.
   * - ``s_b_ready_i``
     - in
     - 1
     -
   * - ``s_ar_valid_i``, ``s_ar_i``
     - in
     - 1, ``axi_ax_t`` (75)
     - Read address.
   * - ``s_ar_ready_o``
     - out
     - 1
     - Low in reset and during the init walk.
   * - ``s_r_valid_o``, ``s_r_o``
     - out
     - 1, ``axi_r_t`` (521)
     - Read data.
   * - ``s_r_ready_i``
     - in
     - 1
     -

Host link signals
-----------------

Each channel has a valid, a packed message and a one-bit credit return in the opposite
direction. The device drives ``req``, ``edat`` and ``srsp`` from output registers and registers
``rsp``, ``fdat`` and ``snp`` before use.

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Timing and use
   * - ``req_valid_o``, ``req_msg_o``
     - out
     - 1, ``req_msg_t`` (51)
     - Requests, evictions and region messages. One message per cycle with valid high.
   * - ``req_credit_i``
     - in
     - 1
     - One credit per cycle high.
   * - ``edat_valid_o``, ``edat_msg_o``
     - out
     - 1, ``dat_msg_t`` (518)
     - Eviction data.
   * - ``edat_credit_i``
     - in
     - 1
     -
   * - ``srsp_valid_o``, ``srsp_msg_o``
     - out
     - 1, ``srsp_msg_t`` (524)
     - Snoop responses.
   * - ``srsp_credit_i``
     - in
     - 1
     -
   * - ``rsp_valid_i``, ``rsp_msg_i``
     - in
     - 1, ``rsp_msg_t`` (11)
     - Responses from the home.
   * - ``rsp_credit_o``
     - out
     - 1
     - Low while ``link_active_o`` is low.
   * - ``fdat_valid_i``, ``fdat_msg_i``
     - in
     - 1, ``dat_msg_t`` (518)
     - Fill data.
   * - ``fdat_credit_o``
     - out
     - 1
     - Low while ``link_active_o`` is low.
   * - ``snp_valid_i``, ``snp_msg_i``
     - in
     - 1, ``snp_msg_t`` (53)
     - Snoops.
   * - ``snp_credit_o``
     - out
     - 1
     - Low while ``link_active_o`` is low.
   * - ``link_active_o``
     - out
     - 1
     - Registered. Rises one cycle after the init walk ends and falls asynchronously when
       ``rst_ni`` is asserted.

HBM AXI4 master
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Timing and use
   * - ``m_aw_valid_o``, ``m_aw_o``
     - out
     - 1, ``axi_ax_t`` (75)
     - Write address of a local eviction.
   * - ``m_aw_ready_i``
     - in
     - 1
     -
   * - ``m_w_valid_o``, ``m_w_o``
     - out
     - 1, ``axi_w_t`` (577)
     - Write data, one beat per write.
   * - ``m_w_ready_i``
     - in
     - 1
     -
   * - ``m_b_valid_i``, ``m_b_i``
     - in
     - 1, ``axi_b_t`` (8)
     - Write response.
   * - ``m_b_ready_o``
     - out
     - 1
     - Low in reset and in the first cycle after it, high otherwise.
   * - ``m_ar_valid_o``, ``m_ar_o``
     - out
     - 1, ``axi_ax_t`` (75)
     - Read address of a local miss.
   * - ``m_ar_ready_i``
     - in
     - 1
     -
   * - ``m_r_valid_i``, ``m_r_i``
     - in
     - 1, ``axi_r_t`` (521)
     - Read data, one beat per read.
   * - ``m_r_ready_o``
     - out
     - 1
     - Low in reset and in the first cycle after it. Also low while the master holds two read
       beats that FDAT beats keep from the fill buffer.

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
     - Registered level. High while ``IRQ_STATUS`` and ``IRQ_ENABLE`` have a bit set in common.
       Low in reset.

AXI4 structures
---------------

The slave and the master use the same structures. QoS, region and user signals are not carried.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Structure
     - Fields, most significant first
   * - ``axi_ax_t`` (75)
     - ``id`` [74:69], ``addr`` [68:21], ``len`` [20:13], ``size`` [12:10], ``burst`` [9:8],
       ``lock`` [7], ``cache`` [6:3], ``prot`` [2:0]
   * - ``axi_w_t`` (577)
     - ``data`` [576:65], ``strb`` [64:1], ``last`` [0]
   * - ``axi_b_t`` (8)
     - ``id`` [7:2], ``resp`` [1:0]
   * - ``axi_r_t`` (521)
     - ``id`` [520:515], ``data`` [514:3], ``resp`` [2:1], ``last`` [0]

``burst`` is encoded as FIXED 0, INCR 1 and WRAP 2. ``resp`` is encoded as OKAY 0, EXOKAY 1,
SLVERR 2 and DECERR 3.


Cluster port
============

Bursts and beats
----------------

The data bus is as wide as a line, so the port turns each beat into one line operation. It
accepts INCR, WRAP and FIXED bursts of 1 to 256 beats with any size from 1 to 64 bytes, and it
computes the address of each beat by the AXI4 rules. A read beat returns the whole line that contains its
address, on all byte lanes. A write beat writes the bytes whose strobe is set. The port does not
mask strobes by size or address, so a strobe set outside the lanes of a narrow beat still writes
its byte. A write beat with no strobe set completes without a cache access.

The port checks the AXI4 rules below. It answers each beat of a burst that breaks one of them
with SLVERR and makes no cache access.

* The burst type is not 3.
* The size is not 7 (128 bytes, wider than the bus).
* A WRAP burst has 2, 4, 8 or 16 beats and an address aligned to its size.

Other illegal bursts, such as a FIXED burst of more than 16 beats or an INCR burst that crosses a
4 KiB boundary, are not checked and are carried out beat by beat.

An exclusive access (``lock`` set) is performed and answered as a normal access. Each of its
beats gets SLVERR in the cases given under Responses and OKAY otherwise, and EXOKAY is never
returned, so the port appears to a master as a slave without an exclusive monitor. ``cache`` and
``prot`` are ignored.

The owner table is looked up for each beat. A beat to a foreign line completes with SLVERR and
no cache access, also when it is a write beat with no strobe set. The beats of one burst can therefore get different responses when the burst
crosses a region boundary.

Responses
---------

A beat is answered OKAY unless one of the cases below applies. The read data of a beat
answered SLVERR is zero.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - SLVERR case
     - Beats answered SLVERR
   * - Illegal burst
     - All beats of the burst.
   * - Line of a region owned by another instance
     - That beat.
   * - The home answers GO_ERR to the line's request
     - All read and write beats waiting on that line's miss.
   * - The HBM read of a local miss returns SLVERR or DECERR
     - All read and write beats waiting on that line's miss.

The home answers GO_ERR when it holds the line's region as owned by a device, for example when
this instance's owner table is older than the home's view. A write burst gets SLVERR on B when
any of its beats got SLVERR, and OKAY otherwise. The port does not return DECERR.

Each write beat completes with OKAY or SLVERR on its own, and a completed beat is not undone. A
beat that completed OKAY is written also when B is SLVERR because another beat of the burst
failed, and a beat that completed SLVERR writes none of its bytes. B does not tell the master
which beats were written.

A write beat that reaches the cache completes OKAY only once its line is held in E or M with the
beat's bytes merged. When B is sent, the beats of the burst that completed OKAY are therefore
visible to all agents, and a read that any agent starts afterwards returns those bytes or newer
ones.

Ordering
--------

The 6-bit ID gives 64 IDs. R beats of one ID are returned in the order in which their ARs were
accepted, and within a burst in beat order, with ``last`` set on the final beat. Across IDs the
port picks the oldest waiting beat of each ID in round-robin order, first among groups of eight
IDs (0 to 7, 8 to 15 and so on) and then among the IDs of the chosen group, so R beats of
different IDs can interleave. B responses of one ID are returned in the order in which their AWs
were accepted, and their order across IDs is free.

Ready behaviour
---------------

AR and AW are accepted at up to one per cycle each and W at up to one beat per cycle.
``s_w_ready_o`` can stay low until the AW of the burst that the beat belongs to has been
accepted. The ready signals also fall while internal resources are busy (all 128 read slots or
all 128 write-burst entries in use; a slot is freed when its R beat enters the port's output
buffer and an entry when its B does, so a master can have more beats and bursts outstanding than
that) and while a flip holds a burst at its channel. A burst held at the head of a channel also
holds the bursts behind it. While all 64 trackers are busy, misses wait, and whether hits wait
behind them is free.

A miss that waits for a table entry, for example while the home withholds WbAck, waits inside the
cache and holds up no other beat, so hits, fills and snoops of every bank go on. Each bank has
room for 128 waiting read beats and 128 waiting write beats. A read beat always finds room,
because the port has 128 read slots. A waiting write beat keeps its write-burst entry, so a master
of single-beat writes waits only at the port's limit of 128 write bursts. Write beats beyond the
128 that wait in one bank (possible with bursts of several beats) queue at the bank, and once
seven more of them have queued the W channel waits, because W beats are taken in order. Later
write beats of every bank then wait too, while read beats go on. While four read misses of one
bank wait for trackers, that bank takes no further read beats, and because read beats are taken
in order, the read channel then waits as well. Four write misses of one bank that wait for
trackers hold its write beats and the W channel in the same way.

The master must accept R and B in finite time, although a held R or B does not stop the block
from answering snoops.

In reset and until the init walk ends, ``s_aw_ready_o``, ``s_w_ready_o`` and ``s_ar_ready_o``
are low and no R or B is sent.


Host link
=========

Channels
--------

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Channel
     - Direction
     - Messages
   * - REQ
     - device to home
     - RdShared, RdOwn, CleanEvict, DirtyEvict, RegionClaim, RegionRelease
   * - EDAT
     - device to home
     - Data of a DirtyEvict
   * - SRSP
     - device to home
     - RspI, RspS, RspV, with or without data
   * - RSP
     - home to device
     - GO, GO_ERR, WbAck, RegionAck
   * - FDAT
     - home to device
     - Fill data for a GO
   * - SNP
     - home to device
     - SnpInv, SnpData, SnpProbe

A valid high for one cycle carries one message, and a credit input or output high for one cycle
returns one credit. A sender sends only while it holds a credit and spends one per message. The
meaning of each message and the rules that the home follows are given in the protocol
specification.

Message formats
---------------

.. list-table:: REQ, ``req_msg_t`` (51 bits)
   :header-rows: 1
   :widths: 12 12 76

   * - Field
     - Bits
     - Contents
   * - ``op``
     - [50:48]
     - ``req_op_e``: RdShared 0, RdOwn 1, CleanEvict 2, DirtyEvict 3, RegionClaim 4,
       RegionRelease 5. Codes 6 and 7 are not sent.
   * - ``addr``
     - [47:6]
     - Line address. A region message carries the region index in ``addr`` [9:0] (message bits
       [15:6]) with the other bits zero.
   * - ``tag``
     - [5:0]
     - Tracker index for RdShared and RdOwn, table entry index for an eviction, zero for a region
       message.

.. list-table:: EDAT and FDAT, ``dat_msg_t`` (518 bits)
   :header-rows: 1
   :widths: 12 12 76

   * - Field
     - Bits
     - Contents
   * - ``tag``
     - [517:512]
     - Table entry index on EDAT (equal to the tag of its DirtyEvict), tracker index on FDAT.
   * - ``data``
     - [511:0]
     - The line.

.. list-table:: RSP, ``rsp_msg_t`` (11 bits)
   :header-rows: 1
   :widths: 12 12 76

   * - Field
     - Bits
     - Contents
   * - ``op``
     - [10:8]
     - ``rsp_op_e``: GO 0, GO_ERR 1, WbAck 2, RegionAck 3. Codes 4 to 7 are reserved.
   * - ``grant``
     - [7]
     - ``grant_e`` on GO: GrantS 0, GrantE 1. Ignored on other messages.
   * - ``err``
     - [6]
     - On RegionAck, 1 when the claim or release was refused. Ignored on other messages.
   * - ``tag``
     - [5:0]
     - Tracker index for GO and GO_ERR, table entry index for WbAck. Ignored on RegionAck.

.. list-table:: SNP, ``snp_msg_t`` (53 bits)
   :header-rows: 1
   :widths: 12 12 76

   * - Field
     - Bits
     - Contents
   * - ``op``
     - [52:51]
     - ``snp_op_e``: SnpInv 0, SnpData 1, SnpProbe 2. Code 3 is reserved.
   * - ``addr``
     - [50:9]
     - Line address.
   * - ``tag``
     - [8:0]
     - Home snoop tag, returned in the response.

.. list-table:: SRSP, ``srsp_msg_t`` (524 bits)
   :header-rows: 1
   :widths: 12 12 76

   * - Field
     - Bits
     - Contents
   * - ``op``
     - [523:522]
     - ``srsp_op_e``: RspI 0, RspS 1, RspV 2. Code 3 is not sent.
   * - ``has_data``
     - [521]
     - 1 when ``data`` carries the line.
   * - ``tag``
     - [520:512]
     - Home snoop tag of the snoop being answered.
   * - ``data``
     - [511:0]
     - The line, valid when ``has_data`` is set.

Sending and receiving
---------------------

A DirtyEvict is sent on REQ and its data on EDAT in the same cycle, so it needs a credit on both
channels. A CleanEvict carries no data. Snoop responses never wait for REQ or EDAT credits.

An RSP is applied to its tracker or table entry in the cycle after it arrives at the port, and
fill data is written to the fill buffer in the cycle after it arrives. When an RSP and a SNP
arrive in the same cycle, the RSP is applied first. Each GO is followed by one FDAT beat with the
same tag, which can arrive before or after the GO. GO_ERR has no data beat.

A message that no state expects is dropped and recorded as a protocol error in ``ERR_STATUS``.
Its credit is still returned. The unexpected messages are:

* GO or GO_ERR for a free tracker, for a tracker that has not issued its request or that reads a
  local line from HBM, or a second GO for one request,
* FDAT for a free tracker, for a tracker that has not issued its request, that reads a local line
  or that has had GO_ERR, or a second data beat for one request,
* WbAck for a free table entry, for an entry whose eviction has not been sent, or for an entry
  written to HBM,
* RegionAck while no region message is outstanding,
* a reserved RSP opcode, or SNP opcode 3 (which gets no SRSP).

Credits
-------

Credit counters on both sides start at zero after reset. The device counts the credits that it
holds on REQ, EDAT and SRSP in 6-bit counters, so the home must never let the device hold more
than 63 credits on a channel.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Channel
     - Initial credits
     - Returned by the receiver
   * - REQ
     - at least 16, from the home
     - When the home takes the message into its own tracking.
   * - EDAT
     - at least 8, from the home
     - When the home takes the data into its own tracking.
   * - SRSP
     - at least 8, from the home
     - When the home has taken the response.
   * - RSP
     - ``RspCredits``, from the device
     - At the earliest in the cycle after the RSP is applied, also for an RSP dropped as
       unexpected.
   * - FDAT
     - ``FillCredits``, from the device
     - At the earliest in the cycle after the beat is written to the fill buffer or dropped as
       unexpected.
   * - SNP
     - ``SnpCredits``, from the device
     - Only once the snoop has been answered, at the earliest with its ``srsp_valid_o``. A
       snoop with the reserved opcode returns its credit without an answer.

``link_active_o`` is low in reset and during the init walk, and rises one cycle after the walk
ends. In the next cycle the device starts to return its initial credits, one pulse per cycle on
each of ``rsp_credit_o``, ``fdat_credit_o`` and ``snp_credit_o``. Credits owed for later
messages queue behind the initial ones on the same output and leave at one pulse per cycle. The
home returns its own initial credits once it sees ``link_active_o`` high. While
``link_active_o`` is low the device sends nothing, returns no credits, and drops all messages
and credit pulses that arrive.


HBM master
==========

The master serves local lines only. It reads a line for a tracker and writes a line for a table
entry, one 64-byte beat per transfer.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Channel
     - Contents
   * - AR
     - ``id`` is the tracker index and ``addr`` the line address with bits [5:0] zero. ``len``
       is 0, ``size`` 6, ``burst`` INCR, ``lock`` 0, ``cache`` 0b0011 (normal, non-cacheable,
       bufferable) and ``prot`` 0.
   * - R
     - One beat with ``last`` set. OKAY or EXOKAY data fills the line. SLVERR or DECERR answers
       the requests waiting on the line with SLVERR and records an HBM read error.
   * - AW
     - ``id`` is the table entry index, and the other fields are as on AR.
   * - W
     - The line, with ``strb`` all ones and ``last`` set.
   * - B
     - Always accepted. OKAY or EXOKAY retires the table entry. SLVERR or DECERR also retires
       it, so the line's data is lost, and records an HBM write error.

AW and W of a write are offered in the same cycle and handshake independently. W beats follow
the order of their AWs, and while AW is held up to two W beats can be accepted ahead of their
addresses.

At most one read and one write are outstanding per ID, so the controller can return responses in
any order. A read of a line is issued only after the B of any earlier write of that line, so the
controller needs no ordering between IDs. A read issued after the B of a write must return the
data of that write.


Registers
=========

The registers and the flip sequencer are part of the ownership unit. The register file is an
APB4 slave with a 12-bit byte address and 32-bit words. Software sees the same map in the
register header ``sw/chc_dcc_regs.h``.

Every transfer completes in its access phase without wait states. The address is decoded and the
read data is taken in the setup phase, so a read returns the register as it was in that cycle. A
write takes effect at the end of the access phase, and a byte whose ``apb_pstrb_i`` bit is clear
is not written.

A transfer completes with PSLVERR in the cases below. Its read data is zero, and a refused write
changes no register.

* The offset is not in the register map.
* A write to ``FLIP_CTRL`` sets ``START`` while ``BUSY`` is set in the setup phase.
* A write to ``FLIP_CTRL`` sets ``START`` while the ``OWNER`` that the field would hold after the
  write is 1, 2 or 3.

A write to a read-only register or field is ignored and completes without error. Reserved bits
read zero.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 16 18 10 18 38

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4348_4344
     - Block identity, ASCII "CHCD" from the most significant byte down.
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0000
     - Version 1.0.
   * - 0x008
     - ``CONFIG``
     - RO
     - straps
     - Instance and sets.
   * - 0x00C
     - ``WINDOW``
     - RO
     - strap
     - HBM window base.
   * - 0x010
     - ``FLIP_CTRL``
     - RW
     - 0
     - Flip region, new owner and start.
   * - 0x014
     - ``FLIP_STATUS``
     - RO
     - 0
     - Flip busy, step and result.
   * - 0x018
     - ``FLIP_COUNT``
     - RO
     - 0
     - Lines removed by the last flip.
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Interrupt causes.
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enables.
   * - 0x030
     - ``ERR_STATUS``
     - W1C
     - 0
     - Sticky errors.
   * - 0x034
     - ``ERR_FIRST``
     - RO
     - 0
     - Cause of the first error.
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
   * - 0x200 to 0x3FC
     - ``OWNER0`` to ``OWNER127``
     - RO
     - 0
     - Owner table.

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
     - [15:0]
     - ``MINOR``
     - RO
     - Minor version, 0.
   * - ``CONFIG``
     - [1:0]
     - ``INSTANCE``
     - RO
     - ``instance_id_i``.
   * - ``CONFIG``
     - [24:16]
     - ``SETS``
     - RO
     - ``Sets`` (256 or 16 in the shipped builds).
   * - ``WINDOW``
     - [16:0]
     - ``BASE``
     - RO
     - ``hbm_base_i``. The window starts at ``BASE`` times 2 GiB.
   * - ``FLIP_CTRL``
     - [9:0]
     - ``REGION``
     - RW
     - Region to flip.
   * - ``FLIP_CTRL``
     - [18:16]
     - ``OWNER``
     - RW
     - New owner code (0 for the home, 4 to 7 for instances 0 to 3).
   * - ``FLIP_CTRL``
     - [31]
     - ``START``
     - WO
     - Writing 1 with byte 3 enabled starts a flip with the ``REGION`` and ``OWNER`` that the
       register holds after the write. Reads 0.
   * - ``FLIP_STATUS``
     - [0]
     - ``BUSY``
     - RO
     - A flip is running.
   * - ``FLIP_STATUS``
     - [1]
     - ``DONE``
     - RO
     - The last flip finished and the new owner was written.
   * - ``FLIP_STATUS``
     - [2]
     - ``ERROR``
     - RO
     - The last flip was refused by RegionAck and the owner was left unchanged.
   * - ``FLIP_STATUS``
     - [6:4]
     - ``STEP``
     - RO
     - Step of the running flip: 0 idle, 1 waiting for the init walk, 2 draining, 3 walking the
       sets, 4 waiting for table entries to retire, 5 sending the region message or waiting for
       RegionAck.
   * - ``FLIP_COUNT``
     - [15:0]
     - ``WRITTEN_BACK``
     - RO
     - Dirty lines of the region evicted by the walk. A line is counted when it leaves its way,
       so a line whose HBM write fails afterwards is counted, and the failure is recorded as
       ``ERR_STATUS.HBM_WRITE``. A line of the region that another miss evicts as its victim
       during the flip is not counted.
   * - ``FLIP_COUNT``
     - [31:16]
     - ``INVALIDATED``
     - RO
     - Clean lines of the region invalidated by the walk, counted in the same way.
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - [0]
     - ``FLIP_DONE``
     - W1C, RW
     - Set when a flip ends, whether it succeeded or was refused.
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - [1]
     - ``ERROR``
     - W1C, RW
     - Set by every error that ``ERR_STATUS`` records, also when its bit there is already set.
   * - ``ERR_STATUS``
     - [0]
     - ``PROTOCOL``
     - W1C
     - An unexpected or reserved link message was dropped. Set together with one or more of
       bits [12:8].
   * - ``ERR_STATUS``
     - [1]
     - ``HBM_READ``
     - W1C
     - An HBM read returned SLVERR or DECERR.
   * - ``ERR_STATUS``
     - [2]
     - ``HBM_WRITE``
     - W1C
     - An HBM write returned SLVERR or DECERR.
   * - ``ERR_STATUS``
     - [3]
     - ``REGION_ACK``
     - W1C
     - A RegionAck refused a claim or release.
   * - ``ERR_STATUS``
     - [8]
     - ``RESERVED_OP``
     - W1C
     - An RSP with opcode 4 to 7 or a SNP with opcode 3 arrived.
   * - ``ERR_STATUS``
     - [9]
     - ``UNEXP_RACK``
     - W1C
     - A RegionAck arrived while no region message was outstanding.
   * - ``ERR_STATUS``
     - [10]
     - ``UNEXP_WBACK``
     - W1C
     - An unexpected WbAck arrived.
   * - ``ERR_STATUS``
     - [11]
     - ``UNEXP_DATA``
     - W1C
     - An unexpected FDAT beat arrived.
   * - ``ERR_STATUS``
     - [12]
     - ``UNEXP_GO``
     - W1C
     - An unexpected GO or GO_ERR arrived.
   * - ``ERR_FIRST``
     - [2:0]
     - ``CAUSE``
     - RO
     - Cause of the first error: 0 none, 1 protocol, 2 HBM read, 3 HBM write, 4 RegionAck.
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
   * - ``OWNERn``
     - [4j+2:4j]
     - ``OWNER``
     - RO
     - Owner code of region 8n+j, for j from 0 to 7. Bit 4j+3 reads zero.

Errors and interrupts
---------------------

The block records the errors that ``ERR_STATUS`` lists. Recording an error sets its bits in
``ERR_STATUS`` and sets ``IRQ_STATUS.ERROR``. Each error is recorded a fixed number of cycles
after its event at the ports, as the table below gives, counted from the cycle *t* in which the
message is valid at the link input or the HBM response is taken. ``ERR_STATUS``, ``ERR_FIRST``,
``ERR_ADDR_LO``, ``ERR_ADDR_HI``, ``IRQ_STATUS`` and ``irq_o`` show the error from the cycle
after it is recorded, so an APB read whose setup phase is in that cycle or later returns it.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Error
     - Event in cycle *t*
     - Recorded in
   * - ``RESERVED_OP``
     - ``rsp_valid_i`` with opcode 4 to 7, or ``snp_valid_i`` with opcode 3
     - *t* + 1
   * - ``UNEXP_RACK``
     - ``rsp_valid_i`` with a RegionAck while no region message is outstanding, also in step 5
       before the message has been sent
     - *t* + 1
   * - ``UNEXP_GO``, ``UNEXP_WBACK``
     - ``rsp_valid_i`` with an unexpected GO, GO_ERR or WbAck
     - *t* + 2
   * - ``UNEXP_DATA``
     - ``fdat_valid_i`` with an unexpected beat
     - *t* + 2
   * - ``HBM_READ``
     - ``m_r_valid_i`` and ``m_r_ready_o`` high, ``resp`` SLVERR or DECERR
     - *t* + 1
   * - ``HBM_WRITE``
     - ``m_b_valid_i`` and ``m_b_ready_o`` high, ``resp`` SLVERR or DECERR
     - *t* + 1
   * - ``REGION_ACK``
     - ``rsp_valid_i`` with a RegionAck that has ``err`` set, while the flip waits for it
     - *t* + 1

Other failures record nothing in ``ERR_STATUS`` or ``IRQ_STATUS`` and do not change ``irq_o``:

* a GO_ERR that answers an issued request (only an unexpected GO_ERR is a protocol error),
* SLVERR on the cluster port for an illegal burst, a foreign line or a GO_ERR,
* a transfer that completes with PSLVERR, including a refused flip start.

An HBM read error is recorded once, as ``HBM_READ``, however many cluster beats it answers with
SLVERR.

An error is first when ``ERR_STATUS`` [3:0] is zero in the cycle in which the error is recorded,
after any software clear of that cycle.
Its cause is loaded into ``ERR_FIRST`` and its address into ``ERR_ADDR_LO`` and ``ERR_ADDR_HI``,
and they hold until a later error is first. Clearing bits [12:8] alone therefore does not let a
new error be captured. The address is a 48-bit byte address. For an HBM read or write error it is
the address of the failing line as sent on AR or AW, with bits [5:0] zero. For a refused RegionAck
it is the base address of the flip's region, with bits [20:0] zero. A protocol error loads zero,
because an unexpected message carries no address that the block can trust. When several errors
are recorded in one cycle, the lowest cause code among them is loaded, with the address of that
error.

When the hardware sets a W1C bit in the cycle in which software clears it, the bit stays set. An
error recorded in the access phase of the write that clears ``ERR_STATUS`` [3:0] therefore stays
in ``ERR_STATUS`` and is captured as the first error.

``irq_o`` is registered. It changes in the same cycle as ``IRQ_STATUS`` and one cycle after a
write to ``IRQ_ENABLE`` takes effect.

Ownership flip
--------------

A write with ``START`` set that is not refused clears ``DONE``, ``ERROR`` and ``FLIP_COUNT``,
sets ``BUSY`` and runs the flip in the steps below, which ``STEP`` shows. A write to
``FLIP_CTRL`` without ``START`` only changes ``REGION`` and ``OWNER``, and a running flip keeps
the values with which it started.

A line, tracker, table entry or burst belongs to the region when bits [47:21] of its address equal
``hbm_base_i`` followed by ``REGION``. An address outside the window whose bits [30:21] equal
``REGION`` is not in the region, and neither is any address of a neighbouring region.

1. A flip started during the init walk waits for the walk to end (step 1).
2. The port stops accepting ARs and AWs whose start address is in the region. The block starts in
   the first cycle in which ``STEP`` shows 2, which is the cycle after the access phase of the
   ``START`` write, or for a flip that waited in step 1 the cycle in which ``link_active_o``
   rises. It then waits until the read beats and write bursts that were outstanding when
   the block began have completed in the cache (their R beats and B need not have been taken by
   the master), and the trackers of the region have retired (step 2). A burst accepted before the
   block keeps taking its W beats and issuing its beats, so the wait ends once the master has
   sent them.
3. All sets of all banks are walked, and each line of the region is evicted. A dirty line is
   written back (DirtyEvict for a home line, HBM write for a local line) and a clean line is
   invalidated (CleanEvict for a home line, dropped for a local line) (step 3).
4. The sequencer waits until the table entries of the region have retired (step 4).
5. If the region leaves this instance (the old owner is this instance and the new one is not),
   RegionRelease is sent. If it comes to this instance, RegionClaim is sent. The sequencer then
   waits for RegionAck (step 5). No message is sent otherwise.
6. On success the new owner is written to the owner table and ``DONE`` is set. On a refusal the
   owner table is left unchanged, and ``ERROR`` and ``ERR_STATUS.REGION_ACK`` are set. In both
   cases ``IRQ_STATUS.FLIP_DONE`` is set, ``BUSY`` clears and the port accepts the held bursts,
   all in the same cycle. After a RegionAck that is at ``rsp_valid_i`` in cycle *t*, that cycle
   is *t* + 2, the cycle in which ``ERR_STATUS`` shows a refusal.

A change of ownership is a system sequence run by software. The region is first flipped in each
instance that is not the new owner, so that their copies are written back, and then in the new
owner, whose claim makes the home recall the copies held by the host. A flip whose old and new
owner are both other than this instance sends no message and only writes the owner table, which
is how software brings the view of an instance up to date after that instance was reset. A flip
to the owner that the table already holds still drains and walks, so it writes back and
invalidates the lines of the region in this instance, and then ends without a message.

Only a flip that starts with this instance as the owner has local lines of its region, so only
such a flip can meet HBM write errors on its own region, and if the new owner is another agent it
sends RegionRelease. The home accepts a release from the owner, and its record of a region that
an instance owns changes only through that instance's own release or reset, which also resets
the instance's owner table. Legal software therefore never sees a refused RegionAck in a flip
whose walk had HBM write errors. If the home refuses the release anyway, both are recorded. Step 4
waits for the HBM write responses before the release is sent, so the HBM write errors are
recorded first, and ``ERR_FIRST`` shows the HBM write cause when ``ERR_STATUS`` [3:0] was zero.
The owner table keeps this instance as the owner, and the data of the failed writes is lost.
HBM write errors of other regions can be recorded during any flip, and they follow the rules under
Errors and interrupts.


Throughput and latency
======================

The targets below are measured at the top level with R and B always accepted and the home
advertising its minimum credits (16 on REQ, 8 on EDAT and 8 on SRSP).

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measurement
     - Target
   * - Read hits on random addresses
     - 0.9 lines per cycle
   * - Streaming read misses, every victim dirty, 120-cycle home round trip
     - 0.45 lines per cycle
   * - Streaming write misses under the same conditions
     - 0.45 lines per cycle
   * - Snoop that meets no conflict, from ``snp_valid_i`` to ``srsp_valid_o``
     - at most 12 cycles


Requests that meet
==================

The table gives the outcome wherever two requests can meet on one line or resource. Where it says
the order is free, either order is correct and a checker must accept both.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Two reads of one line from one ID, in different bursts or in one burst
     - Performed in the order in which their ARs were accepted, and within a burst in beat order.
       The later read returns the line as the earlier one did or newer. The later read reaches the
       cache only after the data of the earlier one has reached the port.
   * - Two reads of one line from different IDs
     - Each returns the line as it is held when the read is performed. The order of their R
       beats is free.
   * - Two writes to one line from one ID, in different bursts
     - Applied in the order in which their AWs were accepted. Beats of one burst that fall on one
       line (FIXED or WRAP) are applied in beat order.
   * - Two writes to one line from different IDs
     - Applied in the order in which the port accepted their W beats, so all agents see the same
       order.
   * - A read and a write to one line, from one ID or from different IDs
     - The order is free, unless B of the write was sent before the AR of the read was accepted.
       The read then returns the write's bytes or newer ones.
   * - A write that joins a miss already in flight for its line
     - The write's bytes take precedence over the fill data. All reads answered by the same fill
       return the merged line, including reads that joined before the write.
   * - A beat to a line whose miss failed (GO_ERR, or an HBM read answered SLVERR or DECERR)
       while that miss is being completed
     - The failed miss is completed in one step, which answers SLVERR to the beat that started it
       and to every beat that joined it (five beats at most) and returns the way to I. A beat of
       the line that reaches the cache after that step, or finds the five places taken, starts a
       new miss and gets the outcome of that miss. Write beats of one line reach the cache in the
       order in which the port accepted their W beats, so among the writes the beats that joined
       come before those that did not. Read beats of one line and one ID reach the cache in AR order,
       and read beats of different IDs in any order. A beat answered before the GO_ERR
       is at ``rsp_valid_i`` or the failing R beat is taken did not join. A read beat whose AR,
       or a write beat whose W beat, is accepted after the port has sent an R beat or B that the
       failed miss answered, or after a request for the line (RdShared, RdOwn or HBM read) has
       been sent later than the GO_ERR or the failing R beat, does not join. For any other beat of the line either outcome
       is correct, and a checker must accept both.
   * - A miss to a line whose eviction is not yet acknowledged
     - The line's request is sent only after its WbAck or HBM write response. The read then
       returns the evicted data or newer.
   * - A miss in the cycle in which its line's WbAck is applied
     - The entry no longer matches, and the request is sent without waiting.
   * - A snoop to a line with a miss in flight
     - Before the GO the snoop is answered RspI. After the GO and before the fill it is retried,
       then answered from the state left by the fill. If the line also has a table entry, the
       entry decides as in the next row.
   * - A snoop to a line being evicted
     - It is answered as if it came entirely before or entirely after the eviction. After the
       eviction, a dirty entry whose data is still in transit is retried, and a dirty entry not yet
       snooped is answered with its data (RspI for SnpInv and SnpData, which also makes the later DirtyEvict
       stale, and RspV for SnpProbe). A clean or already snooped entry is answered RspI.
   * - A snoop to a region owned by an instance
     - Answered RspI without a lookup.
   * - Two snoops to one line
     - Answered in the order in which they arrived. Snoops to different lines can be answered in
       any order.
   * - A flip and cluster traffic to its region
     - Bursts accepted before the block issue all their beats under the old owner. Later ARs and AWs
       that start in the region wait at their channel until the flip ends and then see the new
       owner. Snoops are answered normally during the flip.
   * - A flip and traffic to other regions
     - Not affected, except behind a burst held at the head of its channel. This includes lines
       outside the window whose bits [30:21] equal the region and the lines of the regions on
       either side.
   * - A flip and an INCR burst that crosses a 4 KiB boundary into its region
     - The burst breaks the AXI4 rules and is not held, because it starts outside the region. The
       outcome of its beats in the region is undefined.
   * - A flip start while a flip is running
     - Refused with PSLVERR. The running flip goes on.
   * - A flip started during the init walk
     - Accepted. It waits in step 1 and runs once the walk ends.
   * - An owner table read during a flip
     - Returns the old owner until step 6.
   * - Fill data from the link and from HBM in one cycle
     - The link beat is written first, and the HBM beat waits in the master.
   * - A reset of the instance during traffic
     - Given under Reset below.
   * - An access in the first cycle after reset
     - An AR, AW or W beat waits at its channel until the init walk ends, and the access then
       finds all lines invalid. An APB transfer is accepted. A link message is dropped because
       ``link_active_o`` is still low.


Reset
=====

The instance has one clock and one reset, so a reset always covers the whole instance. Other
instances and the home keep running.

While ``rst_ni`` is low no port accepts a transfer. ``s_aw_ready_o``, ``s_w_ready_o``,
``s_ar_ready_o``, ``m_b_ready_o``, ``m_r_ready_o`` and ``apb_pready_o`` are low, all valid
and credit outputs are low, and ``irq_o`` is low. ``link_active_o`` falls as soon as
``rst_ni`` is asserted.

All transfers in flight in the instance are lost. AXI4 has no abort, so the cluster master and the
HBM controller port must be reset with the instance. The home applies rule 9 of the protocol
specification when ``link_active_o`` falls. It answers its own pending snoops to the instance as RspI and takes back
the instance's regions, so dirty lines held by the instance are lost.

When ``rst_ni`` rises, each bank walks its sets, one per cycle, and writes all ways invalid. The
walk ends within ``Sets`` + 16 cycles of the release. The slave ready signals can then rise,
``link_active_o`` rises one cycle after the walk ends, and the credits are exchanged as given
under Credits.

All registers return to their reset values, and the owner table shows all regions as owned by
the home. For a region owned by another instance, accesses from the cluster then reach the home and
are answered GO_ERR, so they complete with SLVERR until software flips the region to its owner in
this instance.
