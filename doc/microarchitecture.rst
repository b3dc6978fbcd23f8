Dunnville-CCB microarchitecture
===============================

The bridge is built from eight units between a fabric input stage and a
fabric output stage. Link receive and link transmit face the far bridge. The
outbound tracker serves local requests for remote lines, and the inbound
tracker serves far requests and far snoops on the local fabric. The conflict
unit orders transactions that meet on one line, the remote filter tracks the
local lines the far socket holds, containment bounds every wait and drains the
block when the link fails, and the registers give software its view. Every
unit imports the package ``dcb_pkg``, which holds the opcodes, the message and
flit layouts, the widths derived from the parameters and the error causes.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - module
     - contents
   * - ``dcb_fab_in``
     - skid buffers on the snoop, response and data inputs, routing of
       responses and data by the unit field of their bridge id. Requests pass
       through to the request registers of the outbound tracker.
   * - ``dcb_fab_out``
     - one merge block (``dcb_fab_out_merge``) per fabric output with a hold
       register per source (``dcb_fab_out_hold``), which gives each source a
       registered ready without adding a cycle, round-robin arbitration and
       the output skid buffer, and a skid buffer on the snoop output
   * - ``dcb_link_rx``
     - descrambling, flit classification, header CRC checks, decode and
       format checks, header pool and data pool, credit return and running-count
       recovery, response-arrived marks
   * - ``dcb_link_tx``
     - send queues per class, the data arbiter and transmit data buffer, class
       arbitration and header packing, data streaming, scrambling, CRC
       generation, credit counters for the far pools
   * - ``dcb_out_tracker``
     - ``TRACKER_DEPTH`` outbound entries with generations and stale masks,
       the CompAck table
   * - ``dcb_in_tracker``
     - ``TRACKER_DEPTH`` inbound entries, the reverse maps of far request tags
       and far snoop tags
   * - ``dcb_conflict``
     - two lookup ports with two-stage line-address match, per-line waiting
       lists in arrival order and wake-up
   * - ``dcb_filter``
     - the banked remote filter, its write queue and victim choice, the snoop
       tracker for local-home snoops, back-invalidations and snoops before read
   * - ``dcb_contain``
     - timebase tick, per-entry age counters, Cancel schedule, credit-wait
       timers, error log and counters, link-down drain sequencer
   * - ``dcb_regs``
     - APB slave, configuration, status, error log access, counters, interrupt

Link receive and link transmit sit together in the block ``dcb_link``, and
the filter with its conflict and containment adapters (``dcb_filter_cfl``,
``dcb_filter_contain``) in the block ``dcb_remote``. The two trackers, the
conflict unit and ``dcb_remote`` form ``dcb_trackers``, which the local side
``dcb_local`` places between the fabric input and output stages. Containment
and the registers form ``dcb_control``. The top level keeps the ports and
joins ``dcb_link``, ``dcb_local`` and ``dcb_control``. The blocks only wire
their units.

Shared primitives are ``dcb_skid`` (built on ``dcb_skid_spare``, which also
shows its spare entry), ``dcb_pick`` (lowest set bit as an index, built on
``dcb_pick_first``, a prefix OR of log2 depth that gives it as a one-hot, and
``dcb_pick_encode``, which turns a one-hot into its index),
``dcb_pick_staged`` (the same pick split over two cycles by groups of 16),
``dcb_fifo`` (flop based, first-word fall-through), ``dcb_rr_arb``
(combinational grant, pointer advance on request), ``dcb_crc`` and
``dcb_scrambler`` (shared by both link units), and the RAM wrappers
``dcb_ram_1p`` and ``dcb_ram_1r1w``, whose macro choice is made in one place
(``dcb_ram_pkg``). Both RAM wrappers register their read data, which is valid
in the cycle after the read.

Internal interfaces
-------------------

Every internal stream is valid/ready with the payload stable while valid is
high and ready low. Fault records (``err_rec_t``) go from each unit to
containment, at most one per cycle per unit and without ready. A unit that
finds two faults in one cycle queues the second internally. Link receive,
link transmit, the outbound tracker and the snoop tracker report on
``o_err_lost`` (nets ``link_rx_err_lost``, ``link_tx_err_lost``,
``out_err_lost`` and ``flt_err_lost``) the number of records dropped from
their own queues, in the cycle after the drops.

.. list-table::
   :header-rows: 1
   :widths: 22 20 20 38

   * - stream
     - from
     - to
     - payload
   * - local request
     - ``dcb_fab_in``
     - ``dcb_out_tracker``
     - ``fab_req_t``
   * - local-home snoop
     - ``dcb_fab_in``
     - ``dcb_filter``
     - ``fab_snp_t``
   * - CompAck, WriteData, WriteDataCancel (units 0, 1)
     - ``dcb_fab_in``
     - ``dcb_out_tracker``
     - ``fab_rsp_t``, ``fab_dat_t``
   * - home and cache answers (unit 2)
     - ``dcb_fab_in``
     - ``dcb_in_tracker``
     - ``fab_rsp_t``, ``fab_dat_t``
   * - home answers to filter writes (unit 3)
     - ``dcb_fab_in``
     - ``dcb_filter``
     - ``fab_rsp_t``, ``fab_dat_t``
   * - far REQ, far SNP
     - ``dcb_link_rx``
     - ``dcb_in_tracker``
     - ``rx_msg_t``
   * - Comp, CompDBID, ErrResp, CancelAck
     - ``dcb_link_rx``
     - ``dcb_out_tracker``
     - ``rx_msg_t``
   * - SnpResp_I, SnpResp_S, SnpCancelAck
     - ``dcb_link_rx``
     - ``dcb_filter``
     - ``rx_msg_t``
   * - CompData
     - ``dcb_link_rx``
     - ``dcb_out_tracker``
     - ``rx_dat_t``
   * - WriteData, WriteDataCancel
     - ``dcb_link_rx``
     - ``dcb_in_tracker``
     - ``rx_dat_t``
   * - SnpRespData
     - ``dcb_link_rx``
     - ``dcb_filter``
     - ``rx_dat_t``
   * - response-arrived marks
     - ``dcb_link_rx``
     - ``dcb_out_tracker``
     - ``mark_t``, one per slot of the current header flit and one for the
       current data flit, no ready
   * - REQ messages
     - ``dcb_out_tracker``
     - ``dcb_link_tx``
     - ``msg_hdr_t``
   * - SNP messages
     - ``dcb_filter``
     - ``dcb_link_tx``
     - ``msg_hdr_t``
   * - RSP messages
     - ``dcb_in_tracker``
     - ``dcb_link_tx``
     - ``msg_hdr_t``
   * - WriteData and WriteDataCancel lines
     - ``dcb_out_tracker``
     - ``dcb_link_tx``
     - ``tx_dat_t`` with a handle naming the entry
   * - CompData and SnpRespData lines
     - ``dcb_in_tracker``
     - ``dcb_link_tx``
     - ``tx_dat_t``
   * - data flit sent
     - ``dcb_link_tx``
     - both trackers
     - ``tx_sent_t`` (source and handle), no ready
   * - fabric requests, snoops, responses, data
     - trackers and ``dcb_filter``
     - ``dcb_fab_out``
     - fabric types
   * - conflict lookup, port A
     - ``dcb_out_tracker``
     - ``dcb_conflict``
     - line address, entry, registered ready, result in the next cycle
   * - conflict lookup, port B
     - ``dcb_in_tracker``, ``dcb_filter``
     - ``dcb_conflict``
     - line address, entry kind and index, registered ready, result in the
       next cycle
   * - pool configuration
     - ``dcb_regs``
     - ``dcb_link_rx``, ``dcb_link_tx``
     - ``pool_cfg_t``

The response-arrived marks are given at decode in link arrival order, no
later than the cycle in which the message can be dequeued. A far snoop
decoded after a response therefore always sees its mark.

Pipelines and latency budgets
-----------------------------

The clock period at the slow corner is 1,739 ps, and a 32-bit add takes about
1.1 ns of it. Every pick over 128 entries and every wide compare is therefore
split over two stages, and RAM outputs are registered before use.

.. list-table:: Fabric request to link flit (8 cycles)
   :header-rows: 1
   :widths: 30 10 60

   * - unit
     - cycles
     - stages
   * - ``dcb_out_tracker``
     - 3
     - request register, allocation with conflict lookup stage 1, lookup
       stage 2 and send
   * - ``dcb_link_tx``
     - 4
     - send queue, arbitration and packing, CRC and scrambling, output register
   * - spare
     - 1
     -

