Dunnville-CCB interface
=======================

Dunnville-CCB joins the coherent fabric of one socket to a point-to-point link
whose far end is the bridge of the other socket. It acts in two roles at once.
For a line homed in the far socket it is the home that local requesters see,
and it forwards their requests over the link. For a line homed in this socket
it is the requester that acts on the local fabric for the far socket, and it
keeps a remote filter of the local lines that the far socket holds.

The far socket is untrusted input. Every message from the link is checked
before it can change tracker, filter or pool state. No sequence of link input
can overflow a structure, free an entry twice, or leave a local request
unanswered past the configured timeout. When the far socket fails to answer,
this socket sees poison or an error response, never stale data presented as
good. The local fabric is trusted, and a fabric transfer that breaks the rules
of this document is caught by assertions, not logged.

Clock and reset
---------------

The block has one clock, ``i_clk``, and one synchronous active-low reset,
``i_rst_n``. The APB port runs on the same clock. The target clock is 575 MHz
on ASAP7 at the slow corner.

While ``i_rst_n`` is low the block behaves as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - port
     - during reset
   * - ``o_req_in_ready``, ``o_snp_in_ready``, ``o_rsp_in_ready``, ``o_dat_in_ready``
     - low
   * - ``o_req_out_valid``, ``o_snp_out_valid``, ``o_rsp_out_valid``, ``o_dat_out_valid``
     - low
   * - ``o_link_tx_valid``
     - low
   * - ``o_link_crd_ret``
     - zero
   * - ``i_link_rx_valid``, ``i_link_rx_flit``, ``i_link_rx_err``, ``i_link_crd_ret``
     - ignored
   * - ``o_link_en``
     - low
   * - ``o_flush_req``
     - low
   * - ``o_apb_pready``
     - low
   * - ``o_apb_pslverr``, ``o_apb_prdata``
     - zero
   * - ``o_irq``
     - low

Reset clears every tracker, pool, queue, filter set and counter, and every
register takes its reset value. Because ``o_link_en`` is low in every cycle in
which ``i_rst_n`` is low and ``CTRL.LINK_EN`` resets to 0, the link controller
takes the link down, and the
far bridge sees link down and drains as described under
`Link down and drain`_. A reset of one bridge therefore never meets messages
of the far bridge from before the reset.

The far bridge's drain clears its remote filter, but the caches of this
socket can still hold lines homed in the far socket.
After reset the bridge therefore raises ``o_flush_req`` and keeps ``o_link_en``
low until ``i_flush_done``. A write of 1 to ``CTRL.LINK_EN`` during this flush
is kept and drives ``o_link_en`` once the flush is done. ``STATUS.FLUSH`` reads
1 while the flush runs, and ``STATUS.DRAINING`` stays 0.

Reset clears the remote filter without a sweep, because the reset removes the
only record of which lines the far socket holds. A line of this socket that
the far socket holds in E when the reset starts is therefore lost silently.
The far bridge's drain flushes the far copy and its data, and the local home
keeps the value it had before the far socket took the line and later grants
that value as good. The bridge cannot avoid this loss. Software must drain the
bridge before it resets the bridge alone: it clears ``CTRL.LINK_EN`` and waits
for ``STATUS.QUIESCED``. The drain then writes every line held E poisoned, as
stated under `Link down and drain`_. Data that the far socket has written
survives only when the far socket writes it back before the link goes down.

In the first cycle after ``i_rst_n`` rises, the four fabric input channels and
the APB port accept a transfer. The remote filter is usable in that cycle. A
local request accepted before software sets ``CTRL.LINK_EN`` is answered as
stated under `Link down and drain`_. The first flit is received, and the first
credit return is taken, once ``i_link_up`` is high.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 22 12 16 50

   * - parameter
     - default
     - range
     - meaning
   * - ``TRACKER_DEPTH``
     - 128
     - 32 to 256
     - entries of the outbound tracker and of the inbound tracker, each
   * - ``FILTER_SETS``
     - 2,048
     - 256 to 4,096, a power of two
     - sets of the remote filter, each of ``FILTER_WAYS`` ways
   * - ``PA_WIDTH``
     - 52
     - 44 to 52
     - physical address width in bits

``LINE_W`` is ``PA_WIDTH`` - 6, the width of a line address. The following
sizes are fixed. Link receive also takes its two pool depths as parameters,
so that it can be laid out alone at reduced size, but the top level always
builds the pools at the sizes below.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - structure
     - size
     - notes
   * - remote filter ways (``FILTER_WAYS``)
     - 16
     -
   * - header receive pool
     - 128 entries
     - shared by REQ, SNP and RSP
   * - data receive pool
     - 128 lines
     - DAT
   * - CompAck table
     - 32 entries
     -
   * - snoop tracker
     - 32 entries
     - a back-invalidation takes any free entry, a local-home snoop is accepted only while at least 10 are free (so local-home snoops hold at most 23), and a snoop before read needs more than 8 free
   * - inbound entries only for far snoops
     - 8
     - part of ``TRACKER_DEPTH``
   * - transmit data buffer
     - 32 lines
     -
   * - generations per entry
     - 8
     - 3-bit generation
   * - error log
     - 32 records
     -

Ports
-----

Every fabric channel is a valid/ready stream. A transfer happens in a cycle in
which valid and ready are both high. A sender holds valid high and the payload
stable until the transfer, and valid never depends on ready of the same
channel.

Fabric inputs
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - port
     - dir
     - width
     - description
   * - ``i_req_in_valid``
     - in
     - 1
     - request from a local requester for a line homed in the far socket
   * - ``o_req_in_ready``
     - out
     - 1
     -
   * - ``i_req_in_opcode``
     - in
     - 2
     - request opcode
   * - ``i_req_in_id``
     - in
     - 10
     - requester's transaction id, echoed in the bridge's answer
   * - ``i_req_in_addr``
     - in
     - ``LINE_W``
     - line address (address bits ``PA_WIDTH``-1 to 6)
   * - ``i_snp_in_valid``
     - in
     - 1
     - snoop from a local home for a line homed in this socket
   * - ``o_snp_in_ready``
     - out
     - 1
     -
   * - ``i_snp_in_opcode``
     - in
     - 1
     - snoop opcode
   * - ``i_snp_in_id``
     - in
     - 10
     - home's snoop id, echoed in the snoop response
   * - ``i_snp_in_addr``
     - in
     - ``LINE_W``
     - line address
   * - ``i_rsp_in_valid``
     - in
     - 1
     - response to the bridge
   * - ``o_rsp_in_ready``
     - out
     - 1
     -
   * - ``i_rsp_in_opcode``
     - in
     - 3
     - response opcode
   * - ``i_rsp_in_id``
     - in
     - 10
     - bridge id of the transaction
   * - ``i_rsp_in_idx``
     - in
     - 10
     - home's index (CompDBID), otherwise ignored
   * - ``i_dat_in_valid``
     - in
     - 1
     - data line to the bridge
   * - ``o_dat_in_ready``
     - out
     - 1
     -
   * - ``i_dat_in_opcode``
     - in
     - 3
     - data opcode
   * - ``i_dat_in_id``
     - in
     - 10
     - bridge id of the transaction
   * - ``i_dat_in_idx``
     - in
     - 10
     - home's index (CompData), otherwise ignored
   * - ``i_dat_in_poison``
     - in
     - 2
     - bit 0 poisons bytes 0 to 31, bit 1 bytes 32 to 63
   * - ``i_dat_in_data``
     - in
     - 512
     - the 64-byte line, byte 0 in bits 7 to 0

Fabric outputs
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - port
     - dir
     - width
     - description
   * - ``o_req_out_valid``
     - out
     - 1
     - request to a local home for the far socket, or a write of the filter
   * - ``i_req_out_ready``
     - in
     - 1
     -
   * - ``o_req_out_opcode``
     - out
     - 2
     - request opcode
   * - ``o_req_out_id``
     - out
     - 10
     - bridge id
   * - ``o_req_out_addr``
     - out
     - ``LINE_W``
     - line address
   * - ``o_snp_out_valid``
     - out
     - 1
     - snoop of the local caches for a far home
   * - ``i_snp_out_ready``
     - in
     - 1
     -
   * - ``o_snp_out_opcode``
     - out
     - 1
     - snoop opcode
   * - ``o_snp_out_id``
     - out
     - 10
     - bridge id
   * - ``o_snp_out_addr``
     - out
     - ``LINE_W``
     - line address
   * - ``o_rsp_out_valid``
     - out
     - 1
     - response from the bridge
   * - ``i_rsp_out_ready``
     - in
     - 1
     -
   * - ``o_rsp_out_opcode``
     - out
     - 3
     - response opcode
   * - ``o_rsp_out_id``
     - out
     - 10
     - id of the receiver's transaction (requester id, home index or home snoop id)
   * - ``o_rsp_out_idx``
     - out
     - 10
     - bridge id for CompDBID, zero otherwise
   * - ``o_dat_out_valid``
     - out
     - 1
     - data line from the bridge
   * - ``i_dat_out_ready``
     - in
     - 1
     -
   * - ``o_dat_out_opcode``
     - out
     - 3
     - data opcode
   * - ``o_dat_out_id``
     - out
     - 10
     - id of the receiver's transaction
   * - ``o_dat_out_idx``
     - out
     - 10
     - bridge id for CompData, zero otherwise
   * - ``o_dat_out_poison``
     - out
     - 2
     - as ``i_dat_in_poison``
   * - ``o_dat_out_data``
     - out
     - 512
     - as ``i_dat_in_data``

Flush, link and APB
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - port
     - dir
     - width
     - description
   * - ``o_flush_req``
     - out
     - 1
     - asks the local caches to invalidate every line homed in the far socket
   * - ``i_flush_done``
     - in
     - 1
     - one-cycle pulse when that flush has finished
   * - ``o_link_tx_valid``
     - out
     - 1
     - a flit is sent in this cycle (there is no ready), never while ``i_link_up`` is low
   * - ``o_link_tx_flit``
     - out
     - 512
     - header flit or data flit
   * - ``i_link_rx_valid``
     - in
     - 1
     - a flit is received in this cycle
   * - ``i_link_rx_flit``
     - in
     - 512
     - received flit
   * - ``i_link_rx_err``
     - in
     - 1
     - the link's own checks flag this flit as bad, or a flit was lost before it
   * - ``o_link_crd_ret``
     - out
     - 15
     - credits returned to the far bridge for this bridge's receive pools
   * - ``i_link_crd_ret``
     - in
     - 15
     - credits returned by the far bridge for its receive pools
   * - ``i_link_up``
     - in
     - 1
     - link state from the link controller
   * - ``o_link_en``
     - out
     - 1
     - the link controller holds the link down while this is low
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - in
     - 1 each
     - APB control
   * - ``i_apb_paddr``
     - in
     - 12
     - byte address
   * - ``i_apb_pwdata``
     - in
     - 32
     -
   * - ``o_apb_prdata``
     - out
     - 32
     -
   * - ``o_apb_pready``
     - out
     - 1
     - handshake of the APB access
   * - ``o_apb_pslverr``
     - out
     - 1
     - error response for an unmapped or unaligned address
   * - ``o_irq``
     - out
     - 1
     - level interrupt, high while an unmasked bit of ``IRQ_STATUS`` is set