.. list-table:: Link data flit to fabric data (8 cycles)
   :header-rows: 1
   :widths: 30 10 60

   * - unit
     - cycles
     - stages
   * - ``dcb_link_rx``
     - 5
     - input register, classification and header match, pool write, dequeue
       with bypass, data read
   * - ``dcb_out_tracker``
     - 2
     - entry check, CompAck-table allocation and id rewrite
   * - ``dcb_fab_out``
     - 1
     - output register

Far snoop data for a local-home snoop takes the same link receive cycles and
then three in ``dcb_filter_snoop``: the input register, the judgement, which
loads the line straight into the data register, and the data queue. It
reaches the fabric data output in 8 cycles.

The read throughput target leaves 15 cycles for both paths and the
requester's turnaround together, as stated in the interface specification
(Latency and throughput). The spare cycle of the request path is kept in
reserve.

Link receive
------------

The first stage registers the flit and the flag. Classification tests sync,
control CRC, slot CRCs and group CRC in parallel, together with the CRC-7 of
the descrambled line for a flit that can be data. The scrambler mask for the
next flit is computed one flit ahead, and descrambling is then one XOR. Decode
turns the four slots into up to four messages and the compact groups into a
queue of expected data headers.

The check stage forms two candidate masks for the next flit at once: the
mask advanced from the current state, and the mask seeded from bits [63:0] of
the flit in the input register. Because the generator is linear, the seeded
mask is a parity tree over those 64 bits, with the constant folded in. The
header test of the same flit (sync and control CRC) drives only the select
of the multiplexer in front of the mask register, so the reseed adds one
multiplexer level after the control CRC compare and no cycle. The transmitter
does the same in its output stage, where the select is whether the stage
holds a header flit and the seed comes from the header flit's registered
control word.

In the classification stage the header test decides between header and data.
Inside a burst, a flit with the sync, a failing control CRC and any passing
slot CRC is also taken as a header flit, one with a damaged control word. The
check stage registers the OR of the four slot CRC results beside them, so the
new term is a few gates on registered inputs in front of the cut. The strict
test, registered with the other checks, only decides whether a header flit
keeps a burst going, and a header flit that fails it
while data is expected starts the flush of the lines still owed. A burst cut
while another is being flushed waits behind it in a queue of four, which holds
the burst's header groups so that its lines can still be named. The data pool
keeps each cut burst's admitted count and sequence base under a three-bit
flush id, and the classifier gives it the id of the next flushed line a cycle
early, so the pool selects the record from registers. A data line that the
receiver poisons (flagged flit, check mismatch, or the rest of a burst after
one) carries a zero flag into the data pool, which clears the data at its
output as it does for flushed lines. A flagged or damaged header flit that
cuts a burst decodes no slot, so its wrong beat count record goes on the
first slot's record lane beside the flagged-flit or bad-control record on the
flit lane.

Link receive takes ``CTRL.LINK_EN`` straight from the register's flop. While
it is low, every stage acts as at link down, and the outputs of the decode
stage are dropped as well. The register falls in the cycle after the clearing
write, when decode holds a flit received two cycles before the write, so a
software clear drops exactly what a fall of link up in the write's access
phase would drop.

Both link units build every CRC from one primitive (``dcb_crc``) and the
scrambler mask from another (``dcb_scrambler``). The CRCs and the scrambler are
linear, so each output bit is the parity of the input bits that a constant row
selects. The rows are computed at elaboration from the bit-serial definitions
in ``dcb_pkg``, and an assertion in each user compares the result with those
definitions.

Receive pools
~~~~~~~~~~~~~

The receive side follows the input-buffer analysis of the thesis on the
self-compacting buffer (BAC, Buffer Auto-Compactante), section 2.4, "Problems
in Buffer Management", and its concurrent queue operations of section 3.5,
"Parallel Operations of the BAC" (titles translated from the Spanish). A
shared store uses space best but lets one congested output take all of it.
Each class therefore keeps a floor that only it can use. Many queues share one
store with an enqueue and a dequeue per cycle, even on the same queue. The BAC
keeps each queue compact by shifting its cells, which at 512 bits per line
would move far too much data per cycle. Here the entries stay where they are
written and the queues are lists of indices.

Every consumer has its own queue in the shared store, so a consumer that
stalls fills only its own queue and its class's room, and the other consumers
keep their rate. This is the many-queues-in-one-store model of the BAC with
the queues built as linked lists over a free list. Each queue has a head
pointer, a tail pointer and a count, and each entry has a next pointer. An
enqueue links the new entry behind the tail, and a dequeue moves the head to
its next entry. Both can happen in one cycle on the same queue, and a message
that arrives at an empty queue whose output queue has room bypasses the list.

The header pool has 128 entries in registers, each holding a decoded
``msg_hdr_t`` and its flit number. Its depth is the parameter ``HDR_DEPTH`` of
``dcb_link_rx`` and the data pool's is ``DAT_DEPTH``, both defaulting to the
package sizes, which the top level keeps. Each must be a power of two from 8
to 128. The shared part's room is ``HDR_DEPTH`` less the three floors, so the
floors must add up to no more than ``HDR_DEPTH``. A free list hands out up to
four indices per cycle, one per slot of a header flit, and takes back up to
four. There are
four queues: REQ and SNP to the inbound tracker, and RSP split by opcode at
arrival into one queue to the outbound tracker and one to the snoop tracker.
Occupancy is counted per credit type, so a message marked shared counts
against the shared part and any other against its class floor, whichever
queue it joins. A message that finds its part full is dropped and logged as
pool overrun before it takes an index. Each consumer has an output queue of
two registers, and its head drives the consumer's valid. A list pops whenever
its output queue holds at most one message, so the consumer's ready reaches
only the output queue's pointers and count, and a consumer that accepts every
cycle is never starved. An entry is released, and its credit counted for
return, in the cycle its consumer accepts it.

The store has no write-port multiplexers. Each entry decodes the four slot
indices and loads the message of the one slot that took it, and the flit
number and stamp, which are common to the whole header flit, go to every
entry written. Next pointers are written the same way from the four link
addresses, which always name distinct entries. Both writes use one module
(``dcb_link_rx_entry_write``) that decodes the indices and ors together the
data of the ports that name each entry. Each queue keeps a one-hot copy of
its head index, registered together with the binary index, and the head's
message, stamp and next pointer are read as an and-or over the entries
(``dcb_link_rx_head_read``) rather than through a binary multiplexer. The
writes and the head reads sit in their own modules so that synthesis maps
them one at a time.

The data pool has 128 lines in a 1R1W RAM, with each line's header, flit
number and sequence number in flops beside it. A data flit takes an index from
the free list and joins the queue of its opcode: CompData to the outbound
tracker, WriteData and WriteDataCancel to the inbound tracker and SnpRespData
to the snoop tracker. A poisoned line of a burst cut short can arrive in the same cycle,
so the free list hands out two indices per cycle. Each consumer has an output
queue three lines deep. One RAM read per cycle is given round-robin among the
queues whose output queue, with the read in flight, has room. That room is
judged from registers alone, which keeps the consumers' readies off the read
choice, and the third line lets a consumer that accepts every cycle keep its
rate. The index goes back to the free list in the cycle after the read is
issued, which keeps the readies off the free list's write path. The credit is
returned only when the consumer accepts the line. A line whose list is empty,
with no read in flight for its consumer, goes straight into the output queue
when it has room, which keeps the data flit within five cycles of the link.

.. list-table:: Data pool state
   :header-rows: 1
   :widths: 30 70

   * - register
     - content
   * - ``head_r``, ``tail_r``, ``count_r``
     - one linked list per consumer
   * - ``next_r``
     - next index of each line
   * - ``meta_r``
     - header, flit number, sequence number and the zero-data flag of each line
   * - ``inflight_r``
     - the consumer whose line is being read
   * - ``out_r``, ``out_count_r``
     - output queue of each consumer
   * - ``free_r``
     - DAT credit room

Both pools see the link state a cycle late, which keeps the flush off the
entry writes. A message that leaves its list in the cycle the link goes down,
or a line whose read is in flight then, is not pushed into its output queue,
and its index comes back only when the pool is reset. While the link is down
each output queue keeps only the message that its consumer is offered, and the
pool is reset once every output queue is empty.

Credit return adds up releases per credit type and sends at most 7 per type
per cycle on ``o_link_crd_ret``, keeping the remainder for later cycles. At
link up the whole capacity enters this counter once the pools are empty. The
running-count recovery adds its clamped count to the same counter.

Arrival order across the classes is kept here, because only link receive sees
it. Every data line is numbered in announcement order, and every RSP message
is stamped with the number of lines announced up to its own header flit. A
CancelAck at the head of its queue is held while any CompData numbered below
its stamp is still queued or awaited. The stamp is compared with the line at
the head of the outbound tracker's queue, with the next line awaited for the
current burst and for each cut burst still being flushed, and with the oldest
cut burst that still has lines queued. The last comparison is needed because a
cut burst that waits behind an older flush enters its lines behind newer data,
where the head of the queue does not bound them. The queue counts its flushed
lines per cut burst in four places, oldest first. A cut burst that finds the
four places taken is counted with the newest one, whose older base only holds
the acknowledgment longer. SnpCancelAck is held the same way against
SnpRespData. The release is registered, which costs the acknowledgment
one cycle and keeps the consumer's valid a flop output. The consuming tracker
then holds it once more until the data message in its own input register has
been judged. A late CompData or SnpRespData therefore always meets its stale
mark, and a stalled inbound tracker never delays a CancelAck.

A fault record that finds its lane queue full is dropped. The number dropped
in a cycle is registered and reported on ``o_err_lost``, and containment adds
it to the lost count. While containment reports the log closed
(``contain_log_closed``), each lane keeps only the record arriving in the
cycle, and every older record that is not granted is dropped and reported at
once.

Link transmit
-------------

Each class has a send queue eight messages deep. The RSP queue and the DAT
header queue share one sequence number so that an RSP message is never placed
behind a DAT message enqueued after it. The DAT arbiter alternates between the
outbound tracker (WriteData, WriteDataCancel) and the inbound tracker
(CompData, SnpRespData)
and writes each line into the transmit data buffer, 32 lines in a 1R1W RAM,
with its header in a flop queue. Each source has a one-line holding register,
and its ready is low only while that register is full. A line that loses the
write port, or finds the buffer full, waits there, so the ready is a flop
output and an uncontended line still goes straight to the buffer.

The packer builds one header flit per cycle from the heads of the queues, in the slot order and with the anti-starvation
slot of the interface specification, and checks credits for each slot before
it commits the flit. A burst of announced lines then streams from the
transmit data buffer, one flit per cycle. CRCs and the scrambler mask are
computed in the stage after packing, and the flit is registered at the
output. A data line's header leaves on the link 5 cycles after the line is
accepted, and its data flit 6 cycles after.

The packer decides every count in one cycle, and the credit counters take
its spend in the same cycle. To keep that loop short, every later choice is
formed for each possible count of the earlier slots, responses and groups
alike, and the real counts select among them in one and-or. Slot counts and
credits are carried as thermometer codes (bit *i* set when the count exceeds
*i*). A minimum is then an and, and a sum or a difference is an and-or of a
few terms, so the serial choice of responses, snoops and requests stays
shallow. The spendable credit of each type (at most four for a header type
and 20 for DAT) is registered beside its counter as a thermometer code, with
the result for every possible spend formed ahead, and the packer gives each
spend as a one-hot code as well as a count, so the counters select without a
decode. The data buffer gives each group's lines as a thermometer code too,
and a group fits when its code lies within the DAT code. The send queues
register their head valids, formed for every possible take, and the REQ queue
registers its head window the same way. Whether an older response holds back
a data group is judged one cycle ahead, for the window that each possible
response take leaves, and a group is held when one of its lines lies at or
beyond the response's stamp. That judgement is only used where a group can be
announced, which is never the cycle after an announcement, so it can ignore
that cycle's announcement. Each data source's line check is formed before the
write port is chosen.

The link state reaches the packer only as the final gate on the flit. The
drain is registered at the input and takes effect one cycle after
containment raises it and ends one cycle after it falls. The credit unit
registers full spendable credits with the same copy of the drain, because a
drain takes every message without credits.

Credit returns on ``i_link_crd_ret`` are registered at the port, which adds
one cycle to the credit loop.

Excess credit and credit-wait records wait in a small count per credit type
and class, drained one per cycle. A record that finds its count full is
dropped and reported on ``o_err_lost`` as in link receive. While containment
reports the log closed (``contain_log_closed``), each count keeps only the
record found in the cycle, and every older record that is not granted is
dropped and reported at once. A pending credit-wait record holds off every
excess credit record at the grant, because containment takes the link down
only on seeing it. It therefore leaves two cycles after its timer expires,
whether the log is open or closed.

While the link is down, messages stay in their queues. Only a drain discards
them, paced as on a live link, and every discarded data message is reported
on the data-flit-sent stream (``o_sent``) so that its tracker entry finishes
as if the flit had left.

The REQ send queue keeps a withdrawn bit per message. The outbound tracker
sets it at the push, from its stale mask, for a request whose entry has
expired and for a Cancel whose mark has cleared. Later, the tracker's
registered stale set and CancelAck clear events set it by tag and generation,
because they change the mask in the same cycle. The head window ends before
the first withdrawn message, and after a Cancel so that at most one Cancel
leaves per cycle. A withdrawn message at the head is dropped in a cycle
without a take. A dropped request is reported to the tracker and to
containment, which clear its mark, and its Cancels are withdrawn in the queue
at once and at the push for the next two cycles, until the cleared mask
reaches the push. Every Cancel taken into a flit is reported to containment
as sent. During a drain the head is not checked and nothing is reported.

Trackers
--------

The outbound tracker holds, per entry, the state, the requester's id, the line
address, the opcode, the generation, the eight-bit stale mask and the
response-arrived mark. Three update ports take an allocation, a link
response and a fabric event in one cycle, each writing only its own fields of
the entry. Every entry compares the index of each event with its own and
applies the events that name it in a fixed priority, so no event depends on
the result of another through an index. A WriteBack whose data a far snoop
took is marked by one update, whether the mark comes with its allocation from
the request registers or later from the conflict unit. The CompAck table has
32 entries with their own free list. A read entry moves to it when its data is
taken from the link, and the outbound entry can be allocated again in the
cycle after its data is accepted by the fabric output stage. A read entry
whose CompData has set its response-arrived mark ignores every expiry, so
read data that waits in the receive pool for a free CompAck-table entry is
delivered once one frees.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - module
     - contents
   * - ``dcb_out_tracker``
     - entry table and its updates, allocation and conflict lookup, timer
       expiry, drain, occupancy
   * - ``dcb_out_tracker_req``
     - request registers with their timer ages, the mark of a waiting
       WriteBack whose data a far snoop took
   * - ``dcb_out_tracker_alloc``
     - free-entry offer register
   * - ``dcb_out_tracker_send``
     - REQ messages and Cancels to link transmit, WriteData lines
   * - ``dcb_out_tracker_recv``
     - link responses and read data, their judgement, the CompAck table
   * - ``dcb_out_tracker_check``
     - judgement of one link response against the entry table
   * - ``dcb_out_tracker_ack``
     - CompAck-table free list
   * - ``dcb_out_tracker_answer``
     - answers owed after a timeout, wb-taken or drain, answers given at once
       without an entry, and the choice among them and link responses
   * - ``dcb_out_tracker_err``
     - error-record queues

The free entry is offered from a register one cycle ahead of need, and the
shared staged picker (``dcb_pick_staged``) refills it. The offered entry is
held out of the pick until it is taken. An entry freed in a cycle with no
other entry free is loaded into the offer register directly, so a waiting
request takes it in the next cycle. The conflict unit sees a free one cycle
after the update, and a lookup of the new allocation in that cycle would
have its table entry cleared by the free. A read has already left the
conflict unit when its data is delivered (see below), but any other entry
offered this way is held in the offer register for one more cycle. The generation of a new allocation is the
next one not marked stale in the entry's mask. Answers owed by containment
use the same picker over their flags.

Beside the stale mask, every entry keeps a mask of the generations whose mark
a CancelAck has cleared. A bit is set at that clear and cleared when its
generation is allocated or marked stale again, and at the drain's clear.
``dcb_out_tracker_check`` reads it beside the stale mask, on the same index,
and a CancelAck that finds its bit set is neither taken nor logged.

An entry that is answered while it waits on its conflict lookup (by a timeout,
by a far snoop that took its WriteBack data, or by the drain) moves to
WAIT_ANSWERED and keeps its place in the waiting list. When its lookup
proceeds it is not sent. It moves to ANSWER while its answer is still owed,
and otherwise to DROP, which frees it in the next cycle. DROP is reached
outside a drain, so a link that goes down at the right cycle starts the drain
with an entry in DROP.