The link controller delivers flits in the order the far transmitter sent
them, and each flit at most once. It can lose a flit or flag it with
``i_link_rx_err``. After it has lost a flit, it must raise ``i_link_rx_err``
with the first flit it delivers, because a burst of data flits can be kept in
step only through that flag (`Flit classification`_). The link controller
never reorders flits, so one class can be held back only inside the far
transmitter, before its messages are packed.

Both credit return ports hold a 3-bit count per credit type. Type *t* sits at
bits [3\ *t*\ +2 : 3\ *t*] and carries 0 to 7 credits of that type in the
cycle.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - type *t*
     - name
     - credit for
   * - 0
     - REQ
     - one entry of the REQ floor of the header pool
   * - 1
     - SNP
     - one entry of the SNP floor of the header pool
   * - 2
     - RSP
     - one entry of the RSP floor of the header pool
   * - 3
     - SHARED
     - one entry of the shared part of the header pool
   * - 4
     - DAT
     - one line of the data pool

Fabric channels
---------------

.. list-table:: Fabric opcodes
   :header-rows: 1
   :widths: 16 14 70

   * - channel
     - value
     - opcode
   * - request
     - 0, 1, 2, 3
     - ReadShared, ReadUnique, WriteBack, Evict
   * - snoop
     - 0, 1
     - SnpShared, SnpUnique
   * - response
     - 0, 1, 2, 3, 4, 5
     - Comp, CompDBID, ErrResp, CompAck, SnpResp_I, SnpResp_S
   * - data
     - 1, 2, 3, 4, 5, 6
     - CompData_S, CompData_E, WriteData, SnpRespData_I, SnpRespData_S, WriteDataCancel

Values not listed are never sent by the bridge and must not be sent to it.

The bridge names its own transactions with a 10-bit bridge id. Bits [9:8]
name the unit and bits [7:0] the entry within it.

.. list-table:: Bridge ids
   :header-rows: 1
   :widths: 15 30 55

   * - bits [9:8]
     - unit
     - used on
   * - 0
     - outbound tracker
     - ``o_rsp_out_idx`` of CompDBID, then ``i_dat_in_id`` of the requester's WriteData or WriteDataCancel
   * - 1
     - CompAck table
     - ``o_dat_out_idx`` of CompData, then ``i_rsp_in_id`` of the requester's CompAck
   * - 2
     - inbound tracker
     - requests and snoops sent for the far socket, and the local answers to them
   * - 3
     - snoop tracker
     - writes of far data issued by the remote filter, and the local answers to them

Every response and data transfer that the fabric sends to the bridge carries a
bridge id in its id field. An inbound tracker id (unit 2) is used again once
the local home has answered its previous request, which can be before the
CompAck of that request has transferred.

Fabric flows
------------

Requester side
~~~~~~~~~~~~~~

These flows serve a local request for a line homed in the far socket.

.. list-table::
   :header-rows: 1
   :widths: 16 48 36

   * - local request
     - bridge answers
     - requester then sends
   * - ReadShared
     - data CompData_S (id = requester id, idx = bridge id of unit 1), or response ErrResp (id = requester id)
     - after CompData, response CompAck (id = that idx)
   * - ReadUnique
     - data CompData_E with the same ids, or ErrResp
     - after CompData, CompAck (id = that idx)
   * - WriteBack
     - response CompDBID (id = requester id, idx = bridge id of unit 0), or Comp, or ErrResp
     - after CompDBID, data WriteData or WriteDataCancel (id = that idx)
   * - Evict
     - response Comp without a link message, once the Evict reaches the head of the request port after the requests accepted before it
     - nothing

Data from the far home is delivered with the opcode and poison bits it arrived
with, or poisoned as stated under `Flit classification`_. A CompData_E that
answers a ReadShared therefore reaches the requester as CompData_E.

A WriteBack is answered Comp when the far home no longer records this socket
as owner. It is also answered Comp, and its entry frees without sending it,
when a far snoop of the line is answered with data by the local caches after
the WriteBack was accepted at the request port and while it still waits for a
tracker entry or on its conflict lookup. A WriteBack waits for a tracker entry
while the tracker is full. After Comp or ErrResp to a WriteBack the requester
drops its write.

WriteDataCancel answers a CompDBID in place of WriteData, as stated under
`Fabric rules`_. The bridge sends it on the link as WriteDataCancel with zero
data and poison bits, and the entry frees when it leaves, as it does for
WriteData.

A far home snoops the lines of this socket's caches through the bridge.

.. list-table::
   :header-rows: 1
   :widths: 18 30 26 26

   * - far message
     - to the local fabric
     - local caches answer
     - to the far home
   * - SnpShared
     - snoop SnpShared (id = bridge id of unit 2)
     - SnpResp_I, SnpResp_S, SnpRespData_I or SnpRespData_S (id = that bridge id)
     - the same result, with the snoop's tag and generation
   * - SnpUnique
     - snoop SnpUnique
     - SnpResp_I or SnpRespData_I
     - the same result
   * - SnpCancel
     - nothing
     -
     - SnpCancelAck, as under `Cancel`_

Home side
~~~~~~~~~

These flows serve a far request for a line homed in this socket. The filter
column gives the remote filter state of the line when the request reaches the
filter and what the request leaves in it.