An entry whose lookup proceeds while the link is down moves to PARKED, and its
line is written to a RAM of ``TRACKER_DEPTH`` lines indexed by entry. It is
not passed to link transmit, because the REQ queue would fill, hold every
later lookup result and stop allocation, and a queued request could still
leave after its entry had answered. Once the link is up, lookup results are
held while any entry is parked, and a register offers the lowest parked entry
to the REQ send register with its line read from the RAM. A parked entry that
expires, or meets the drain, moves to ANSWER without a stale mark.

The fabric response output takes an owed answer (after a timeout, a drain or
a taken WriteBack) whenever one is ready, and otherwise alternates between
link responses and at-once answers. A drain owes an answer to every entry in
one cycle, and the timeout bound holds only when these leave one per cycle.
The owed-answer flags are set from the entry's state before the cycle's
updates. Only an allocation, a far response and read data move an entry into
or out of the states that a drain answers, so the flags do not wait for a
lookup result or a local answer to settle the next state.

The outbound tracker puts a register on its own side of every handshake.
The request input, the link response and data inputs, the REQ and WriteData
outputs and the at-once answers pass through skid buffers, so each ready seen
by another unit is a register. A CancelAck waits while the data
skid holds a message in its spare as well as one at its output, because both
arrived before it. A Cancel is taken into a register before it meets the REQ
output, and it is dropped there when its stale mark has cleared in the
meantime. The events for containment (timer start and stop, stale set and
clear, WriteBack lost) leave from registers, one cycle after the update that
caused them. A stale set in the cycle of the drain's clear is dropped, as it
is in the entry table.

The REQ send register and its spare each keep the stale mark of the tag and
generation they hold, and the REQ output carries the withdrawn bit for the
send queue from a register. The marks follow the same set and clear events as
the entry table, so no message is looked up in the stale masks. A request
enters with its fresh generation unmarked, and a Cancel enters only while its
mark is set.

The read data output register also has a spare, so link data advances on a
registered room and the fabric's ready reaches only the two registers. Both
hold entries in delivery, and the entry at the output frees when the fabric
takes its data. The local CompAck and the data-flit-sent report are
registered on entry and act one cycle later, because their senders drive
them from logic. Write data is checked against the entry that it names by
that entry alone, without a search of the entries that await data.

The lookup request to port A is formed from registers of the tracker alone:
the request register, the offer register, and a copy of containment's link
enable registered once more in the tracker. It is offered without regard
to the port's ready, and the entry is allocated in the cycle the ready takes
it. Port A offers its result whatever the tracker's hold, and the tracker
takes it only in a cycle without hold, so the hold goes into the conflict unit
and the result comes back without meeting it. The entry frees seen by the
conflict unit (``o_look_free``) leave from a register one cycle after the
update, and so does the CompAck-table allocation. A read is reported free in
the same cycle as its CompAck-table allocation, because that entry then holds
the line, and its later free at delivery is not reported again. The read
loop therefore gains no cycle from the registered free.

Timer expiries arrive from a register in containment, which cannot see a
timer start or stop given in the same cycle. An entry ignores an expiry whose
generation or state does not match, and an entry allocated in the previous
cycle ignores every expiry, because a reallocation can reuse the generation
of an entry whose timer was never stopped. The inbound tracker's expiry input
is gated the same way in ``dcb_trackers`` with that tracker's registered timer
start. The inbound tracker then registers the expiry once more, and an entry
whose timer start leaves in the cycle of that register ignores it, because
the entry was not yet waiting when the expiry was sent.

Containment's hold for quiesce, registered once more in the tracker, drives
the request port's ready low and leaves allocation alone. The requests that
the hold finds in the request registers therefore take entries as usual, and
while the link is enabled they keep the tracker from reporting idle or
drained, so quiesced waits for them.

Each request register counts the ticks seen since its request was accepted,
from the cycle after acceptance, and marks the request expired at the
``TICK_COUNT``-th tick. An expired request is answered at once without an
entry and without a lookup: Comp for a WriteBack whose data a far snoop took,
ErrResp otherwise. An ErrResp given this way offers its timeout record, with
tag and generation zero, to the error queue. A request that gets
an entry sends its count with the timer start. The outbound timers load it,
count the tick of the start cycle as well, and are due at once when the count
is already reached, so an entry expires as if its timer had started at
acceptance. The other timers start from zero and ignore the tick of their
start cycle.

The error queue holds four records for each of its four sources: link
responses, link data, entry timeouts and timeouts in the request registers.
Records are registered before their queues. A record that finds its queue
full is dropped, and the number dropped in a cycle is
sent to containment one cycle later. While the log is closed, each queue
keeps only the record registered in the cycle, and the older records that
are not granted are dropped and counted at once.

When the local caches answer a far snoop with data, the inbound tracker names
the snoop entry to the conflict unit. Over the next three cycles the conflict
unit registers the entry, reads its line, and compares the line with every
outbound WriteBack that waits on its lookup and has not been sent. The first
match goes to the outbound tracker, which answers that WriteBack Comp and frees
the entry without sending it. The compare runs at data time rather than at the
snoop's lookup, so a WriteBack that arrives between the two is also caught.
The same line is compared in the same cycle with the WriteBacks held in the
tracker's request registers, which wait there while the tracker is full.
The spare entry of the request skid (``dcb_skid_spare``) is compared as well.
A match marks the request, and the tracker answers a marked WriteBack Comp from its allocation on.

The inbound tracker holds far requests and far snoops. A count of free entries
keeps eight of them for far snoops. A reverse map of 256 entries, indexed by
the far outbound tag, holds live, generation and entry index for far requests,
and a second map of 32 entries does the same for far snoops by the far
snoop-tracker tag. The maps are written when a message is accepted and freed
when its transaction ends. Far WriteData, Cancel and SnpCancel find their
entry through them.

The entry table (state, kind, far tag and generation, home id, cancel and map
marks) is kept in ``dcb_in_tracker_table`` under ``dcb_in_tracker``. Its
parts read the table and return update requests. Every entry decodes the
requests that name it and applies them in a fixed order.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - module
     - contents
   * - ``dcb_in_tracker_alloc``
     - input queues of far REQ and SNP, the reverse maps, allocation, Cancel
       and SnpCancel, the lookup skid buffer, the fabric request and snoop
       queues
   * - ``dcb_in_tracker_filter``
     - filter requests and results, pinned ways, the issue queue of local
       requests in filter order
   * - ``dcb_in_tracker_home``
     - home and cache answers, the link data queue, data flits sent, CompAck
       to the home
   * - ``dcb_in_tracker_write``
     - far WriteData and WriteDataCancel, the service register for poisoned
       writes, CancelAck, stale Comp and the SnpResp_I of a snoop cancelled
       before its issue, the write data queue to the home, the link response
       queue
   * - ``dcb_in_tracker_map``, ``dcb_in_tracker_queue``
     - reverse map, and a queue that takes several pushes per cycle

A far read is taken from its input queue and allocated in one cycle, and its
lookup waits in a skid buffer until port B takes it. A lookup that proceeds
moves the entry to the filter stage. The filter picker offers the entry one
cycle later, a register holds it with its line, and the request goes to the
filter from a second skid buffer. A result that lets the read go places the
entry in the issue queue. The head of that queue is registered with its line
before the request enters the fabric request queue. The conflict unit keeps
the lines and reads both into registers of its own, so the tracker gives it
the entry that each of the two registers will hold in the next cycle. A far
snoop that proceeds goes from its lookup result straight into the fabric snoop
queue. One already marked cancelled is not issued and moves to
``ST_CANCEL_RESP``, where the service register sends its SnpResp_I and moves
it to ``ST_CANCEL_ACK``. A cancelled snoop answered by the caches sends its
result as for a live one and also moves to ``ST_CANCEL_ACK``, so its reverse
map slot is cleared only with the SnpCancelAck.

Every output to another unit leaves a register, and every ready is either
registered or the ready of a skid buffer, with one exception. The line-read
entries (``o_line_rd_entry``) are formed from the pick and the issue queue,
and the conflict unit registers the lines they select. Those lines are written
into registers here without further logic. The pinned ways (``o_pin_ways``)
are compared with the filter's stage 1 set and registered, so they reach the
filter with stage 2. During the drain a read whose data flit was reported
sent before the drain drops its pin once it waits for its CompAck, so the
sweep writes its line poisoned. A sent report counts as before the drain
unless the drain has been on for five cycles, which covers the transmitter's
own drain register, the report's path and its input register here, and in
those cycles a read still sending its data drops its pin as well. A read that ends in the drain
without such a report, or after a Cancel, moves to the removal of its line
instead of freeing.

Filter results and snoop goes reach the tracker late in the cycle. Each entry
decodes its own hit from the named entry and its own wait state, and the table
prepares every entry's next state, cancel mark and free flag without them, so
a result or a go only selects among prepared values. The free count adds a
removal by the filter last in the same way, and the issue queue prepares its
slot, room test and pointers for each number of earlier pushes in the cycle.

Pins and held marks clear from the registered free state, a cycle after the
entry frees. A free entry reads neither, and its way stays pinned for that
cycle only. A removal that the filter tells to retry returns to its own state
by that entry's own update. The hold for quiesce is registered in the allocation, as in the
outbound tracker, and so is the drain. From the drain's second cycle the input
queues of far REQ and SNP pop one message per cycle without judging it, push
nothing, and keep their readies high, so link receive can release the message
it holds for them. A message given an entry in the drain's first cycle is
finished by the drain with the other entries. Fault records from the six sources are registered before
they enter the eight-record queue, which passes its head on every cycle.
While containment reports the log closed (``contain_log_closed``), the queue
keeps only the records entering in that cycle, the head still leaves, and
every older record is dropped and reported on ``o_err_lost`` at once.

The readies of home answers and far write data are judged a cycle ahead.
Far write data is registered on entry, together with its reverse-map slot
as it will stand in the next cycle (with a set or clear of that tag in the
entry cycle applied), so it is judged exactly as by a lookup in the next
cycle. Its entry update takes the next cycle. The write data queue to the
home holds three lines and accepts far write data while it held at most one
in the cycle before, because one more can be waiting in the input register.
The link response queue is eight deep and takes one push per cycle from each of
its three sources, in this order: the service register, home answers, and
cancels answered at once. It accepts while it held at most two messages in
the cycle before. The fabric snoop queue is eight deep and takes snoop
lookups while it held at most two snoops in the cycle before, because up to
six snoop lookups can be past that check.

Entry frees are announced to the conflict unit a cycle after the entry goes
free. In that cycle the entry reads as answered, so that a local-home snoop
that meets it is deferred and at once woken. The free picker cannot offer the
entry again before the announcement. The service picker feeds a register, and
the entry it holds is masked from the picker until its state moves. Far write
data written in a cycle goes ahead of a poisoned write. A far WriteDataCancel
takes the path of far WriteData, and its slot in the write data queue carries
a mark, so the entry frees when the home accepts it and skips the filter
removal. A Cancel or SnpCancel
that meets the last step of its transaction in the same cycle (a home answer,
a data flit sent, a write taken by the home, or a service) is answered at
once, behind the message of that step.

Conflict unit
-------------

The unit is split into seven modules.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - module
     - contents
   * - ``dcb_conflict``
     - the line addresses and kind bits, the CompAck table, the taken-WriteBack
       compare, the wake-up marks and the one-per-line assertions
   * - ``dcb_conflict_port_a``
     - lookup port A with its spare register, retry pipeline and two stages
   * - ``dcb_conflict_port_b``
     - lookup port B with its spare register, retry pipeline and two stages
   * - ``dcb_conflict_table``
     - the wait state of one table (outbound, inbound or snoop tracker), used
       three times
   * - ``dcb_conflict_wake``
     - the blockers waited on in one table and the registered wake-up
       broadcast, used four times

Port A serves the outbound tracker, whose lines are homed in the far socket.
Port B is shared by the inbound tracker and the filter, whose far-snoop
lookups compare with remote-homed entries and whose far-request and
local-home snoop lookups compare with local-homed entries. An entry is written
into the table in the cycle it is accepted and is visible to lookups from the
next cycle.

Lookup stages
~~~~~~~~~~~~~

Stage 1 compares the low four bits of the line address with every allocated
entry and registers a candidate vector. Stage 2 compares the remaining bits
for the candidates, qualifies each candidate by its state at stage 2 (done,
sent, response arrived, answered by the home, back-invalidation, queued tail)
and reduces the result to one blocker index. Every pick takes the lowest set
bit as a one-hot, so the table updates need no index decode. A lookup also
compares with the allocations of the same cycle on port A, on the other half
of port B and in the snoop tracker without lookup, and two new entries of one
line never both proceed.

.. list-table:: Lookup latency
   :header-rows: 1
   :widths: 40 60

   * - case
     - result
   * - port A, new lookup
     - in the cycle after acceptance, later by one cycle for each cycle in
       which ``i_a_hold`` holds the result stage, and by one more when the
       lookup was accepted while a result was held
   * - port B, new lookup
     - in the cycle after acceptance, or one cycle later for the second of
       two lookups accepted in one cycle

Both ports register their readies. A port whose stage 1 is taken in the cycle
of an acceptance keeps the new lookup in a spare register and drops its ready
for the next cycle. The spare goes first, then a repeated lookup, then new
lookups. The ready is also low while a repeated lookup waits in the last retry
register, so the woken entries are never starved by a stream of new ones. On
port B, back-invalidations go first among new lookups, and local-home snoops
and far lookups take turns. Port B never holds a result, because its callers
start a lookup only when their fabric queue has room. A woken port B entry is
picked only when the fabric queue of its kind has room, and it goes back among
the woken entries if that room has gone by the time it reaches stage 1.

The results leave the unit from the stage-2 registers through the compare and
the candidate reduction. The table update of a result (done or waiting, the
blocker recorded, and the successor bit of the tail it queues behind) is
registered, with the entry as a one-hot vector so that the tables need no
decode, and applied in the next cycle. In that cycle the tables present
done and tail with the pending update already applied, so the lookup then in
stage 2 sees the same state as if the update had been made with the result.
The blocker mark goes to the wake modules in the cycle of the result, so a
blocker freed in that cycle still wakes its waiter. A tail freed in the cycle
of the result takes no successor.

The answered and WriteBack bits of inbound entries (``i_in_answered``,
``i_in_write``) are registered on entry to the unit, so stage 2 judges them as
they stood one cycle earlier. The WriteBack bit is fixed from the entry's
allocation, which is at least a cycle before port B takes its lookup, so its
copy is exact. A far request that the home answers in the cycle before a
local-home snoop reaches stage 2 is still taken as not answered, and the snoop
proceeds. A snoop that the home sends after its answer passes the fabric
input, the filter lookup and the snoop tracker before its own lookup, which is
several cycles longer than the answer's path into the inbound tracker, so the
order the home gave them is kept.

The frees reported by the trackers reach only registers inside the unit. A
port A result is offered in every cycle in which stage 2 holds a live lookup,
and the port A hold decides only whether it is committed inside the unit, so
the result does not depend on the hold. The commit of a port B result depends only on the unit's own state and the
snoop-tracker frees, which the filter registers. The trackers never free an
outbound or inbound entry that is in lookup or waiting, which the unit
asserts. A snoop-tracker entry can time
out in lookup, and its result is then dropped.

Waiting lists
~~~~~~~~~~~~~

Each table holds, per entry, the bits valid, done, waiting, woken, queued and
successor, and the kind and index of the entry waited for, and updates them
from the events that name it. Queued is set by a wait result and cleared when
the entry proceeds. Successor is set when a later
lookup queues behind the entry. A queued entry without a successor is the tail
of its line.

A new lookup of a local request, far request, far snoop or local-home snoop
that finds the tail of its own kind on its line waits for that tail, ahead of
any blocker the table names, and sets the tail's successor bit. The entries of
one line and kind therefore form a chain in the order of their first wait, and
each waits for the one ahead of it to free. A repeated lookup ignores the
queued entries, because every entry ahead of it has freed by the time it is
woken. When a queued snoop-tracker entry times out, the entry behind it is
woken early and its order against the entries further ahead is lost.

Wake-up
~~~~~~~

Each wake module registers the blocker marks of both ports and the free vector
of its table, so a blocker that frees in the cycle its waiter is recorded
still wakes it. A freed blocker that was waited on becomes pending, and one
pending blocker per table and cycle is picked and registered as the broadcast.
Every waiting entry compares its recorded blocker with the four broadcasts and
moves to woken. One woken entry per port and cycle is picked into a two-stage
retry pipeline, which reads its line address and presents it to stage 1.

A move from outbound entry *i* to CompAck-table entry *j* sets match bit *j*
in every lookup in stage 1 or stage 2 that holds match bit *i*, including the
lookup entering stage 1 in that cycle. The response-arrived mark is read at
stage 2.