.. list-table::
   :header-rows: 1
   :widths: 15 17 30 20 18

   * - far message
     - filter
     - to the local fabric
     - to the far socket
     - end
   * - ReadShared
     - absent or S, then S
     - request ReadShared (id = bridge id of unit 2)
     - CompData_S
     - A
   * - ReadShared
     - E, then S
     - snoop of the far socket first (`Snoop before read`_), then ReadShared
     - SnpUnique, then CompData_S
     - A
   * - ReadUnique
     - absent, then E
     - request ReadUnique
     - CompData_E
     - A
   * - ReadUnique
     - S or E, then E
     - snoop of the far socket first, then ReadUnique
     - SnpUnique, then CompData_E
     - A
   * - WriteBack
     - E, then absent (E after WriteDataCancel)
     - request WriteBack, then data WriteData or WriteDataCancel (id = home's idx from CompDBID)
     - CompDBID, then the far socket's WriteData or WriteDataCancel is taken
     - B
   * - WriteBack
     - absent or S, unchanged
     - nothing
     - Comp
     - at once
   * - Cancel
     - unchanged
     - as under `Cancel`_
     - CancelAck
     -

A. The local home answers CompData_S or CompData_E (id = the bridge id,
idx = the home's index). The bridge sends CompData on the link, as S for every
ReadShared whatever the home granted. When that data flit has left on the
link, the bridge sends response CompAck (id = the home's index) and the entry
frees. When the home answers ErrResp, the bridge sends ErrResp on the link,
the entry frees, and the filter entry is left as it is.

B. The local home answers CompDBID (id = the bridge id, idx = the home's
index), and the bridge sends CompDBID on the link. The far WriteData goes to
the home with its poison bits, and the entry frees and the filter entry is
removed when the home accepts the data. When the home answers Comp instead,
the bridge sends Comp on the link and leaves the filter entry as it is. The
home answers Comp only when it no longer records the bridge as owner, which
follows a snoop of the bridge that it ordered ahead of the WriteBack, and the
result of that snoop has already set the entry.

When the far socket answers the CompDBID with WriteDataCancel, the bridge
sends WriteDataCancel to the home (id = the home's index) with zero data and
poison bits. The entry frees when the home accepts it, and the filter entry is
left as it is, because the far home can have granted the line to another of
its cores after the snoop that took the data. Timeouts, the drain and Cancel
treat a far WriteDataCancel as the WriteData it replaces.

A local home snoops the far socket through the bridge.

.. list-table::
   :header-rows: 1
   :widths: 18 18 22 42

   * - local-home snoop
     - filter
     - to the far socket
     - to the local home
   * - either
     - absent and no snoop-tracker entry of the line
     - nothing
     - SnpResp_I at once
   * - SnpShared
     - S or E
     - SnpShared (tag = snoop-tracker entry)
     - the far result (SnpResp_I, SnpResp_S, SnpRespData_I, SnpRespData_S), id = home's snoop id. The filter is left at S after an S result and the line is removed after an I result.
   * - SnpUnique
     - S or E
     - SnpUnique
     - the far result (SnpResp_I or SnpRespData_I). The line is removed.

Snoop data goes to the local home on the data channel with the snoop's id and
its poison bits. The filter changes in this table are not made while a far
ReadShared or ReadUnique of the line is live, as stated under
`Remote filter`_.

Fabric rules
~~~~~~~~~~~~

The bridge relies on these rules of the local fabric. The testbench's
behavioural agents implement them.

- A line is homed in exactly one socket. The fabric sends to the bridge
  requests only for lines homed in the far socket, and snoops only for lines
  homed in this socket.
- Local caches answer snoops whatever requests they have outstanding.
- A local home serializes transactions per line, and does not snoop the
  requester of a line it has granted until it has that requester's CompAck.
- A caching agent with a WriteBack outstanding neither reads nor writes that
  line again until the WriteBack has completed. It gives the data only to a
  snoop of that line, and drops the write when the home answers Comp or
  ErrResp instead of CompDBID.
- A caching agent whose WriteBack is outstanding and that has given the line's
  data to a snoop answers a later CompDBID with WriteDataCancel instead of
  WriteData. Its data and poison bits are zero and are ignored.
- A home answers Comp to a WriteBack from a requester it no longer records as
  owner.
- A home that receives WriteDataCancel keeps its memory value and its record
  of the line's owner unchanged, and completes the WriteBack. The owner it
  records can be another requester that it granted the line after the snoop.
- Local caching agents report every eviction of a remote line held E with
  WriteBack, and may drop S lines silently or with Evict.
- The fabric never makes acceptance of a response or data transfer depend on a
  request it sends to the bridge.
- While ``o_flush_req`` is high the local caches invalidate every line homed in
  the far socket, discarding dirty data, and then pulse ``i_flush_done`` for
  one cycle. ``o_flush_req`` falls in the cycle after the pulse.

Link messages
-------------

Every link message belongs to one class. REQ, SNP and RSP messages travel in
full slots of a header flit. DAT messages travel as a compact header in a
header flit followed by one data flit with the line.

.. list-table:: Full-slot opcodes
   :header-rows: 1
   :widths: 12 22 12 54

   * - opcode
     - message
     - class
     - tag and generation
   * - 0x01
     - ReadShared
     - REQ
     - requester's outbound entry
   * - 0x02
     - ReadUnique
     - REQ
     - requester's outbound entry
   * - 0x03
     - WriteBack
     - REQ
     - requester's outbound entry
   * - 0x05
     - Cancel
     - REQ
     - the cancelled outbound entry and generation
   * - 0x08
     - SnpShared
     - SNP
     - snooper's snoop-tracker entry
   * - 0x09
     - SnpUnique
     - SNP
     - snooper's snoop-tracker entry
   * - 0x0A
     - SnpCancel
     - SNP
     - the cancelled snoop-tracker entry and generation
   * - 0x10
     - Comp
     - RSP
     - from the request
   * - 0x11
     - CompDBID
     - RSP
     - from the request
   * - 0x12
     - ErrResp
     - RSP
     - from the request
   * - 0x13
     - SnpResp_I
     - RSP
     - from the snoop
   * - 0x14
     - SnpResp_S
     - RSP
     - from the snoop
   * - 0x15
     - CancelAck
     - RSP
     - from the Cancel
   * - 0x16
     - SnpCancelAck
     - RSP
     - from the SnpCancel

The class of a full-slot opcode is its bits [4:3] (0 REQ, 1 SNP, 2 RSP).
Every other 5-bit value is an unknown opcode.

.. list-table:: Compact data opcodes
   :header-rows: 1
   :widths: 12 22 66

   * - opcode
     - message
     - tag and generation
   * - 1
     - CompData_S
     - from the request
   * - 2
     - CompData_E
     - from the request
   * - 3
     - WriteData
     - from the WriteBack
   * - 4
     - SnpRespData_I
     - from the snoop
   * - 5
     - SnpRespData_S
     - from the snoop
   * - 6
     - WriteDataCancel
     - from the WriteBack

Values 0 and 7 are unknown opcodes. There is no CompAck on the link, and
Evict is never sent on the link. Requests and snoops carry their line address.
Every other full-slot message, Cancel and SnpCancel included, carries address
zero, and the receiver ignores its address field.

Flit format
-----------

Bit 0 is the least significant bit of the 512-bit flit. A flit is a header
flit or a data flit.

Header flit
~~~~~~~~~~~

A header flit is an 88-bit control word followed by four 106-bit slots. Slot
*i* occupies bits [88+106\ *i*\ +105 : 88+106\ *i*]. Header flits are not
scrambled.

.. list-table:: Control word
   :header-rows: 1
   :widths: 14 18 68

   * - bits
     - field
     - content
   * - [15:0]
     - sync
     - 0xB8E3
   * - [23:16]
     - slot format
     - 2 bits per slot, slot *i* at [17+2\ *i* : 16+2\ *i*]. 0 empty, 1 full message, 2 compact data group, 3 reserved.
   * - [28:24]
     - data count
     - data flits announced by this header flit, 0 to 20
   * - [31:29]
     - rc_type
     - credit type of the running count that follows (0 to 4 as in the credit type table, 5 to 7 invalid)
   * - [39:32]
     - rc_count
     - running count, modulo 256, of messages of type rc_type sent up to and including this flit
   * - [63:40]
     - group CRC
     - CRC-24 over flit bits [511:88] with every slot that is not a compact group replaced by zeros. Zero, and not checked, when no slot is a compact group.
   * - [87:64]
     - control CRC
     - CRC-24 over bits [63:0]

.. list-table:: Full slot
   :header-rows: 1
   :widths: 14 18 68

   * - bits
     - field
     - content
   * - [4:0]
     - opcode
     - full-slot opcode
   * - [5]
     - shared
     - 1 when the message spent a SHARED credit, 0 when it spent its class credit
   * - [13:6]
     - tag
     -
   * - [16:14]
     - generation
     -
   * - [62:17]
     - line address
     - address bits [51:6]. Bits at or above ``PA_WIDTH`` are sent as zero and ignored on receipt.
   * - [89:63]
     - reserved
     - sent as zero, ignored on receipt
   * - [105:90]
     - slot CRC
     - CRC-16 over slot bits [89:0]

.. list-table:: Compact group slot
   :header-rows: 1
   :widths: 14 18 68

   * - bits
     - field
     - content
   * - [2:0]
     - opcode
     - compact data opcode shared by every line of the group
   * - [5:3]
     - count
     - lines in the group, 1 to 5
   * - [25+20\ *j* : 6+20\ *j*]
     - line *j*
     - compact header of line *j*, *j* = 0 to 4. Lines at or above count are zero and ignored.

.. list-table:: Compact header of one line
   :header-rows: 1
   :widths: 14 18 68

   * - bits
     - field
     - content
   * - [7:0]
     - tag
     -
   * - [10:8]
     - generation
     -
   * - [12:11]
     - poison
     - bit 0 for bytes 0 to 31, bit 1 for bytes 32 to 63
   * - [19:13]
     - check
     - CRC-7 of the line's unscrambled data

The data count equals the sum of the counts of the flit's compact groups. The
data flits that a header flit announces follow it in order, the lines of the
group in slot 0 first and line 0 first within a group. They need not be
contiguous, because header flits with data count 0 may be placed between
them. A header flit announces data only when every data flit announced
earlier has been sent.

Data flit and scrambler
~~~~~~~~~~~~~~~~~~~~~~~

A data flit is the 512 bits of one line XORed with the scrambler mask of its
flit. The scrambler has a 64-bit state *s*. The mask of a flit is eight
successive xorshift64 outputs starting from *s*. With *x* = *s*, for word *w*
= 0 to 7 the generator computes *x* ^= *x* << 13, *x* ^= *x* >> 7, *x* ^= *x*
<< 17, and places *x* in mask bits [64\ *w*\ +63 : 64\ *w*].

Every header flit reseeds the state. After a header flit whose control word
bits [63:0] are *W*, *s* is *W* XOR 0x0123456789ABCDEF. This is never zero,
because the sync differs from 0xCDEF. Every other flit advances the state
once: after the flit, *s* becomes the eighth output of its mask. The
transmitter reseeds at every header flit it sends and advances at every data
flit. The receiver reseeds at every flit that `Flit classification`_ takes as
a header flit, flagged flits included, and advances at every other flit
received with ``i_link_rx_valid``. While ``i_link_up`` is low, *s* is
0x0123456789ABCDEF, which matters only until the first header flit.

After a lost flit the receiver's state differs from the transmitter's until
the next header flit reseeds both ends. The flit that follows the loss is
flagged, so every line descrambled in that time is delivered poisoned, as
stated under `Flit classification`_.

CRCs
~~~~

Every CRC is computed bit-serially with the message entering most significant
bit first. The register starts at the initial value. For each bit the
feedback is the register's top bit XOR the message bit, the register shifts
left by one, and it is XORed with the polynomial when the feedback is 1. There
is no reflection and no final XOR.

.. list-table::
   :header-rows: 1
   :widths: 22 16 16 46

   * - CRC
     - polynomial
     - initial value
     - message
   * - control CRC-24
     - 0x864CFB
     - 0xB704CE
     - control word bits [63:0]
   * - group CRC-24
     - 0x864CFB
     - 0xB704CE
     - flit bits [511:88], slots that are not compact groups as zeros
   * - slot CRC-16
     - 0x1021
     - 0xFFFF
     - slot bits [89:0]
   * - data check CRC-7
     - 0x09
     - 0x7F
     - the 512 unscrambled data bits

Flit classification
-------------------

The receiver classifies every flit received with ``i_link_rx_valid`` while
``i_link_up`` is high. A flit whose sync matches and whose control CRC passes
is a header flit, in every state, whether data is expected or not and whether
it is flagged or not. A header flit is never taken as a data flit. Data flits
are *expected* from a header flit with a data count above 0 until that many
data flits have been taken or the burst is cut short.

When no data flit is expected:

- A header flit is decoded slot by slot.
- A flit whose sync matches and whose control CRC fails is a bad control word.
  The whole flit is dropped.
- A flit whose sync does not match is an unannounced data flit. It is dropped
  and logged as a wrong beat count, once for a run of consecutive unannounced
  flits. A run is counted over the flits received with valid, so idle cycles
  do not end it. A flagged flit neither starts nor ends it, and any other flit
  ends it.

When data flits are expected, a header flit keeps the burst going only if it
passes the strict test. It is not flagged, its data count is 0, at least one
slot is used, every used full slot's CRC passes, the group CRC passes when a
compact group is present, and the data count equals the sum of the compact
counts. Such a flit is a legal interleaved header flit. It is decoded, and the
data stays expected. Any other header flit cuts the burst short. Every data
message still expected is then delivered poisoned with zero data, one per
cycle after that header flit, and none of them sets a response-arrived mark.
One wrong beat count is logged, and the header flit is then handled as when
no data is expected, or dropped whole when it is flagged.

While data is expected, a flit that is not flagged, whose sync matches and
whose control CRC fails is taken as a header flit with a damaged control word
when any of its four slots, read as a full slot, passes its slot CRC, whatever
the slot format bits say. It cuts the burst short as above and is then handled
as a bad control word. It does not reseed the scrambler, because no data is
expected after it until the next header flit.

A burst cut short while the poisoned lines of earlier cut bursts are still
being delivered waits for them, so every line of every cut burst is delivered
once and in announcement order. A cut burst is held until its own delivery
ends, which takes one cycle per data message it still expected, and five can
be held at once. A burst cut short while five are held is not delivered. Its
data credits are returned at once, and the entries waiting for its lines end
as under `Timeouts`_.

Any other flit, while data is expected, is the next data flit. It is
descrambled and its CRC-7 is compared with the check of its compact header.
On a match the line is delivered with the poison bits of its compact header.
On a mismatch the line is delivered poisoned, one wrong beat count is logged,
and every remaining data flit announced by the same header flit is also
delivered poisoned while still taking its flit.

A flit received with ``i_link_rx_err`` high is logged as a flagged flit. A
flagged header flit is dropped whole, after it has cut short any burst in
progress. A flagged flit that is not a header flit is taken as the next data
flit and delivered poisoned when data is expected, and every remaining data
flit of its burst is also delivered poisoned while still taking its flit,
because the flagged flit may have been an interleaved header flit that
reseeded the far scrambler. When no data is expected it is dropped. The link
controller flags the first flit after a lost one (`Ports`_), so a data flit or
an interleaved header flit lost inside a burst poisons the rest of that burst
in the same way, or cuts it short when the flagged flit is a header flit.

A poisoned delivery sets both poison bits and carries zero data. A data flit
passes the sync and control CRC tests by chance one time in 2\ :sup:`40`,
and the sync test with a passing slot CRC about one time in 2\ :sup:`30`.
While data is expected it then cuts the burst short unless it also passes
the strict test, so the lines are poisoned and never silently corrupted. A
header flit whose sync is damaged, or whose control word and every used slot
are damaged, is taken as data inside a burst and is guarded by the line's
CRC-7 alone.

Within a header flit the slots are decoded in order 0 to 3, and that order is
the arrival order of their messages.

.. list-table:: Slot checks
   :header-rows: 1
   :widths: 45 20 35

   * - condition
     - cause
     - effect
   * - slot format 3
     - unknown opcode
     - slot dropped
   * - full slot whose CRC fails
     - bad header
     - slot dropped
   * - full slot whose CRC passes and whose opcode is unknown
     - unknown opcode
     - slot dropped
   * - compact group in a flit whose group CRC fails
     - bad header (one record per flit)
     - every compact group of the flit dropped, their data flits taken and dropped
   * - compact group with an unknown opcode, or count 0 or above 5
     - unknown opcode
     - group dropped, its data flits taken and dropped
   * - data count not equal to the sum of the compact counts
     - wrong beat count (one record, also when the flit cuts a burst short)
     - every compact group of the flit dropped, the full slots decoded

The data count of a decoded header flit sets the number of data flits
expected, even when its compact groups are dropped. The data flits of a
dropped group are taken and dropped.

Credits
-------

Every message spends one credit of the far bridge's receive pools. A REQ, SNP
or RSP message spends a SHARED credit when the sender holds one and a credit
of its own class otherwise, and sets the shared bit of its slot to say which.
Every DAT message spends a DAT credit. The transmitter sends a message only
with its credit.

When ``i_link_up`` rises, every credit counter of the transmitter is zero. The
receiver waits until its pools are empty and then returns its whole capacity
on ``o_link_crd_ret``, over as many cycles as the port's counts need. The
capacity is each class floor from ``POOL_LOCAL``, the shared part (the header
pool less the three floors), and the data pool. After that the receiver
returns one credit of the type a message spent when the message's pool entry
is released.

The transmitter adds every return on ``i_link_crd_ret`` to its counter. A
return that would take a counter above the far pool size configured in
``POOL_FAR_CLASS`` or ``POOL_FAR_SHARED`` is refused. The counter stops at the
size, and the return is logged as excess credit, one record per type and
cycle.

The receiver counts the occupancy of each credit type. A message that arrives
when its type has no room has overrun the credits it was given. It is dropped
and logged as pool overrun. The receive pools therefore never overflow,
whatever the far side sends.

Messages lost on the link take credits that would never return. Each header
flit carries the sender's running count for one credit type, and the
transmitter rotates rc_type through REQ, SNP, RSP, SHARED and DAT, one step
per header flit. The receiver keeps its own count, modulo 256, of the
messages of each type it has parsed. Both counts start at zero at every link
up. A message is parsed when its slot or
group passed its CRC and its opcode is known, including a message it then
drops and logs. At each header flit that passes the control CRC, the
difference between rc_count and the receiver's count for rc_type, modulo 256
and after the flit's own messages, is the number of messages lost unparsed.
Their credits are returned, clamped to the credits of that type that are
outstanding (granted and not yet consumed), and the receiver's count is set
to rc_count. A header flit with rc_type 5 to 7 carries no running count and
raises no record.

A credit is away for one credit loop, from the cycle its message leaves the
far transmitter to the cycle its return reaches that transmitter. A read
stream of one request per cycle keeps its rate while the loop is at most the
REQ floor plus the shared part (112 cycles at the reset values), and a data
stream of one line per cycle while the loop is at most the data pool (128
cycles). The receiving bridge's path to release and return, together with
the transmitter's counter update, takes at most 16 cycles of the loop, so a
link latency of up to 48 cycles each way keeps both streams at full rate.

While any send queue waits for a credit and no header flit has been sent for
32 cycles, the transmitter sends a header flit with every slot empty, when no
data flit is due. The running counts then keep reaching the far receiver.

Receive pools and send order
----------------------------

The header pool holds REQ, SNP and RSP messages. Each class has a floor that
only it can use, set in ``POOL_LOCAL``, and the entries above the floors are
shared. A message that spent a class credit occupies that class's floor, and
a message that spent a SHARED credit occupies the shared part. One
congested class can fill the shared part but never another class's floor. The
data pool holds DAT messages.

Each pool keeps one queue per consumer, in arrival order. A consumer that is
not ready holds back only its own queue, and the others keep flowing. The
order between queues is free, except that an acknowledgment of a Cancel or
SnpCancel waits for the data to the same tracker that was announced before
it.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - pool
     - messages
     - consumer
   * - header
     - REQ
     - inbound tracker
   * - header
     - SNP
     - inbound tracker
   * - header
     - Comp, CompDBID, ErrResp, CancelAck
     - outbound tracker
   * - header
     - SnpResp_I, SnpResp_S, SnpCancelAck
     - snoop tracker
   * - data
     - CompData_S, CompData_E
     - outbound tracker
   * - data
     - WriteData, WriteDataCancel
     - inbound tracker
   * - data
     - SnpRespData_I, SnpRespData_S
     - snoop tracker

A CancelAck is delivered only after every CompData announced in an earlier
header flit or in its own has been delivered or dropped. A SnpCancelAck
likewise waits for every SnpRespData announced up to its own header flit.
Neither waits for data to another consumer.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - operation
     - rate
   * - header pool enqueue
     - up to four messages of one header flit per cycle
   * - data pool enqueue
     - one line per cycle, and one more line of a burst cut short
   * - dequeue
     - one message per consumer per cycle, including a message that arrives
       in that cycle into an empty queue
   * - release
     - when the consumer accepts the message, which returns its credit

The transmitter has a send queue per class. It keeps the order of messages
within each class. A header flit fills its slots from slot 0 upward with RSP
messages first, then compact DAT groups, then SNP, then REQ. A compact group
holds lines of one opcode, at most 5, and at most ``POOL_FAR_SHARED.DAT``
lines when that is below 5. A message enqueued into RSP before a DAT message
is never sent after it. When the head of SNP or REQ has waited through two
header flits without a slot, the next header flit reserves one slot for the
class that has waited longest. When that class has no credit of its own, one
SHARED credit is also kept back for the reserved slot. The transmitter never
waits to fill a flit. While data flits of a burst are pending and a
header-only message waits, it sends a header flit with data count 0 between
them, at most every other cycle.

Conflicts and ordering
----------------------

Lines homed in the far socket are tracked in outbound entries, CompAck-table
entries and far-snoop entries of the inbound tracker. Lines homed in this
socket are tracked in far-request entries of the inbound tracker and in
snoop-tracker entries. A new entry is compared with every tracked transaction
of its own domain, including those still entering the lookup. A transaction
whose own lookup has proceeded blocks another as the table below states. A
waiting entry records the entry it waits for and repeats the lookup when that
entry frees. At most one transaction per line crosses the bridge in each
direction. The first stage of a lookup compares the low four bits of the line
address (physical address bits 9 to 6) and the second stage the whole line
address, so lines that share those four bits cost a second-stage compare but
never change an outcome.

Entries of one line that wait are served in arrival order within each kind.
The kinds are local requests, far requests, far snoops and local-home snoops.
An entry counts as waiting from its first wait outcome until it proceeds. A
new entry that finds a waiting entry of its own kind on its line waits behind
the most recent one, whatever else it finds, and repeats its lookup only when
that entry frees. A repeated lookup is judged by the table alone, so it never
waits for entries that arrived after it. Each entry therefore proceeds after
every entry of its line and kind that waited before it, and before every one
that arrived after it. Entries of different kinds keep the outcomes of the
table, and each home orders them among themselves. A back-invalidation is
never queued, because it already waits for every far-request entry of its
line.

An entry that ends while it waits, by a timeout or a drain, wakes the entry
behind it, which repeats its lookup at once. The order of that entry against
older waiters is then free.

An outbound entry is *sent* once its request has left on the link. It is
marked *response arrived* when its Comp, CompDBID or ErrResp is decoded, or
when the data flit of its CompData arrives. A snoop decoded after that point
sees the mark.

.. list-table:: Conflict outcomes
   :header-rows: 1
   :widths: 22 44 34

   * - new entry
     - finds on the same line
     - outcome
   * - local request, far request, far snoop or local-home snoop, on its first lookup
     - an entry of its own kind that waits
     - waits for the most recent such entry to free. A local-home snoop that
       can join an entry joins it instead.
   * - local ReadShared, ReadUnique, WriteBack
     - outbound entry or CompAck-table entry
     - waits for it to free
   * - local Evict
     - anything
     - answered Comp at once without an entry. Its order against other requests of the line is free.
   * - far request
     - far-request entry or snoop-tracker entry, other than its own snoop
     - waits for it to free
   * - far request or far snoop
     - its tag live in the reverse map under another generation
     - waits for that transaction to end, holding up the class behind it
   * - far request or far snoop
     - its tag live in the reverse map under the same generation
     - dropped and logged as duplicate far tag
   * - far request that needs a filter way
     - every way of the set holds a line with a far-request entry or a snoop-tracker entry
     - waits until one of those entries frees
   * - far snoop
     - far-snoop entry
     - waits for it to free
   * - far snoop
     - outbound entry not sent, or sent with no response arrived
     - proceeds, because the far home ordered the snoop first
   * - far snoop
     - outbound entry with response arrived, or CompAck-table entry
     - deferred until that entry frees
   * - local-home snoop
     - far-request entry that the local home has not answered, including one not yet issued
     - proceeds, because the home ordered the snoop first
   * - local-home snoop
     - far-request entry that the local home has answered
     - deferred until it frees
   * - local-home snoop
     - back-invalidation or snoop before read
     - joins it and is answered from its result, and that entry skips its own write of the far data. When the entry has already issued its write, the snoop is answered at once with that data. When a snoop before read has ended without data, or after its write has finished, the snoop is answered SnpResp_I.
   * - local-home snoop
     - other snoop-tracker entry
     - waits for it to free
   * - far request
     - back-invalidation of its line, queued or in progress, at the lookup or at the filter
     - waits for it to free, then looks up the filter again
   * - back-invalidation
     - far WriteBack that has passed its own lookup
     - waits for it to free. The filter takes that WriteBack as held E, or answers it Comp, and it never waits for the back-invalidation.
   * - back-invalidation
     - far WriteBack still at its own lookup
     - proceeds, because that WriteBack will find the back-invalidation and wait for it
   * - back-invalidation
     - local-home snoop of its line sent to the far socket while the back-invalidation was at its lookup
     - proceeds, then sends its SnpUnique only after that snoop has ended
   * - back-invalidation
     - far ReadShared or ReadUnique entry
     - proceeds, because that request waits for the back-invalidation at the filter

A local request takes no notice of far-snoop entries, and a far request no
notice of local-home snoops it does not find in the snoop tracker. Their order
is the order the home gives them. Local-home snoops take the lookup before a
filter miss is answered, and a local-home snoop that misses the filter joins a
back-invalidation of its line once that back-invalidation has sent its snoop,
so a line on its way out of the filter is still found. The eviction race in the
remote filter section gives the outcome while the back-invalidation is still at
its lookup. A local-home snoop that hits the filter while a snoop before read of
its line is live joins that entry, because the filter already holds the state
the far read will be granted.

A local-home snoop that joins a back-invalidation or snoop before read in the
cycle that entry takes its far answer, or in the cycle that entry expires, is
answered from that outcome in the same cycle, as if it had joined earlier. When
the back-invalidation's WriteData leaves in that cycle, or the snoop before
read releases its far read in that cycle, the join is refused and the snoop
looks up the filter.

A far request and a local-home snoop of one line that reach the lookup in the
same cycle may be taken in either order. Each then finds the other as the
table states, and both outcomes are correct.

Remote filter
~~~~~~~~~~~~~

The remote filter is inclusive. It records every local line the far socket
may hold, in state S or E, and may record a line the far socket no longer
holds, never the reverse. A filter entry is written when a far request reaches
the filter, with the state the request will grant (S for ReadShared, E for
ReadUnique). A local-home snoop that proceeds while a far ReadShared or
ReadUnique of its line is live leaves the filter unchanged when it completes,
so the entry keeps the state that request wrote. The snoop's own result sets
the filter only when no such request is live.

When a new line needs a way and the set is full, an invalid way is taken
first, then a way chosen round robin among the ways whose line has no
far-request entry and no snoop-tracker entry. The line in that way is
back-invalidated. The back-invalidation takes any free snoop-tracker entry,
because local-home snoops and snoops before read always leave some free (see
the sizes table under Parameters). It sends SnpUnique to the far socket, and
writes any data the far socket returns to the local home with a WriteBack
under its own bridge id (unit 3). The new line takes the way at once.

A far WriteBack is accepted only for a line the filter holds in E. Otherwise
it is answered Comp and its data is never taken.

A far WriteBack can meet the back-invalidation of its own line, because the
far socket may write a line back while this bridge evicts it. The outcome
depends on whether the back-invalidation has passed its conflict lookup when
the WriteBack reaches the filter.

- When it has not, and the victim was held E, the WriteBack is accepted as
  for a line held E. It gets CompDBID and its data goes to the local home.
  The back-invalidation then finds the far-request entry, waits for it to
  free, and sends SnpUnique only after the write, which the far socket
  answers SnpResp_I. A victim held S never has its WriteBack accepted, so
  that WriteBack is answered Comp.
- When it has, the WriteBack found the back-invalidation in its own lookup and
  waited for it to free. The far socket answers the SnpUnique with the data of
  its outstanding WriteBack, the back-invalidation writes that data to the
  local home, and the WriteBack then finds the line absent and is answered
  Comp, so the far requester drops its write.

In both orders the line is written to the local home once, with the far data.

A local-home snoop that misses the filter while the back-invalidation of its
line still waits on its conflict lookup does not join it, because that
back-invalidation may be waiting on a WriteBack that the home has ordered
behind the snoop. When the victim was held E, the snoop is sent to the far
socket as for a line held E. The far socket answers it with the data of its
outstanding WriteBack, and the home answers that WriteBack Comp. The
back-invalidation keeps its place at the lookup, and once it has passed it
sends its SnpUnique only after that snoop has ended, so the far socket never
holds two snoops of the line at once. When the victim was held S, the snoop
looks up the filter again and joins the back-invalidation once its SnpUnique
has been sent. A snoop that misses while the back-invalidation waits for an
earlier snoop of the line also looks up the filter again.

A far ReadShared or ReadUnique can reach the filter after its line was chosen
as a victim, while the far socket may still hold the line. Such a request
finds the line absent, and it must not be granted until the back-invalidation
has left the far socket without the line. It therefore waits for the
back-invalidation to free and then looks up the filter again. The
back-invalidation waits only for a far WriteBack that has passed its own
lookup, never for a far read, so the two cannot wait on each other.

A line address selects its filter set with its low bits, and the rest of the
line address is the tag.

.. list-table:: Filter address fields
   :header-rows: 1
   :widths: 25 35 40

   * - field
     - physical address bits
     - use
   * - set
     - [5 + log2(``FILTER_SETS``) : 6]
     - selects the set
   * - bank
     - [5 + log2(``FILTER_SETS``/256) : 6]
     - low bits of the set, selects the bank (none at 256 sets)
   * - tag
     - [``PA_WIDTH`` - 1 : 6 + log2(``FILTER_SETS``)]
     - compared with every way of the set

Operations on one filter set take effect in the order they leave the lookup,
and a lookup sees every earlier update of its set. Operations on different
sets are independent and their relative order is free. A lookup and an update
proceed in the same cycle when their sets lie in different banks, so a far
read stream spread across banks takes one filter allocation per cycle. Two
lookups of one set start at least two cycles apart. With ``FILTER_SETS`` at
256 there is one bank, and each far allocation takes two cycles.

Snoop before read
~~~~~~~~~~~~~~~~~

The requester-side bridge does not know which of its cores hold a remote line,
so the home-side bridge records it in the filter. When a far ReadShared finds
the line held E, or a far ReadUnique finds it held S or E, the bridge first
snoops the far socket with SnpUnique through a snoop-tracker entry. Data
returned by that snoop is written to the local home with a WriteBack under the
snoop-tracker id, followed by WriteData. The local read is issued only after
the local home has accepted that data or answered Comp, or after a snoop
result without data. The far bridge handles the snoop as a far snoop that
finds its own outbound entry not answered, and it proceeds.

When a local-home snoop joins the entry, as stated under
`Conflicts and ordering`_, the far request goes on to the local home once
that snoop has been answered. This holds in every phase of the entry: before
its snoop leaves, while the snoop is at the far socket, in the cycle its
result arrives, and while its write is at the local home. Far data taken by
the joined snoop is not written by the entry unless its WriteBack has already
been issued. The far read is also held until the local home has answered
that WriteBack.

Tracker update ports
~~~~~~~~~~~~~~~~~~~~

Each tracker takes one allocation, one link response and one fabric event
(fabric response, fabric data, or a data flit sent) per cycle. When two of
them name one entry in one cycle the outcome is fixed.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - events on one entry in one cycle
     - outcome
   * - allocation and any other event
     - cannot occur. An allocation never names a live entry, and an entry
       freed in a cycle can be allocated from the next cycle.
   * - link response and fabric event
     - the link response is judged against the entry's state at the start of
       the cycle, and the fabric event then applies. A link response that
       meets an outbound WriteBack whose CompDBID has already arrived is a
       duplicate response.
   * - link response and timer expiry
     - the response is taken and the expiry is ignored
   * - ErrResp and CompData for one outbound read
     - the CompData is taken, and the ErrResp is logged as a duplicate
       response
   * - Cancel and a local answer to the named far request
     - the local answer is taken first, and the Cancel then applies

Containment
-----------

Timeouts
~~~~~~~~

The timeout is ``TIMEOUT.TICK_PERIOD`` cycles per tick times
``TIMEOUT.TICK_COUNT`` ticks. An entry expires after more than (``TICK_COUNT``
- 1) times ``TICK_PERIOD`` cycles and at most ``TICK_COUNT`` times
``TICK_PERIOD`` cycles. Expiries are reported one per cycle in each tracker,
so of *N* entries that expire in one cycle the last is reported *N* - 1
cycles after the first. Each answer is presented on the fabric output within
16 cycles of its report when the output is ready. A local request is
therefore answered within ``TICK_COUNT`` times ``TICK_PERIOD`` plus
``TRACKER_DEPTH`` + 17 cycles of its acceptance, unless its far response
has been decoded by then. Cycles in which the fabric holds the bridge's
response or data output (valid high, ready low) are not counted.

The timer of an outbound entry starts when its request is accepted at the
fabric port and runs in every state: while the request waits for an entry
(while every entry is busy, or behind parked requests after a link up), while
it waits on another entry, in a send queue, or for the far
response. It stops when the far response has been decoded, for CompData when
its data flit arrives. Read data that has been decoded is delivered once a
CompAck-table entry is free, however long that takes. The timer of a
snoop-tracker entry starts when its snoop is accepted or its
back-invalidation created, runs in every state, and stops when the far snoop
response has been decoded. An entry that has taken late SnpRespData of
its first snoop (see `Generations`_) keeps its timer running until the resent
snoop is answered, and one that keeps a dataless answer while its first
generation is marked stale keeps it running until that generation's
SnpCancelAck or late data. An expiry that reaches an entry whose timer has stopped is
ignored. Far-request entries time only their wait for
far WriteData. CompAck-table entries and far-snoop entries wait only on the
local fabric and are not timed.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - entry waiting for
     - on expiry
   * - a far response to a local request, or anything before it
     - ErrResp to the local requester. A Cancel follows when a ReadShared or
       ReadUnique had left on the link.
   * - a far response to a local WriteBack, or anything before it, while the
       link is up
     - ErrResp to the local requester, and the link is taken down, also when
       the WriteBack has not left on the link, because the requester drops
       its data while the far home still records this socket as owner. The
       far bridge's drain then writes the line poisoned at its home.
   * - far WriteData
     - a poisoned line is written to the local home and the filter entry is
       removed
   * - a far snoop response (first expiry)
     - the snoop is sent again under a new generation, and a SnpCancel follows
       for the old one. When every other generation of the entry is marked
       stale, the expiry is handled as a second expiry.
   * - a far snoop response (second expiry)
     - described under `Unanswered snoops`_

A message has left once link transmit has taken it from its send queue into
a flit. An outbound entry or request that expires before its message has left
is answered without sending it, and needs no Cancel. A request already in the
REQ send queue is withdrawn there and never leaves. A snoop-tracker entry
whose snoop has not left sends no SnpCancel on expiry. Its timer restarts, and
restarts again when the snoop is placed in the SNP send queue, so the far
socket has a whole timeout, less any wait in that queue, to answer it. The
expiry counts as the first, so a later expiry in the send queue or after the
snoop has left is a second expiry, and one while the entry still waits on a
lookup or on another entry restarts the timer again.

Generations
~~~~~~~~~~~

Every outbound and snoop-tracker entry carries a 3-bit generation that
advances on each allocation. When an entry expires after its message has
left, its generation is marked stale in a mask per entry, and allocation
skips stale generations. A request still in the REQ send queue at expiry is
marked too, and its mark clears when the request is withdrawn there. Otherwise
a stale mark clears only at the matching CancelAck or SnpCancelAck, or at link
down. A response whose generation is marked stale is
dropped and logged as a late response, and the mark stays. When an entry
frees and all of its generations are marked stale, generations exhausted is
logged and the link is taken down.

An outbound entry also keeps the generations whose stale mark a CancelAck has
cleared. Such a generation counts as acknowledged until it is allocated again
or marked stale again, or until link down. A further CancelAck for it answers
a Cancel copy that crossed the first CancelAck on the link, and it is dropped
without a record, changing no mark and no entry. The snoop tracker sends one
SnpCancel for each stale mark and keeps no such generations.

Response-arrived marks, the judgement of responses below and the clearing of
stale marks all follow link arrival order across every class. A CancelAck or
SnpCancelAck therefore clears its mark only after every data message that
arrived before it has been judged, and a late CompData never meets a reused
generation.

A link response to the outbound tracker or the snoop tracker is judged as
follows, in this order.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - response
     - outcome
   * - tag at or above the tracker's size
     - orphan response
   * - generation marked stale for that entry
     - late response, mark kept
   * - CancelAck for an acknowledged generation of that entry
     - dropped without a record
   * - entry live with this generation, and the response expected in its state
     - taken
   * - entry live with this generation, response not expected
     - duplicate response
   * - entry free and its last generation equals the response's
     - duplicate response
   * - any other
     - orphan response

A CancelAck or SnpCancelAck is expected only for a stale generation. Far
WriteData and WriteDataCancel are judged against the reverse map of far
request tags. Either is an orphan response when no live entry has its tag and
generation, and a duplicate response when that entry is not waiting for its
data. Every response that is not taken is dropped without stalling its class.

One late message is used rather than dropped. A SnpRespData of a stale
generation, arriving while the same snoop-tracker entry waits on the snoop it
resent for that line, is logged as a late response, and its data is taken as
the entry's result and answers the local home. The entry then frees when the
resent snoop is answered, and that answer is not passed on. A resent snoop
that has not yet left when the late data arrives is not sent. A local-home
snoop can join the entry as stated under `Conflicts and ordering`_ until it
frees. It is answered from the late data while the entry writes it, and
SnpResp_I once that write has finished. A second expiry still takes the link
down, without a further answer to the local home.

Cancel
~~~~~~

A Cancel names the outbound tag and generation of a request that timed out,
and a SnpCancel the snoop-tracker tag and generation of a snoop. The receiver
retires the named transaction. When it is live, only its local side is
finished, and no link response is sent for it other than the snoop result
stated below. A far read completes at the local home and its data is
discarded. A far WriteBack that was given CompDBID writes a poisoned line. A
far snoop that has been issued to the local caches completes there, and its
result (SnpRespData_I, SnpRespData_S, SnpResp_I or SnpResp_S, as the caches
answered) is sent under the cancelled tag and generation ahead of the
SnpCancelAck. Data is sent because it may be the only copy of a dirty line,
and a dataless result so that the snooper can tell it from a lost answer. A
far snoop cancelled before it was issued to the local caches is never issued,
and SnpResp_I is sent for it in the same way. The CancelAck or SnpCancelAck
echoes the tag and generation and is sent after every message already queued
for that transaction has left. A Cancel that names no live transaction is
answered at once, after any such queued message.

A Cancel without an answer is sent again a timeout after its last copy left,
until it is answered or the link goes down. The resend timer is kept per
outbound entry and restarts whenever a Cancel of that entry leaves, the first
Cancel of a newly stale generation included. A resend covers every generation
of the entry that is still marked stale. An expiry of the timer while a Cancel
of the entry is still queued to leave is ignored, and that Cancel restarts the
timer when it leaves. No copy therefore leaves less than a timeout after the
last copy of its generation. Resends of entries that are due at the same time
are served in turn, so a resend waits behind at most ``TRACKER_DEPTH`` - 1
resends of other entries. Once the CancelAck has cleared the mark, no
further copy is sent and a copy still queued is withdrawn. The mark clears 6
cycles after the CancelAck's header flit is received (``i_link_rx_valid``),
later by every cycle in which the CancelAck waits behind messages received
before it, and a copy already taken for sending can still leave on the link up
to 4 cycles after that. The far bridge answers every copy, also one that left before the
CancelAck arrived, and such an answer is dropped as stated under
`Generations`_.

The snooping bridge uses SnpRespData of a cancelled snoop as late data, as
stated under `Generations`_. The far transmitter can hold that data behind the
resent snoop's SnpResp while DAT lacks credits, but the SnpCancelAck for the
old generation always follows it. A dataless answer of the old generation is
logged as a late response and only shows that no data of that generation is
still on its way. The resent snoop's answer gives the state of the line. When
the filter held the line E and the resent snoop is answered without data while
the old generation is still marked stale, the entry keeps that answer and
waits. Late SnpRespData of the old generation is then used, and the line is
written to the home once. A late dataless answer of the old generation lets
the resent snoop's answer stand, whether it arrives before or after that
answer. When the SnpCancelAck for the old generation arrives and no answer of
that generation has arrived, that answer was lost on the link and may have
carried the only copy of the line, so the dataless answer does not stand. The
line is then answered poisoned, and the link stays up. A local-home snoop gets
poisoned SnpRespData_S when the resent snoop was answered SnpResp_S, because
the far socket keeps its copy, and poisoned SnpRespData_I otherwise. A
back-invalidation or snoop before read writes a poisoned WriteBack. The same
holds when that SnpCancelAck arrives first and the resent snoop's dataless
answer follows it. Note that the line is also answered poisoned when the first
snoop itself was lost on the link, although the far caches never saw it. The
entry timer keeps running while the entry waits, and a second expiry is
handled as under `Unanswered snoops`_.

Poisoning
~~~~~~~~~

Poison travels with the line in both directions, one bit per 32 bytes. The
bridge poisons a line, setting both bits, when its data flit is missing,
flagged or fails its check, when far data is due and times out, during the
drain, and for a snoop answered as under `Unanswered snoops`_. A poisoned line
that the bridge creates carries zero data.

Credit wait
~~~~~~~~~~~

Each send queue has a timer that runs in every cycle in which the message at
its head waits for a credit, and clears when that credit becomes available. It
has the same length as the entry timeout. On expiry a credit timeout is logged
and the link is taken down. The drain then finishes the inbound entries on the
local fabric.

Unanswered snoops
~~~~~~~~~~~~~~~~~

An unanswered snoop is never answered I on the far socket's behalf. When a
snoop expires a second time, or a snoop expires while every other generation
of its entry is marked stale, the snoop tracker answers for the line as follows
and the link is taken down. The far socket's drain then flushes its copies
before the link can come up again.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - snoop
     - filter held E
     - filter held S
   * - local-home snoop
     - poisoned SnpRespData_I to the local home
     - SnpResp_I to the local home
   * - back-invalidation or snoop before read
     - poisoned WriteBack to the local home
     - nothing written

A SnpCancel is queued for every snoop of the entry that has left. The filter
entry is removed, except after a snoop before read, whose filter entry already
holds the grant of the live far request and is kept. Note that the far socket
can read a stale shared copy of the line between the local answer and the end
of its own drain flush.

Link down and drain
~~~~~~~~~~~~~~~~~~~

A drain starts when ``i_link_up`` falls, when software clears
``CTRL.LINK_EN``, and when the bridge takes the link down itself. The bridge
takes the link down when an entry frees with every generation stale
(generations exhausted), on a credit timeout (credit timeout), when a
snoop-tracker entry expires a second time or cannot resend its snoop
(timeout), and when a local WriteBack times out while the link is up, sent or
not (timeout), and on no other expiry. At the start of every drain
``o_link_en`` falls and the bridge clears ``CTRL.LINK_EN``. No flit is sent after
the cycle in which ``o_link_en`` falls, and received flits are ignored from
then on, also while the link controller still holds ``i_link_up`` high. ``o_link_en`` follows
``CTRL.LINK_EN`` and stays low until software sets it again. A write of 1 to
``CTRL.LINK_EN`` before the drain has finished is ignored, and the bridge's
own clear wins over a write of 1 in the same cycle.

The transmitter keeps its queued messages while the link is down, and only
the drain discards them. A message queued while ``CTRL.LINK_EN`` is 1 and the
link is not yet up is sent once the link is up and its credit has returned.

The drain runs these steps:

1. The transmitter stops. Every queued message is discarded, and a message or
   data burst partly sent is dropped. Received flits are ignored. A flit
   received in the first cycle in which ``i_link_up`` is low, or in either of
   the two cycles before it, is dropped unparsed. A flit received three or
   more cycles before that cycle is parsed. When software clears
   ``CTRL.LINK_EN``, the access phase of its APB write counts as that cycle
   even while ``i_link_up`` stays high, so every flit received from the second
   cycle before the access phase on is dropped. When the bridge takes the link
   down itself, the cycle in which ``o_link_en`` falls counts as that cycle. A
   flit dropped unparsed takes
   no pool entry and returns no credit. Its messages are not counted in
   ``RX_COUNT``, raise no record and update no tracker, and far data among
   them reaches the home as poison.
2. Receive-pool entries that no consumer holds are flushed, and held entries
   are released by their consumers. A response that its consumer holds when
   the drain starts is judged after the drain has answered its entry, so it
   can be logged as a duplicate, orphan or late response. A far request or
   snoop that has not taken an inbound tracker entry by the second cycle of
   the drain, one held back by quiesce included, is discarded without a
   record. No far request or snoop received before a drain therefore reaches
   the local home after it.
3. Outbound ReadShared and ReadUnique entries answer ErrResp. An outbound
   WriteBack entry that has not given CompDBID answers Comp, and one that has
   takes the requester's WriteData or WriteDataCancel and drops it. The
   drain waits for that data, because a requester given CompDBID must send it
   whatever the link state, and an entry freed before it would take it for a
   later WriteBack. CompAck-table entries complete at the local CompAck as
   usual.
4. Inbound entries finish their local side, writing poisoned lines where far
   data was due.
5. The filter is swept one set per cycle. A poisoned WriteBack is issued for
   every line held E, and every entry is cleared. The sweep skips a line held E
   that has a live snoop-tracker entry or far WriteBack entry, because that
   entry writes the poisoned line itself. It also skips the line of a live far
   ReadShared or ReadUnique entry, unless the entry sent its data flit on the
   link before the drain and has not been cancelled. The far socket can hold
   such a line, so the sweep writes it poisoned. A data flit still on its way
   out in the first four cycles of the drain counts as sent. Any other far read
   entry that ends in the drain removes its line from the filter before it
   frees, because the drain discards its data. A far ReadShared or ReadUnique
   that misses the filter during the drain proceeds without recording its line,
   so no line is recorded when the drain has finished. The snoop tracker's
   filter operations go ahead of the sweep, and far requests take turns with
   it. The sweep still takes at least every other cycle in which others wait.

   A local-home snoop during the drain is answered without a far snoop. It
   gets poisoned SnpRespData_I when its line is held E and the local home has
   not yet taken the line from a WriteBack of the sweep, and SnpResp_I
   otherwise. A line that the sweep has read but whose WriteBack has not yet
   been issued counts as held E, and that WriteBack is then dropped. A
   WriteBack already issued goes on, and the home answers it Comp when it has
   ordered its own snoop first. A snoop that misses the filter while the sweep
   still holds lines of its set without a snoop-tracker entry looks the filter
   up again once they have one. The local home therefore never grants a line
   held E with its old value as good, in whatever order it takes the snoop and
   the WriteBack. When its conflict lookup proceeds at once and the fabric
   output is ready, a local-home snoop during the drain is answered within
   32 cycles of its acceptance. A snoop of a set whose lines still wait for
   snoop-tracker entries of the sweep is answered within 32 cycles of the
   last of them getting one.
6. ``o_flush_req`` is raised, and the drain waits for ``i_flush_done``.
7. Stale marks clear, transmit credit counters clear, and the scrambler
   returns to its seed.

The drain has finished when the flush is done, the sweep has finished and
``i_link_up`` is low. A drain that started while ``i_link_up`` was high
therefore waits for it to fall. Only then is ``STATUS.QUIESCED`` set, and only
then can link enable be set again. While
``CTRL.LINK_EN`` is 0, a local ReadShared, ReadUnique or WriteBack is answered
ErrResp at once without an entry. While it is 1 and the link is not yet up,
local requests are accepted and wait, each bounded by its timer. A
ReadShared, ReadUnique or WriteBack is not queued for the transmitter before
the link is up, so one that expires while the link is down is answered
without being sent and needs no Cancel. Requests held this way are sent once
the link is up, in any order among themselves, ahead of requests whose
lookup finishes later.

Quiesce
~~~~~~~

While ``CTRL.QUIESCE`` is 1, the request port accepts no local request.
``o_req_in_ready`` is low from the third cycle after the access phase of the
APB write that sets ``CTRL.QUIESCE`` up to the third cycle after the access
phase of the write that clears it. A request accepted before then takes a
tracker entry and completes as any other. A quiesce of any length therefore
holds back no accepted request and takes no link down. The bridge takes at
most two far requests out of its receive pool and returns their credits, and
they wait and are served once quiesce ends, unless a drain discards them
first. Snoops, responses and data still
flow, and every transaction in flight completes.
``STATUS.QUIESCED`` is set when no drain is running and no transaction is in
flight in either tracker, the CompAck table or the snoop tracker. A local
request that waits for an outbound entry counts as in flight. Clearing
``CTRL.QUIESCE`` resumes service.

Error causes
------------

Every detected fault produces one record. The record carries the cause, the
message class, the opcode, the tag, the generation and the receive flit
number, which counts the flits received with valid since link up, modulo
65,536, starting at 0. A record about a message, data messages included,
carries the number of the header flit that carried it. A fault found in a data
flit (check mismatch, flagged or unannounced data flit) carries that data
flit's own number, and a bad control word the number of its own flit. Fields that do not apply are zero. A field taken from a
slot that failed its CRC is recorded as received.

Every record that reaches the log increments the counter of its cause, also
when the log is full and the record is lost there. Units can find faults
faster than the log takes them, one record per cycle, so each unit queues its
records, and containment keeps one more queue per unit in front of the log.
The log keeps its records in the order in which they reached it, and every
record is either logged or counted lost, once. A record dropped on its way
never reaches the log. It counts only in ``ERR_LOG_STATUS.OVERFLOW`` and
raises ``IRQ_STATUS.OVERFLOW``, and its cause counter is not incremented. A
record is dropped on its way in two cases:

* It finds its queue full, in a unit (the outbound tracker, the snoop
  tracker, link transmit, link receive) or in containment.
* The log is full. In a cycle in which the log is full and no pop takes
  effect, containment passes one queued record on towards the log, which
  judges it in the next cycle, and drops every other record that it has
  held since an earlier cycle.

Link receive, link transmit, the outbound tracker, the inbound tracker and
the snoop tracker apply the same rule to their own records one cycle later.
In a cycle in which the log was full and not popped in the cycle before, each
of them passes on at most the one record that it sends towards containment in
that cycle, keeps the records that it finds in that cycle and drops every
other record that it holds, including those that wait in the snoop tracker
for a timeout record of exhausted generations. No unit and no queue of containment therefore keeps a
backlog while the log is full.

Losses of one cycle all count together. ``OVERFLOW`` shows a record lost at
the log, or dropped by containment because the log is full, in the cycle
after the loss. It shows a record that finds containment's queue full two
cycles after the loss, and a record dropped in a unit three cycles after.
While the log stays full, a record that a unit finds in cycle *f* is
therefore counted in ``OVERFLOW`` and, if it reaches the log, in the counter
of its cause from the cycles below at the latest. The counters then keep
their values until the next record is found.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - unit
     - ``OVERFLOW``
     - ``ERR_COUNT``
   * - link receive, link transmit, outbound tracker
     - *f* + 5
     - *f* + 6
   * - inbound tracker
     - *f* + 5
     - *f* + 5
   * - snoop tracker
     - *f* + 4
     - *f* + 5

Link receive finds the bad header, bad control word and flagged flit records
of a flit at ``i_link_rx_flit`` in cycle *t* in cycle *t* + 3. They are thus
counted in ``OVERFLOW`` from cycle *t* + 8 and in their cause counters from
cycle *t* + 9. Link transmit finds an excess credit refused from a return at
``i_link_crd_ret`` in cycle *t* in cycle *t* + 2, so it is counted in
``OVERFLOW`` from cycle *t* + 7 and in ``ERR_COUNT[9]`` from cycle *t* + 8.

.. list-table::
   :header-rows: 1
   :widths: 5 20 45 30

   * - code
     - cause
     - raised when
     - class, opcode, tag, generation
   * - 1
     - bad header
     - a full slot fails its CRC, or a group CRC fails
     - from the slot as received (for a group, DAT, its opcode and line 0)
   * - 2
     - bad control word
     - sync matches and the control CRC fails
     - zero
   * - 3
     - unknown opcode
     - reserved slot format, unknown full-slot opcode, compact group with an unknown opcode or a count of 0 or above 5
     - from the slot as received
   * - 4
     - orphan response
     - a response, CompData, SnpRespData or WriteData names no transaction, as judged under `Generations`_, or a WriteData or WriteDataCancel finds no live reverse-map entry
     - from the message
   * - 5
     - duplicate response
     - as judged under `Generations`_
     - from the message
   * - 6
     - late response
     - a response carries a stale generation
     - from the message
   * - 7
     - wrong beat count
     - a header flit that cuts a burst short, a data count that differs from the compact counts, an unannounced data flit, a data check mismatch
     - DAT, and the opcode, tag and generation of the affected line for a data check mismatch. DAT with opcode, tag and generation zero for a cut burst or a count that differs, with the number of the new header flit.
   * - 8
     - illegal snoop result
     - SnpUnique answered SnpResp_S or SnpRespData_S, or a snoop of a line the filter holds S answered with data
     - from the message
   * - 9
     - excess credit
     - a credit return is refused
     - opcode holds the credit type (0 to 4), class is REQ for a SHARED credit and the class of the type otherwise, tag, generation and flit number zero
   * - 10
     - pool overrun
     - a message arrives when its credit type has no room
     - from the message
   * - 11
     - flagged flit
     - ``i_link_rx_err`` is high with a flit
     - zero
   * - 12
     - duplicate far tag
     - a far request or snoop names a tag live under the same generation
     - from the message
   * - 13
     - timeout
     - an entry expires, or a local request expires while it waits for an entry and is answered ErrResp
     - class and opcode of its link message, its own tag and generation (for a far-request entry waiting for WriteData, RSP and CompDBID with the far tag and generation, and for a local request without an entry tag and generation zero)
   * - 14
     - generations exhausted
     - an entry frees with every generation stale
     - its tag
   * - 15
     - link down
     - ``i_link_up`` falls while ``o_link_en`` is high
     - zero
   * - 16
     - credit timeout
     - a send queue's credit wait expires
     - class, opcode, tag and generation of its head message

The class field is 0 for REQ, 1 for SNP, 2 for RSP and 3 for DAT. A message
logged as illegal snoop result is dropped, and its snoop-tracker entry keeps
waiting until its timer ends it.

Registers
---------

The registers are 32 bits wide at word-aligned byte addresses. Every access
completes in its access phase without wait states. An access to an unmapped
or unaligned address answers ``o_apb_pslverr`` high, reads zero and writes
nothing. A write to a read-only register or field has no effect and answers no
error, and a write to ``ERR_LOG_HEAD1`` pops nothing. Reserved bits read 0 and
ignore writes.

.. list-table:: Register map
   :header-rows: 1
   :widths: 14 22 64

   * - address
     - name
     - content
   * - 0x000
     - ``CTRL``
     - control
   * - 0x004
     - ``TIMEOUT``
     - entry and credit-wait timeout
   * - 0x008
     - ``POOL_LOCAL``
     - class floors of this bridge's header pool
   * - 0x00C
     - ``POOL_FAR_CLASS``
     - class floors of the far bridge's header pool
   * - 0x010
     - ``POOL_FAR_SHARED``
     - shared part and data pool of the far bridge
   * - 0x020
     - ``STATUS``
     - link and drain state
   * - 0x024
     - ``OCC_TRACKER``
     - tracker occupancy
   * - 0x028
     - ``OCC_TABLE``
     - CompAck table and snoop tracker occupancy
   * - 0x02C
     - ``PARAM_TRACKER``
     - build parameters
   * - 0x030
     - ``PARAM_FILTER``
     - build parameters
   * - 0x040
     - ``ERR_LOG_STATUS``
     - error log fill and overflow
   * - 0x044
     - ``ERR_LOG_HEAD0``
     - head record, first word
   * - 0x048
     - ``ERR_LOG_HEAD1``
     - head record, second word, read pops
   * - 0x050
     - ``IRQ_STATUS``
     - interrupt status
   * - 0x054
     - ``IRQ_MASK``
     - interrupt mask
   * - 0x080 + 4 × *c*
     - ``ERR_COUNT[c]``
     - counter of cause *c*, *c* = 1 to 16 (0x080 itself is unmapped)
   * - 0x100 to 0x10C
     - ``TX_COUNT[k]``
     - messages sent, class *k* = REQ, SNP, RSP, DAT at 0x100 + 4 × *k*
   * - 0x110 to 0x11C
     - ``RX_COUNT[k]``
     - messages received, class *k* at 0x110 + 4 × *k*

Access types are RW (read and write), RO (read only), W1C (write 1 to clear),
WC (any write clears) and RP (read pops).

.. list-table:: Register fields
   :header-rows: 1
   :widths: 18 10 18 8 10 36

   * - register
     - bits
     - field
     - access
     - reset
     - meaning
   * - ``CTRL``
     - [0]
     - ``LINK_EN``
     - RW
     - 0
     - drives ``o_link_en``. Cleared by the bridge when it takes the link down.
   * - ``CTRL``
     - [1]
     - ``QUIESCE``
     - RW
     - 0
     - stop new requests from both sides
   * - ``TIMEOUT``
     - [15:0]
     - ``TICK_PERIOD``
     - RW
     - 1024
     - cycles per tick, 0 acts as 1
   * - ``TIMEOUT``
     - [23:16]
     - ``TICK_COUNT``
     - RW
     - 16
     - ticks per timeout, 0 and 1 act as 2
   * - ``POOL_LOCAL``
     - [7:0], [15:8], [23:16]
     - ``REQ``, ``SNP``, ``RSP``
     - RW
     - 8 each
     - floors of this bridge's header pool, each at least 1, sum at most 128. Other values give undefined behaviour.
   * - ``POOL_FAR_CLASS``
     - [7:0], [15:8], [23:16]
     - ``REQ``, ``SNP``, ``RSP``
     - RW
     - 8 each
     - floors of the far bridge's header pool
   * - ``POOL_FAR_SHARED``
     - [7:0]
     - ``SHARED``
     - RW
     - 104
     - shared part of the far bridge's header pool
   * - ``POOL_FAR_SHARED``
     - [15:8]
     - ``DAT``
     - RW
     - 128
     - lines of the far bridge's data pool
   * - ``STATUS``
     - [0]
     - ``LINK_UP``
     - RO
     - 0
     - ``i_link_up``
   * - ``STATUS``
     - [1]
     - ``DRAINING``
     - RO
     - 0
     - a drain is running
   * - ``STATUS``
     - [2]
     - ``QUIESCED``
     - RO
     - 1
     - no drain running and nothing in flight, with ``CTRL.QUIESCE`` 1, or with
       ``CTRL.LINK_EN`` 0 and ``i_link_up`` low. A clear of ``CTRL.LINK_EN``
       starts a drain, and the bit is then set only once that drain has
       finished (`Link down and drain`_).
   * - ``STATUS``
     - [3]
     - ``FLUSH``
     - RO
     - 0
     - ``o_flush_req``
   * - ``OCC_TRACKER``
     - [8:0], [24:16]
     - ``OUTBOUND``, ``INBOUND``
     - RO
     - 0
     - live entries
   * - ``OCC_TABLE``
     - [5:0], [21:16]
     - ``COMPACK``, ``SNOOP``
     - RO
     - 0
     - live entries
   * - ``PARAM_TRACKER``
     - [8:0], [21:16]
     - ``TRACKER_DEPTH``, ``PA_WIDTH``
     - RO
     - parameter
     -
   * - ``PARAM_FILTER``
     - [12:0]
     - ``FILTER_SETS``
     - RO
     - parameter
     -
   * - ``ERR_LOG_STATUS``
     - [5:0]
     - ``COUNT``
     - RO
     - 0
     - records in the log
   * - ``ERR_LOG_STATUS``
     - [31:16]
     - ``OVERFLOW``
     - WC
     - 0
     - records lost at the log or on their way to it, saturating, counted as stated under `Error causes`_
   * - ``ERR_LOG_HEAD0``
     - [4:0], [9:8], [20:16], [31]
     - ``CAUSE``, ``CLASS``, ``OPCODE``, ``VALID``
     - RO
     - 0
     - head record, ``VALID`` 0 when the log is empty
   * - ``ERR_LOG_HEAD1``
     - [7:0], [10:8], [31:16]
     - ``TAG``, ``GEN``, ``FLIT``
     - RP
     - 0
     - head record. The read returns it and removes it from the log.
   * - ``IRQ_STATUS``
     - [0]
     - ``ERROR``
     - W1C
     - 0
     - a record entered the log
   * - ``IRQ_STATUS``
     - [1]
     - ``OVERFLOW``
     - W1C
     - 0
     - a record was lost, at the log or in a unit
   * - ``IRQ_STATUS``
     - [2]
     - ``LINK_DOWN``
     - W1C
     - 0
     - ``i_link_up`` fell
   * - ``IRQ_STATUS``
     - [3]
     - ``QUIESCED``
     - W1C
     - 0
     - ``STATUS.QUIESCED`` rose
   * - ``IRQ_STATUS``
     - [4]
     - ``LINK_UP``
     - W1C
     - 0
     - ``i_link_up`` rose
   * - ``IRQ_MASK``
     - [4:0]
     - ``MASK``
     - RW
     - 0x1F
     - 1 masks the matching status bit
   * - ``ERR_COUNT[c]``
     - [15:0]
     - ``COUNT``
     - WC
     - 0
     - faults of cause *c*, saturating, including those lost from the log
   * - ``TX_COUNT[k]``
     - [31:0]
     - ``COUNT``
     - WC
     - 0
     - messages of class *k* sent on the link, wrapping
   * - ``RX_COUNT[k]``
     - [31:0]
     - ``COUNT``
     - WC
     - 0
     - messages of class *k* parsed from the link, wrapping

``TIMEOUT`` and the three pool registers are guarded. They are sampled when
``i_link_up`` rises. A write while the link is up is read back at once, takes
effect at the next link up and answers no error. The far values must match
the far bridge's ``POOL_LOCAL`` and pool sizes.

An APB read that pops a record in the same cycle as a new record arrives keeps
both. A read of ``ERR_LOG_HEAD1`` while the log is empty returns zero and
removes nothing. A W1C write that meets a new event of the same bit leaves the
bit set, and a clearing write that meets a counted event leaves the counter at
1. Reset raises no interrupt.

Status and occupancy fields show the state of the previous cycle, and a
counter counts in the cycle after its event. ``OVERFLOW`` counts as stated
under `Error causes`_. ``TX_COUNT[DAT]`` and
``RX_COUNT[DAT]`` count a data message at its data flit, so a line of a burst
cut short, which has no data flit, is not counted.

Latency and throughput
----------------------

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - figure
     - target
     - measured
   * - fabric request to link flit
     - at most 8 cycles
     - from the cycle a request transfers at the request input to the cycle
       ``o_link_tx_valid`` carries it, with no conflict, empty send queues,
       credits available and the link up
   * - link data to fabric data
     - at most 8 cycles
     - from the cycle ``i_link_rx_valid`` carries the data flit to the cycle
       ``o_dat_out_valid`` presents the line, with empty pools and
       ``i_dat_out_ready`` high
   * - read throughput
     - at least 95 %
     - fraction of cycles with a transfer on the data output, with 128 reads
       outstanding to distinct lines whose footprint fits the far filter, a
       round trip of 100 cycles from this bridge's flit output to its flit
       input, and a link latency of 20 cycles each way. The figure is also
       reported with the far filter full, where every read costs a
       back-invalidation.

The read figure is a closed loop. Each of the 128 reads holds an outbound
entry for *L* + *W* cycles. *L* is the unloaded loop, the 100-cycle round
trip plus this bridge's request-to-flit and data-to-fabric latency and the
requester's turnaround. *W* is the wait that header batching adds in the far
transmitter at load. When a fraction *X* of the far transmitter's flits are
data flits, each header flit announces about *X*/(1 - *X*) lines and *W* is
about that many cycles, so

   *X* (*L* + *X*/(1 - *X*)) = 128.

With the largest data count of a header flit, *X* cannot exceed 20/21
(95.2 %) on a read stream, and the target lies just under that ceiling. At
*X* = 0.95, *W* is 19 cycles and *L* must not exceed 115 cycles. That leaves
15 cycles for this bridge's two latencies and the turnaround together, less
than the two 8-cycle budgets added. The throughput target therefore binds
more tightly than the latency targets.

Protocol model results
----------------------

Two rumur models check the cross-socket protocol at the smallest sizes at
which requests collide. ``make model`` translates each with rumur, compiles it
with ``-O2 -mcx16`` and runs it with a limit of five minutes. It runs the
message model three times: as written, in its ``WBFABRIC`` variant with one
requesting core in socket 0 (``HOMECORES`` 1), and in its ``TIMEOUTS``
variant at the reduced size given below.

The message model has two sockets with two cores each and one line homed in
socket 0. Bridge 0 acts only as home side and bridge 1 only as requester side.
Each link class is an ordered queue two messages deep, generations are 2 bits
wide, and a back-invalidation is an eviction that may occur in any state. The
model contains the conflict outcomes with deferral and the snoop before read.
A core whose outstanding WriteBack gave its data to a snoop answers a later
CompDBID with WriteDataCancel. With ``WBFABRIC`` set, a far snoop can also
miss the WriteBack of core 0 of socket 1 that waits on its lookup, as it would
miss one still waiting in the fabric, and that WriteBack then goes on to the
far home. A message that a state does not expect is an error.

With ``TIMEOUTS`` set, an outbound entry, a far WriteData wait and a far
snoop can expire in any state in which their timers run, and the Cancel,
SnpCancel, resend and link-down rules of `Containment`_ apply. A far snoop
cancelled after its issue sends the caches' result ahead of the SnpCancelAck,
and one cancelled before its issue sends SnpResp_I. With ``CLEANSNOOP`` set, a
far core whose E copy equals memory may also answer a snoop without data,
which is how a clean copy reaches the rules of `Cancel`_ for dataless
answers. Late data of a first snoop is held in the entry until the resent
snoop's answer has been taken, and answers the local home only then, where
the bridge answers at once. The entry frees at the same point in both.

The model checks single writer, data value and one transaction per line in
each direction as invariants. A further invariant fails when the snoop
tracker answers a line poisoned because no answer of its first snoop arrived
while no message was lost on the link. It also checks freedom from deadlock,
and as a liveness property that every request completes.

The pipeline model runs the conflict unit and the remote filter cycle by
cycle, with their tables and the stalls and bypasses stated in this document
and in the microarchitecture. It explores two independent start states. The
remote start has one remote-homed line, 2 outbound entries, a CompAck table of
2 entries, 2 far-snoop entries and the two-stage lookups of ports A and B. The
local start has three local lines in one set, 3 far-request entries, a snoop
tracker of 2 entries with 1 reserved for back-invalidations, a filter of
2 banks of 1 set of 2 ways with the per-set valid vector, a write queue of one
merged word per set, and the victim choice of `Remote filter`_. It checks one
transaction per line in each direction, that stage 2 gives the result of a
full compare against the whole table, that no far snoop is issued after a
response arrived and before the CompAck, that no back-invalidation passes a
far request, that the write queue and RAM together equal a reference copy of
the filter, inclusion, that no pinned way is chosen as victim, that every wait
names a live blocker, and freedom from deadlock.

.. list-table::
   :header-rows: 1
   :widths: 16 34 12 12 26

   * - model
     - configuration
     - states
     - time
     - result
   * - messages
     - no link faults, no timeouts
     - 2,721,252
     - 139 to 278 s
     - 11.1 million rules fired. Every invariant holds, no deadlock, every
       request completes.
   * - messages
     - ``WBFABRIC`` set, one requesting core in socket 0, no link faults, no
       timeouts
     - 391,882
     - 27 to 80 s
     - 1.2 million rules fired. Every invariant holds, no deadlock, every
       request completes.
   * - messages
     - ``WBFABRIC`` set, both cores of socket 0, no link faults, no timeouts
     - 4,521,264
     - 885 s
     - 18.1 million rules fired. Every invariant holds, no deadlock, every
       request completes. Past the limit of ``make model``, so run by hand.
   * - messages
     - ``WBFABRIC`` set, WriteData sent where WriteDataCancel is due
     - 1,412,792
     - 50 s
     - counterexample of review finding C-14. A far ReadUnique of core 1
       snoops the line from core 0, whose WriteBack then gets CompDBID.
   * - messages
     - ``TIMEOUTS`` set at full size, timeouts, Cancel and SnpCancel, link
       down with drain and flush
     - over 13.7 million
     - over 5 min
     - stopped unfinished, no error found up to then
   * - messages
     - ``TIMEOUTS`` and ``CLEANSNOOP`` set, one core in each socket, one
       outbound and one far-request entry, every entry expires, no Cancel
       resend
     - over 14.5 million
     - over 5 min
     - stopped unfinished, no error found up to then. With 3 generations,
       over 10.9 million states in the same time.
   * - messages
     - ``TIMEOUTS`` and ``CLEANSNOOP`` set, one core in each socket, one
       outbound and one far-request entry, only snoop-tracker entries expire
     - 205,324
     - 5 to 10 s
     - 680,000 rules fired. Every invariant holds, no deadlock, every
       request completes.
   * - messages
     - as above, no SnpCancel resend
     - 88,324
     - 2 s
     - 288,000 rules fired. Every invariant holds, no deadlock, every
       request completes.
   * - messages
     - ``TIMEOUTS`` and ``CLEANSNOOP`` set, one requesting core in socket 0,
       only snoop-tracker entries expire, no SnpCancel resend
     - 4,867,760
     - 229 s
     - 20.4 million rules fired. Every invariant holds, no deadlock, every
       request completes. Run by hand, because it is close to the limit of
       ``make model``.
   * - messages
     - the run of ``make model`` with no SnpCancel resend, and a SnpCancel of
       a far snoop that was never issued
       answered by the SnpCancelAck alone
     - 1,890
     - under 1 s
     - counterexample of review finding R4-4. The far core's ReadUnique is
       granted E, and a local-home SnpUnique is deferred behind its CompAck
       and cancelled there. The resent snoop finds the clean E copy and is
       answered SnpResp_I, and the line is answered poisoned with no message
       lost.
   * - messages
     - drop, duplicate and poison faults
     - over 6.5 million
     - over 2 min
     - stopped unfinished, no error found up to then
   * - pipeline
     - both start states, invariants and deadlock
     - 559,114
     - 105 to 173 s
     - 2.7 million rules fired. Every invariant holds, no deadlock.
   * - pipeline
     - liveness
     -
     - over 5 min
     - not checked

Times were taken on 4 to 8 threads of a loaded machine and vary with its
load. Only the finished
runs count as checked. Link faults are therefore written in the message model
but not verified, and timeouts, Cancel, link down, drain and flush are
verified only at the reduced size.

The message model leaves out a second line, credits and receive pools, Evict,
the flit format and data check, victim pinning, the credit-wait timeout, link
down on exhausted generations, quiesce, and resets. It classifies a duplicate that
arrives after its entry has freed as orphan, where `Generations`_ calls it a
duplicate when the entry's last generation matches.

The ``TIMEOUTS`` variant of ``make model`` has one core in each socket, one
outbound entry and one far-request entry, so no two requests of one socket
meet on the line while entries expire, and the far socket never holds the
line shared in two cores. Only snoop-tracker entries expire
(``REQEXPIRY`` 0), so Cancel, CancelAck and the take-down at the expiry of a
WriteBack are written but not verified. The run by hand with two cores in
socket 1 and two entries of each kind covers two far requests that meet
under the same rules, without SnpCancel resend. A resent SnpCancel waits
until its previous copy has been received, so at most one copy is on the
link. Neither run has link faults. Without them the answer of a first snoop always
arrives ahead of the resent snoop's answer, so a late dataless answer that
follows the resent answer, and the poisoned answer of a lost first answer,
are not reached.

The ``WBFABRIC`` variant of ``make model`` keeps core 1 of socket 0 idle in I.
The home then never serves two local requesters of the line, and a far
request, a local-home snoop of the bridge or a back-invalidation never meets a
second local copy or a second local request. Those states are checked by the
model as written, without ``WBFABRIC``. Core 0 of socket 0 still reads, writes
and is snooped, and the far snoops that miss a WriteBack in the fabric are
still caused by local-home snoops, far requests of the other core of socket 1
and back-invalidations.

The pipeline model accepts at most two far requests or local-home snoops
between two idle points, so the wait for a filter way when every way is
pinned, which needs three, is not reached. Every local line lies in set 0,
so the second bank is unused and a lookup and an update in different banks in
one cycle are not exercised. It leaves out the snoop before read, the reverse
tag maps, timeouts, Cancel, the drain and the floor of inbound entries for far
snoops.