Remote filter
-------------

The filter is split into ``FILTER_SETS``/256 banks, each 256 sets deep. A set
is 16 ways of tag and state in three words of up to six ways each. A way holds
a tag of ``LINE_W`` - log2(``FILTER_SETS``) bits and a 2-bit state, at most
40 bits (``PA_WIDTH`` 52 with 256 sets), and six ways fit in a 256-bit word. A
per-set valid vector in registers, cleared by reset, marks sets that have
never been written, and a lookup of such a set reads all ways invalid whatever
the macros return. This makes the filter usable in the first cycle after
reset without a clearing pass. The vector is read at stage 1 and written a
cycle after the drain of the set, and the read takes that pending write into
account.

The filter takes one access per bank and cycle. It picks snoop updates first,
then WriteBack removals, then snoop lookups, then far allocations, and
lookups win the bank over the write-queue drain. The queue drains one entry a
cycle. That entry is chosen a cycle ahead, round robin over the queued sets,
and waits when the lookup of its cycle reads its bank, so neither the macro
enables nor the write data depend on the choice of the cycle. With a single
bank (256 sets) the lookup and the write of one far allocation cannot share
the bank's one port, and the write takes the next cycle.

A lookup takes three stages, and its far result is registered at the end of
the last one.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - 0
     - The source is picked and the three words of the set are read. Whether
       the write queue holds the set is registered beside the read.
   * - 1
     - The words, or the write queue's copy of the set, are compared with the
       tag in every way. The hit, valid and E masks are registered with the
       words. The set goes to the inbound tracker and the snoop tracker for
       their pinned ways.
   * - 2
     - Hit, miss and victim are decided from the registered masks and pins.
       The whole updated set is placed in the write queue, because the macros
       have no write mask. The far result is registered, and the index of a
       new snoop-tracker entry is chosen.
   * - 3
     - The far result reaches the inbound tracker. The result of a snoop
       lookup or update, registered at the end of stage 2, is applied to its
       snoop-tracker entry, and a new entry is written to the table. The
       chosen index is not offered again in this cycle.

Stage 0 takes a snoop-tracker operation first, then a sweep set or a far
request. A far request that waited while a sweep set went goes ahead of the
next set, and a sweep set passed over for another source goes first in the
next cycle it can, so the sweep advances at least every other cycle. A
lookup is not started in the cycle after a lookup of the same set, and the
source it comes from holds the others behind it for that cycle. The earlier
lookup has then left stage 2 when the later one reaches stage 1. Its update is
in the write queue, and a snoop-tracker entry it created is in the table that
stage 2 reads. A snoop lookup that hits pins its way when stage 3 applies its
result, which is the cycle in which the later lookup is in stage 1, so the pin
compare also takes the way pinned by the result in stage 3. A far result
reaches the inbound tracker only in that cycle, so the inbound tracker's
compare sees its pin a cycle later. A far read right behind a far request of
its set therefore takes that pin from the filter's result register, compared
with its set in stage 1. A sweep read instead waits while a far request of
its set is in stage 2, and starts at least three cycles after it. Lookups of
different sets start in consecutive cycles.

A far request held back only by a lookup of its own set is taken into a
parking register, so the ready to the inbound tracker never depends on the
request's address. No lookup starts in that cycle, and the parked request
starts first in the next one, when stage 1 is empty, so it keeps its place
among the lookups. The sweep gives way to a far request whose turn it is even
when that request is then parked, and the macros are read for it in that
cycle, so neither the address select nor the macro enables wait for the far
request's set compare.

A new update to a set already queued replaces the queued word and is merged
from that newest word. A drain and an enqueue to the same set in one cycle
leave the new word queued. No update to a set is lost.

Victim choice takes an invalid way when there is one. Otherwise it removes the
ways whose line is pinned by a far-request entry or a snoop-tracker entry, and
applies the round-robin pointer of the set to the rest: the first unpinned way
at or above the pointer is taken, else the first unpinned way. The pinned ways
arrive late in stage 2, so both picks run side by side and the updated set is
formed for the way each operation would take, with only the write enable and
the result waiting for the pins. The pinned ways come from a compare of the
stage 1 set with the set and way recorded in every far-request and
snoop-tracker entry. The inbound tracker registers its compare and the filter
registers the snoop tracker's. When only ways pinned by snoop-tracker entries
remain, the allocation retries. When every way is pinned by far-request
entries, the retried far request is woken as its result leaves and repeats
only the filter access until one of them has freed, because the filter does
not see those frees. A far allocation whose victim
needs a back-invalidation while no snoop-tracker entry is free for it also
retries. The filter passes each wake-up of the snoop tracker to the inbound
tracker a cycle later, because a retry reaches the inbound tracker a cycle
after its decision and a wake-up acts only on an entry that already waits.
Filter updates at snoop completion find their way by tag, never by a stored
way.

The snoop tracker has ``SNOOP_DEPTH`` entries, of which ``SNOOP_FLOOR`` are
reserved for back-invalidations. Both are parameters of ``dcb_filter`` and
``dcb_remote``, 32 and 8 by default, and the bridge always uses the defaults.
The layout of the filter alone and one run of its unit testbench use fewer
entries. It issues far snoops into the SNP send queue, answers the
local home, and issues WriteBack and WriteData under its own bridge ids. A
back-invalidation wins a snoop-tracker entry over a new local-home snoop in
the same cycle. The entry table is in ``dcb_filter_snoop`` and its next-state
logic in ``dcb_filter_snoop_entry``, with one ``dcb_filter_snoop_entry_next``
per entry.
The link side (far snoops, SnpCancel and the judgement of far answers) is in
``dcb_filter_snoop_link``, and the home side (snoop responses, WriteBack,
snoop data and WriteData) in ``dcb_filter_snoop_home``.

Every stream that leaves the snoop tracker for another unit (conflict lookup,
SNP send queue, fabric request and response) leaves through a skid buffer, so
the ready of the receiver stops at that buffer. Conflict results are
registered in ``dcb_filter_cfl`` before they reach the table. The wake-up of
far requests that wait for a filter way, the frees reported to port B, the
timer starts and the busy count leave from registers. The drain request, the
stale clear and the expiry from containment are registered on their way in,
so the filter acts on them a cycle after containment.

A snoop-tracker expiry passes containment's register and the filter's input
register, and nothing withdraws it on the way, so it can reach an entry that
has freed and been allocated again meanwhile. Every entry therefore keeps a
3-bit allocation count, which advances at each allocation by the filter
pipeline or by a fabric snoop. ``dcb_filter_contain`` sends the entry's count
with each timer start, containment keeps it in the timer's generation field
and returns it with the expiry, and the tracker acts on an expiry only when
the returned count equals the entry's. One bit would not do, because a start
can wait several cycles in the start pick while the old timer is still due.
A snoop that expired before it left restarts its timer when it is handed to
the SNP send queue. The count advances then as well, so an expiry of the
earlier run that is still on its way is dropped rather than taken as the
second. Both the restart and the count step are decided from the registered
table and the send pick, and nothing is added to the entry next state. A
stale expiry could be taken only if an entry's count advanced eight times
before any of its new starts reached containment.

An entry is timed (``o_timed``) from its allocation until the far answer of
its current generation has been decoded, and while its late bit is set. When
the flag falls, ``dcb_filter_contain`` sends a timer stop. The snoop tracker
itself tells containment when to take the link down, through ``o_lost``, which
leaves from a register a cycle after an entry answers for its line on a final
expiry, ends a late wait at a second expiry, or frees with every generation
marked stale. An expiry that no entry acts on, such as one still on its way
when the far answer arrived, therefore never takes the link down.

An entry whose snoop has not left restarts its timer at every expiry and logs
a timeout record each time, so its wait is bounded only by the entry it waits
for. These waits cannot close a cycle. A local-home snoop waits for a far
request that the home has answered, which needs only its data flit or its far
WriteData, or for another local-home snoop of its line. Because the home
serializes transactions per line, that other snoop has already answered the
home and has only its filter update left. A back-invalidation waits for a far
WriteBack that has passed its own lookup, which the filter never holds behind
a back-invalidation, or behind a local-home snoop that has already been sent.
A joined snoop waits for an entry that has passed its lookup and is never
behind another snoop, since that snoop would be a second unanswered home snoop
of the line. Every chain therefore ends at a sent snoop, a far WriteData or a
credit wait, each with its own timer.

Far answers take three cycles. A response or snoop data is registered on
arrival, judged in the next cycle against the registered table, and the
judgement is applied to the table in the cycle after that. Snoop data is
written to the entry's buffer slot when it is judged. An answer is not judged
while its entry was judged in the cycle before or expires in the same cycle,
and not in the cycle that clears the stale marks, so every judgement reads an
entry that holds all earlier events. An entry whose answer is being judged
does not answer for its line in that drain cycle. A response and data of one
entry present together are judged response first. No response is taken from
the link while snoop data waits in its register, which keeps their arrival
order.

Far data taken by a local-home snoop, including late data of its first
snoop, is loaded into the home side's data register in the cycle it is
judged, with the entry's home id and the far poison bits. The entry then
skips ``ST_DAT_DUE`` when the judgement is applied and goes on to its filter
update, or frees when it keeps the filter entry. When the data pick takes the
data register in that cycle or the data queue is full, the entry takes the
usual path through ``ST_DAT_DUE`` and the data pick. Data for
back-invalidations, snoops before read and their joiners always takes the
usual path.

A local-home snoop joins a back-invalidation only after the
back-invalidation has sent its snoop. If the back-invalidation's write is
already issued, the joining snoop is answered at once with its data. A
local-home snoop that misses the filter is compared by line with every
back-invalidation and sweep write that has not finished, and joins the one it
finds. When that entry has already issued its WriteBack, the snoop is answered
at once with the entry's data, poisoned for a sweep write, and an entry whose
WriteBack is not yet issued skips it. When the snoop finds none while the
sweep still holds lines of its set without an entry, it returns to the filter
queue and looks up again. Such lines are in the sweep queue, whose sets rise
from its head to the last set pushed, or, for one cycle after their
allocation, in the snoop tracker's allocation register. A sweep read of the
snoop's set that enters behind the snoop finds the line already removed by
the snoop's own hit, so the sweep stages need no compare. A local-home snoop that finds a snoop before read of its
line joins it in the same way, and the snoop-tracker entry is linked to the
joiner and answers it from its result.

Far snoop data is kept in the data buffer slot of the entry that took it, and
a joiner reads it from there. An entry whose joiner answers from its data, or
from the result of a snoop before read, is held until that answer is taken by
the fabric output. While held, a back-invalidation does not free, and a snoop
before read issues neither its WriteBack nor the release of its far read. An entry that is
released before its WriteBack was issued skips the write.

Each entry has its own next-state logic. It takes the events whose index
equals its own and applies them in a fixed order: allocation, outputs taken,
the filter result, joins, far answers, the conflict result, answers passed on
by a joined entry, home answers, expiry and drain. No event reads the result of another event of the same cycle through an
index. An event on one entry that changes another is decoded by the other entry
from the registered table and the event's fields, as follows.

- A join sets the joiner link of the joined entry, which finds its own index
  in the join. A conflict join is judged on the registered state of the joined
  entry and on the output that entry hands over in the same cycle. A join
  found by the filter result of the same cycle takes the entry first, and the
  conflict join is then refused.
- A far answer, expiry or drain that ends an entry with a joiner names the
  joiner from the registered joiner link, or from a join made in the same
  cycle. The joiner compares that index with its own and takes its answer in
  that cycle, so a join made in the cycle its entry's result arrives is
  answered from that result.
- The answer of a joiner releases the hold of the entry named in its source
  field, read from the registered table.

A snoop result reaches the table a cycle after its decision, so the table
checks again what the decision read from other entries. A join is taken only
when the entry named is still joinable, and a snoop sent to the far socket
beside a waiting back-invalidation needs that back-invalidation still waiting
on its lookup. When either has moved on in that cycle, the snoop looks the
filter up again. A hit is answered locally when the drain had started at the
decision, which is also when the line was removed from the filter.

During the drain, an entry answers for its line when its registered state is
due to be sent or sent and no far answer moves it on in that cycle. An entry
that becomes due to be sent in a drain cycle answers in the next cycle, since
nothing is sent while the drain lasts.

Port B learns of a snoop-tracker free a cycle late, and a freed entry can be
allocated to another line in the next cycle. A lookup therefore offers no join
with an entry whose free it is being told of, and the table ignores a join
result that names a free entry. The snoop then proceeds as the table of
conflict outcomes states for what else it finds.

An entry that takes the late SnpRespData of its first snoop sets a late bit and
answers the home from that data. A resent snoop still due to be sent when that
data is applied is not sent, and the send pick skips it in that cycle. When
its answer or write is done it returns to the sent state instead of freeing,
and the answer of the resent snoop then frees it without being passed on. A
local-home snoop can join the entry while the bit is set. During the write it is answered from the data as for any
write, and once the entry is back in the sent state it is answered SnpResp_I,
because the line is already at the home. Either answer holds the entry, in
``ST_HOLD`` if it has returned to the sent state and frees meanwhile, until
the fabric takes it. A second expiry or the drain ends the wait for the
resent snoop without a further answer, and an entry still writing goes on.

A resent snoop of a line held E that is answered without data while the
first generation is still stale sets the answered bit and waits in the sent
state. A late dataless answer of the first generation releases the kept
answer in the cycle it is applied, and the answer goes to the home as it
stands. A late dataless answer that arrives before the resent snoop's answer
sets the first-answered bit, and that answer is then not kept. The
SnpCancelAck that follows only clears the stale mark. If the SnpCancelAck
of the first generation arrives with neither that answer nor the late data,
the entry answers for the line as at a final expiry (poisoned SnpRespData_I or
a poisoned WriteBack, and a joiner gets poisoned data), without taking the
link down. A SnpCancelAck of that kind that arrives before the resent snoop's
answer sets the first-lost bit, and that answer is then handled the same way.
An expiry applied in the cycle of a far answer that ends the wait of the entry
or of its joiner is ignored like a later one, because that answer was decoded a
cycle before. This includes the late dataless answer or SnpCancelAck that
releases a kept answer, good or lost, while a kept answer or late data that
leaves the entry waiting keeps its timer running, so an expiry in that cycle
is a second expiry.

An entry that expires before its snoop has left sets its expired bit and asks
for a timer start. It also sets its first generation to the current one,
which is never stale, so neither the kept answer nor late data can match a
stale generation of an earlier allocation. A SnpCancelAck or late SnpResp
applied in the cycle an entry is allocated again belongs to the previous
allocation, so it sets neither the first-lost nor the first-answered bit.

A local-home snoop answered with far SnpRespData answers the home from the
data first and then updates the filter. The entry keeps its way pinned and
stays in the conflict table until the update has been made, so no far
request, local-home snoop, back-invalidation or sweep of that line can read
the old filter state in between. Dataless answers and answers for a lost line
still update the filter before they answer the home.

A far WriteBack check that misses the filter while a back-invalidation of its
line has not yet passed its conflict lookup is answered as held E. Port B
holds a back-invalidation only behind a far WriteBack whose own lookup has
proceeded, because a WriteBack still at its lookup will find the
back-invalidation and wait for it. The line of such a WriteBack has no way in
the filter, so its result carries the set index ``SET_NONE``, whose top bit
lies above every set. The inbound tracker keeps the set and way of every held-E
result as a pin, and this pin then never matches a lookup. Otherwise it would
keep the unrelated line in way 0 of the set out of victim choice and out of
the drain sweep, which would then clear that line without writing it.

A local-home snoop that misses while a back-invalidation of a line held E
waits on its lookup goes to the far socket on its own. In the same table
update the back-invalidation is marked behind that snoop and records its
index. When its lookup then proceeds it waits in ``ST_BEHIND`` and moves to
``ST_SEND`` in the first cycle the recorded entry reads free. Because a freed
entry stays free for at least one cycle before it is allocated again, the
mark never follows a reused index. A back-invalidation in ``ST_BEHIND``
counts as queued for later local-home snoops, which look up the filter again
until it has sent its snoop and then join it.

Containment
-----------

A timebase counts ``TICK_PERIOD`` cycles and pulses a tick. Each timed entry
has an age counter of 8 bits that advances on a tick and is compared with
``TICK_COUNT``. An expiry needs no divider and no wide compare. Expiries
are picked one per cycle per tracker and scheduled as ErrResp, Cancel,
resend or poisoned write. The expiry pick holds one candidate per group of 16
entries and serves the groups round-robin rather than lowest first, because
an entry allocated and expiring again at the shortest timeout could otherwise
hold back an entry of a higher group without bound. Within a group the next
candidate is the first due entry above the last one picked, wrapping round,
for the same reason. A due entry therefore waits for at most 15 others of its
group, each behind at most one candidate of every other group. The granted
candidate is checked against its age state and the timer starts and stops of
the cycle, and the expiry is then registered before it leaves containment. A start or
stop that arrives while an expiry waits in that register does not withdraw
it, so the trackers check the entry themselves (see Trackers).

The error log is a 32-entry FIFO fed by a round-robin merge of the unit fault
streams, each through a four-record queue, with a per-cause saturating
counter that counts every record that reaches the merge, including records
lost to a full log. In a cycle in which the log is full and no pop acts, each
merge queue empties except for the record arriving in that cycle, while the
head taken by the merge moves on. The backlog is thus counted from the queue
occupancies at once. The same condition is registered
(``contain_log_closed``) and sent to link receive, link transmit, the
outbound tracker, the inbound tracker and the snoop tracker, whose record
queues then keep only
the records found in their cycle. The lost count adds records dropped at a
full log, from the merge queues, at a full merge queue and, reported by the
units, from their own queues. The drops at a full merge queue are registered first, because the
fault streams arrive late in the cycle, and the unit counts are summed in a
register first. Each adds one cycle. The registers raise the log pop only
while the log holds a record. They keep their own copy of the log valid, set
a cycle ahead from the log count, the record being logged and the pop that
acts, because containment's valid arrives too late to gate the pop in its own
cycle. The copy also gates the head that a read returns. The pop is taken into
a register before it reaches the log. The pop therefore acts one cycle
after the read of ``ERR_LOG_HEAD1``, and the next APB transfer, which starts
at least two cycles after it, already sees the new head.

A drain starts at the fall of link up, at a software clear of link enable
(seen as link enable high in the sequencer while the register reads 0) and at
containment's own take-down. The drain sequencer stops the transmitter, asks
the trackers to finish their entries, sweeps the filter one set per cycle
through the write queue, raises the fabric flush, and reports quiesced when
all steps have finished and link up is low. Under quiesce, quiesced is reported no earlier than three cycles
after the hold rose, because the outbound tracker registers the hold once more
and a request it took meanwhile must show in its idle output. With link
enable low, the same three cycles are counted from its fall, because the
tracker registers link enable too. SnpCancel and
the snoop-tracker stale marks are kept in the filter, so containment schedules
Cancels for the outbound tracker only.

The Cancel schedule mirrors the outbound stale masks. The first copy of each
mark goes through a four-entry queue, and the per-entry resend timer is
stopped when a copy is handed to the tracker and restarted when link transmit
reports it sent. A mark that finds the queue full starts the timer at once. A
copy whose mark has cleared, or clears in the same cycle, is dropped before
the handover, and a cleared mark that leaves others restarts the timer,
because a copy withdrawn later never reports as sent. A queued copy is
dropped once its mark clears even when the same generation is marked stale
again before it reaches the head, because the new mark queues its own copy.
Link transmit's reports (withdrawn requests and Cancels sent) are registered
on entry, one cycle after the tracker takes them, to keep the input port off
the timer update. A copy handed over in that cycle for a withdrawn mark is
dropped by the tracker's own mark check. A second mask per entry holds
the generations with a copy queued or on its way. A bit is set at the push
into the queue or when a resend starts, and cleared when link transmit reports
the copy sent or the mark clears. An expiry that finds its entry's mask
nonzero is dropped, because the timer can run out while a later copy waits in
the send queue, and that copy restarts it when it leaves.

RAM mapping
-----------

The RAM wrappers place arrays of more than 4,096 bits in ASAP7 macros and keep
smaller ones in flops. A two-port array of fewer than 32 rows uses the first
rows of ``fakeregfile_32x46``, which keeps the snoop data buffer in macros at
the reduced sizes of the layout.

.. list-table::
   :header-rows: 1
   :widths: 26 18 18 38

   * - array
     - wrapper
     - depth by width
     - macros
   * - data receive pool
     - ``dcb_ram_1r1w``
     - 128 by 544
     - 9 ``fakeregfile_128x64``
   * - transmit data buffer
     - ``dcb_ram_1r1w``
     - 32 by 512
     - 12 ``fakeregfile_32x46``
   * - snoop data buffer
     - ``dcb_ram_1r1w``
     - 32 by 512
     - 12 ``fakeregfile_32x46``
   * - remote filter bank
     - ``dcb_ram_1p``
     - 256 by 256, three per bank
     - ``fakeram7_256x256``, 24 at the default ``FILTER_SETS``
   * - header pool, CompAck table, snoop tracker, reverse maps, tracker state
     - flops
     -
     -

A data pool line holds the 512 data bits, the 16-bit data header and the
16-bit flit number.

Message order
-------------

The link carries each direction as one ordered stream, so a response never
arrives before its request has left and a data flit never arrives before its
header flit. The receive pools are the only place where link messages change
order, because each consumer has its own queue. The logic below depends on
the order of link messages, and each part is kept for the reason given. None
of it serves only an order that the link cannot produce.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - logic
     - reason it is kept
   * - CancelAck and SnpCancelAck held behind the data announced before them
       (``dcb_link_rx``, ``dcb_link_rx_dat_pool``), and a CancelAck held while
       the outbound tracker's data skid holds a message (``dcb_out_tracker_recv``)
     - The header and data pools have separate queues, so a CancelAck can
       reach its tracker ahead of a CompData from an earlier header flit.
   * - Late SnpRespData of a first snoop after the dataless answer of the
       resent snoop (``dcb_filter_snoop_entry``)
     - The far transmitter sends RSP while DAT waits for credits, so that
       data can follow the later SnpResp.
   * - A far request that waits for its own tag, live under another
       generation (``dcb_in_tracker_alloc``)
     - The far bridge reuses a tag once its WriteData has left, before the
       home-side entry has written the line.
   * - A queued Cancel dropped when its stale mark has cleared
       (``dcb_out_tracker_send``)
     - The CancelAck of the first Cancel, or the drain, can clear the mark
       while a resent Cancel waits.
   * - Responses judged against the entry's state and generation: a response
       or response-arrived mark for an entry not sent, far WriteData for an
       entry not waiting for it, and an ErrResp and CompData for one read in
       one cycle (``dcb_out_tracker_check``, ``dcb_out_tracker_table``,
       ``dcb_in_tracker_write``, ``dcb_out_tracker_recv``)
     - The link never produces these from a correct far bridge, but a faulty
       one can. Each is logged as an orphan or duplicate response and leaves
       the entry unchanged.

Deadlock avoidance
------------------

A wait in the bridge is safe when every chain of waits ends at a message that
is always accepted or at a timer. The rules below give that for every wait.

- RSP and DAT messages never wait for a tracker allocation, because their
  entries already exist. RSP has its own floor in the header pool and DAT its
  own pool, and requests and snoops can never fill the space they need.
- The consumers of RSP and DAT messages never stall on link input, except
  CompData when the CompAck table is full. The table frees at the local
  CompAck, which the fabric sends without regard to any request.
- Far snoops have a floor in the header pool and a floor of inbound entries.
  A far snoop waits only on a remote-homed entry that frees at a local CompAck
  or at the far home's response, or on another far snoop, and local caches
  answer snoops whatever they have outstanding.
- A far request waits only on a local-homed entry of its line, on a reverse
  map entry of its tag, or for a filter way. Each of these ends at the local
  home, which serializes and answers, or at an RSP or DAT message from the far
  socket, which never waits for REQ.
- A local-home snoop waits only on another snoop-tracker entry, or on a far
  request the home has already answered. The answered request finishes on the
  link and sends CompAck, which the home always accepts. A snoop that meets a
  back-invalidation or a snoop before read joins it rather than waiting. The
  home then never waits on a write that waits on the home.
- Back-invalidations have reserved snoop-tracker entries, write their data
  under their own ids without an inbound entry, and never choose a line with
  a far-request entry. A back-invalidation waits only on a far WriteBack
  that passed its own lookup after the victim was chosen, which ends at the
  local home, or on a local-home snoop of its line at the far socket, which
  ends at the far socket's answer or at its timer.
- The snoop before a far read uses the snoop tracker, and the far bridge lets
  it pass its own waiting request because the home ordered the snoop first.
- The transmitter gives responses priority but reserves a slot for a request
  or snoop that has waited through two header flits.
- Every wait on the far socket is bounded by an entry timer, every wait for a
  credit by the credit-wait timer, and an expiry that cannot be answered
  safely takes the link down, after which the drain finishes every entry on
  the local fabric.
