Design review
=============

The architecture was reviewed twice before its RTL was written, by reviewers
who had only the requirements and the plan and worked concrete cases through
it. Findings DR-1 to DR-13 come from the first review and R2-1 to R2-6 from
the second, which reviewed the revised plan. The split filter stage, the
per-entry table updates and the port A result were later examined by a
reviewer who had no part in that change, and the same-set, same-entry and
same-cycle cases worked through them showed no failing case. The pipeline
registers added for 575 MHz were also reviewed by a reviewer with no part in
that change, and the fault found is row R3-9 under `Later changes`_.
Findings M1 to M4 are
counterexamples of the message model and P1 to P7 of the pipeline model, and
every one of them except P7 is now a directed case. Every fix below is part of the interface specification
and the microarchitecture.

Each covering test is named as in the top-level test list. A test marked as a
known failure is in the known-issues list with its reason, and a model run
that was stopped unfinished covers nothing yet.

.. list-table::
   :header-rows: 1
   :widths: 7 35 8 30 20

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - DR-1
     - Outbound entry 5 frees at the local CompAck and tag 5 carries a new
       ReadShared in the same header flit as that CompAck. The home side
       takes REQ before RSP, still finds tag 5 live and drops the new request
       as a reused tag. Saturated read streams log false errors.
     - high
     - No CompAck on the link. The home side frees a read entry when its
       CompData flit leaves. A tag live under another generation waits, and
       only the same generation is a duplicate.
     - ``throughput`` (passes) reuses tags at full rate with 128 reads
       outstanding.
   * - DR-2
     - A back-invalidation of line Y gets dirty data and queues its WriteBack
       to the home. The home has already ordered a core's ReadUnique of Y and
       snoops the bridge, and the snoop waits on the back-invalidation. Home
       and bridge wait on each other, or the snoop misses the filter and the
       core reads stale data.
     - high
     - A local-home snoop that finds a back-invalidation joins it and is
       answered from its result, and the back-invalidation skips its write.
       Local-home snoops take the conflict lookup before a filter miss is
       answered.
     - ``case_filter_victim_pinned`` (passes). Pipeline model, local
       start (passes).
   * - DR-3
     - A far read stream needs a filter lookup and an allocation write per
       read. With one-port macros and writes only in idle cycles, the home
       side serves one read every two cycles and read data reaches 50 % of
       cycles.
     - high
     - The filter is split into set-interleaved banks of 256-set one-port
       macros with six ways per word. A lookup and an update proceed in one
       cycle in different banks.
     - ``throughput`` (passes), a far read stream with one filter allocation
       per read
   * - DR-4
     - A far ReadUnique of Y is at the home when a back-invalidation of Y
       proceeds because the home has not answered. The CompData passes the
       snoop on the link, or the snoop's completion deletes the new E entry.
       Clean traffic logs false errors, or two writers result.
     - high
     - The filter is written once per far request at its start, and the link
       always grants S to ReadShared. A back-invalidation never meets a live
       far request of its line, because the victim is never such a line
       (R2-3).
     - ``model_home_snoop_past_far_read`` and ``model_snoop_keeps_grant``
       (pass). Pipeline model, local start (passes).
   * - DR-5
     - A read stream larger than the filter costs a back-invalidation per
       read, taking a header slot and a snoop-tracker entry, and data flits
       stay near 77 % of cycles.
     - medium
     - None in the design. The throughput test states its footprint within
       the far filter and also reports the figure with the filter full.
       Back-invalidations have 8 reserved snoop-tracker entries, and Evict
       sends no link message.
     - not yet written (throughput with a full filter)
   * - DR-6
     - A flagged header flit loses a CompData. The outbound entry times out
       and its generation is marked stale, but no late response comes to
       clear the mark. At one bad message in 1,000 the generations run out
       and allocation hangs.
     - high
     - Cancel and SnpCancel name the timed-out tag and generation, and the
       far side answers CancelAck after every message it had queued for that
       transaction. The mark clears only at CancelAck or at link down, and a
       late response leaves it in place. A Cancel is resent after a further
       timeout, and exhausted generations take the link down.
     - ``tb_flag_data`` and ``tb_drop_data`` (pass), each followed
       by a read of a new line. ``late_cancel`` (passes). Exhaustion of all
       generations is not yet written. Message model with faults and
       timeouts stopped unfinished.
   * - DR-7
     - Sixteen requests to one remote line queue behind the first. Timers ran
       only while waiting on the far socket, so with a silent far home the
       sixteenth request is answered after sixteen timeouts.
     - high
     - Outbound and snoop-tracker timers start at acceptance and run in every
       state. An outbound entry that expires before its message leaves is
       answered without sending it. A snoop-tracker entry restarts its timer
       and counts the expiry as its first.
     - ``silent_home`` (passes)
   * - DR-8
     - With strict class priority and a full data stream, every header flit
       fills all four slots with compact data headers. A waiting request or
       snoop never gets a slot and times out with no fault on the link.
     - high
     - After an SNP or REQ message has waited through two header flits, the
       next header flit gives one slot to the class that has waited longest.
     - not yet written (a saturated data stream with requests and snoops
       waiting)
   * - DR-9
     - A far erratum announces three data flits and sends two. The receiver
       trusts the count and delivers the next header flit to a core as good
       CompData. A line whose content looks like a header can also be taken
       for one.
     - high
     - Data flits are scrambled. Every flit is classified by sync and CRCs,
       also where data is expected, and a mismatch is logged as a wrong beat
       count with the orphaned lines delivered poisoned.
     - ``case_data_beat_check`` and ``faults`` (pass),
       ``faults_s2`` and ``codec`` (pass)
   * - DR-10
     - One bridge is reset while the link stays up. Its fresh entries accept
       late responses from before the reset whose generation matches, and
       the far side's credits for the discarded pool contents never return.
       On link down, flushing a pool entry that a consumer still holds frees
       it twice.
     - high
     - The bridge drives link enable, low during reset and drain, and the
       link controller holds the link down while it is low. Credits start at
       zero at link up and each receiver returns its whole capacity. Link
       down flushes only entries that no consumer holds.
     - ``reset_mid`` and ``first_cycle`` (pass),
       ``reset_first_access`` (passes)
   * - DR-11
     - A read needs an allocation and two entry updates (far CompData, local
       CompAck), but each tracker took one response per cycle, which caps
       reads at one every two cycles.
     - high
     - Each tracker has three update ports of one event per cycle
       (allocation, link responses, fabric responses), with a fixed outcome
       when two name one entry.
     - ``throughput`` (passes)
   * - DR-12
     - The closed loop of 128 reads settles near 94 %. At 95 % data flits the
       far transmitter's header batching adds about 19 cycles, and entries
       were also held through the CompAck tail.
     - high
     - The loop equation is stated with its ceiling. Read entries release
       into the CompAck table at data delivery, no CompAck crosses the link,
       and freed entries go straight to waiting allocations. The bridge's own
       latencies together must stay within 15 cycles.
     - ``throughput`` and ``latency`` (pass)
   * - DR-13
     - The receive pool was sized per data flit, but a read stream puts
       header-only messages into the home side's pool. With a longer link the
       REQ credits run dry and the read rate falls well below the target.
     - medium
     - Separate header pool (shared by REQ, SNP and RSP with floors) and
       data pool (DAT). The credit loop each pool covers, and the link
       latency that allows, are stated.
     - ``class_floor`` (passes) floods the header pool down to the REQ
       floor. The read rate with a longer link is not yet measured.
   * - R2-1
     - Core A of the far socket holds a local line E through the bridge. Core
       B of that socket issues ReadShared, which its bridge forwards because
       it keeps no record per core. The home side reads the line locally and
       grants S while A still holds E, possibly dirty. In a second form, A
       evicts its S copy, the Evict crosses the link and removes the filter
       entry while B still holds S.
     - high
     - A far ReadShared that finds the line E, or a far ReadUnique that finds
       it S or E, first snoops the far socket, writes any returned data to
       the local home and then issues the local read. Evict never crosses the
       link, and the filter keeps the S entry until a snoop or
       back-invalidation removes it.
     - ``tb_remote_evict`` (passes) covers the Evict form,
       ``case_far_sharers_upgrade`` and ``model_far_read_dirty_shared``
       (pass) the E form. Message model without faults or
       timeouts (passes).
   * - R2-2
     - A far erratum sends the data flits of one header flit in swapped order
       with the right count. Each line passes every check and reaches the
       wrong requester as good data.
     - high
     - Each compact header carries a CRC-7 of its line's unscrambled data,
       and the compact groups of a header flit share a group CRC. A mismatch
       poisons that line and every later line of the burst and logs a wrong
       beat count. A slot holds at most 5 lines and a header flit 20.
     - ``case_data_beat_check`` (passes), ``codec`` (passes)
   * - R2-3
     - A far ReadShared of Y is live at the home with its S entry written. A
       far ReadUnique of X falls in Y's full set and takes Y's way as victim.
       The back-invalidation of Y must wait behind Y's request, but the way is
       already gone, so Y's CompData leaves with no filter entry. A later
       local-home SnpUnique of Y misses and is answered I while a far core
       holds S.
     - high
     - The victim is never a way whose line has a far-request entry, live or
       waiting. When every way of the set is pinned, the new allocation waits
       until one frees.
     - ``case_filter_victim_pinned`` (passes). Pipeline model, local
       start (passes), in which the wait with every way pinned is not
       reached.
   * - R2-4
     - The far bridge stops returning credits for its data pool. An inbound
       read entry holding the home's data never sends its CompData, so it
       never sends CompAck to the home, which holds the line. Every local core
       that wants the line hangs, and inbound timers cover only waits for far
       data.
     - high
     - The head of each send queue has a timer that runs while it waits for
       a credit. On expiry a credit timeout is logged and the link is taken
       down, and the drain finishes the inbound entries on the local fabric.
     - ``case_credit_starvation`` (passes)
   * - R2-5
     - The link goes down, and the far drain clears the far filter while this
       socket's caches keep far lines in S or E. When the link comes up, the
       far home grants and writes such a line without snooping this socket,
       and a local core reads its stale copy.
     - high
     - The drain asks the local fabric, with a flush request and done
       handshake, to invalidate every remote line in the local caches,
       discarding dirty data. Quiesced is reported, and link enable accepted,
       only after the flush and the filter sweep have finished.
     - ``tb_linkdown`` (passes), ``case_linkdown_flush`` (known failure),
       ``linkdown_busy`` (passes). Message model with timeouts at reduced
       size, where a second snoop expiry takes the link down (passes).
   * - R2-6
     - A local-home SnpUnique times out because the far answer was lost. The
       bridge answers SnpResp_I and drops the filter entry while a far core
       still holds S. A local core then writes the line, and the far core
       reads its stale copy.
     - high
     - An unanswered snoop is sent once more under a new generation, and the
       old one is cancelled. When that also expires, the home is answered
       poisoned data for a line held E and SnpResp_I for a line held S, and
       the link is taken down so the far drain flushes its copies (R2-5).
     - ``case_snoop_unanswered`` (passes). Message model with
       timeouts at reduced size (passes).
   * - M1
     - Far core A holds a local line E and dirty, and far core B reads it
       shared. The home side snoops the far socket with SnpShared, A answers
       with data and keeps S, and the data is written home with a WriteBack,
       after which the home no longer counts the bridge as a holder. A local
       ReadUnique is then granted without a snoop while A still holds S.
     - high
     - The snoop before a far read is always SnpUnique, so the far socket
       keeps no copy once its data has been written home.
     - ``model_far_read_dirty_shared`` (passes). Message model without
       faults or timeouts (passes).
   * - M2
     - The home side snoops the far socket before a far ReadUnique and gets
       dirty data. Before its WriteBack reaches the home, the home orders a
       local read of the line first and snoops the bridge. The snoop waits on
       the snoop-tracker entry, whose WriteBack waits at the home behind the
       local read, and both hang.
     - high
     - The local-home snoop joins the snoop-tracker entry and is answered
       from its result. The entry skips its own write, and the far request
       goes on to the local home.
     - ``model_home_snoop_joins_far_read_snoop`` (passes). Message
       model without faults or timeouts (passes).
   * - M3
     - Far core B holds a line E and dirty, and far core A asks for it
       unique. B's WriteBack waits in its bridge's outbound tracker behind
       A's ReadUnique. The snoop before A's read takes B's data, and A's read
       completes. B's WriteBack is then sent, finds the line held E for A,
       writes B's old data home and removes the filter entry, so A's dirty
       copy is no longer tracked.
     - high
     - A WriteBack that waits unsent while a far snoop takes its data is
       answered Comp, and its entry frees without sending it.
     - ``model_writeback_queued_behind_far_read`` (passes). Message
       model without faults or timeouts (passes).
   * - M4
     - The home orders a local-home SnpUnique ahead of a far ReadShared of the
       same line that has already written S into the filter. The snoop
       completes with an I result and removes the entry. The home then grants
       the far read, and the far socket holds S with no filter entry, so a
       later local write does not snoop it.
     - high
     - A local-home snoop that proceeds while a far ReadShared or ReadUnique
       of its line is live leaves the filter as that request wrote it.
     - ``model_home_snoop_past_far_read`` (passes). Message model
       without faults or timeouts (passes).
   * - P1
     - Two local requests of one remote line wait behind a third. When it
       frees, both wake and repeat their lookups, each finds the other still
       in the lookup pipeline, and each waits for the other. Neither
       proceeds until its timer ends it with an error.
     - high
     - Only entries whose own lookup has proceeded block. Stage 1 compares
       with every allocated entry, and stage 2 qualifies each candidate by
       its state at stage 2.
     - ``model_rewake_order`` (passes). Pipeline model, remote start
       (passes).
   * - P2
     - A lookup picks as its blocker an entry that frees in the same cycle.
       The wake-up of that cycle reaches only entries already waiting, so the
       new waiter is never woken.
     - high
     - A lookup whose blocker frees in its stage-2 cycle goes straight to
       woken and repeats its lookup.
     - ``model_rewake_order`` (passes). Pipeline model, remote start
       (passes).
   * - P3
     - A far snoop is in the lookup pipeline with a match on an outbound read
       when the read's data is delivered and the read moves to the CompAck
       table. The match on the old entry is lost, and the snoop reaches the
       requester between its data and its CompAck.
     - high
     - The move to the CompAck table carries the match bit into every lookup
       in stage 1 or stage 2, and the response-arrived mark is read at
       stage 2.
     - ``model_snoop_at_delivery`` and ``snoop_ack`` (pass). Pipeline model,
       remote start (passes).
   * - P4
     - Two far reads of lines in one filter set arrive a cycle apart. The
       second reads the RAM before the first update is queued and merges only
       what was queued at its read, so its write drops the first line. The
       far socket then holds a line the filter does not record.
     - high
     - The write-queue read-through happens at the result stage, a newer
       update to a queued set replaces the queued word, and lookups win the
       bank over the drain.
     - ``model_filter_same_set`` (passes), which cannot force the one-cycle
       gap from a case file. Pipeline model, local start (passes).
   * - P5
     - A local-home snoop proceeds past a far ReadUnique that the home has not
       answered. Its completion removes the E entry that the ReadUnique
       wrote, the home grants the ReadUnique, and a second writer is later
       granted locally without a snoop of the far socket.
     - high
     - As M4, at cycle level.
     - ``model_snoop_keeps_grant`` (passes). Pipeline model, local
       start (passes).
   * - P6
     - A full filter set needs a victim while a local-home snoop of the line
       in one way is still at the far socket. The back-invalidation sends a
       second snoop of that line, and the local-home snoop's completion,
       which updates the filter by its stored way, writes over the new line.
     - high
     - The victim also skips ways whose line has a snoop-tracker entry, and
       the allocation retries when only such ways remain. Filter updates at
       snoop completion match by tag.
     - ``model_victim_under_snoop`` (passes). Pipeline model, local start
       (passes).
   * - P7
     - A local-home snoop joins a back-invalidation that has not yet sent its
       snoop. A far request of the line that reached the lookup after the
       victim was chosen then holds the back-invalidation, and the far
       request waits at the home behind the transaction that issued the
       snoop, so all three wait. A snoop that joins after the
       back-invalidation's write was issued waits for a result that has
       already been used.
     - high
     - A local-home snoop joins a back-invalidation only after it has sent
       its snoop, and is answered at once with the data when the write is
       already issued.
     - Pipeline model, local start (passes). No directed case yet.
   * - note
     - When a far snoop or its answer is lost and expires, the filter entry
       is removed while the far socket may still hold the line in S. This
       socket stays correct, because lines held E are poisoned.
     - low
     - No separate fix. The link is taken down after the second expiry
       (R2-6), and the far socket's drain then removes its stale copy
       (R2-5).
     - covered with R2-6

Later changes
-------------

Four later changes were reviewed by working concrete cases through them: a
queue of its own for every consumer of the link receive pools, arrival order
among the waiters of one line in the conflict unit (reviewed before its
merge), poisoned answers to local-home snoops that meet a write of the
link-down drain, and the race between an eviction and a far WriteBack of the
same line. Rows R3-1 and R3-2 are faults of the last change. The other rows
name the cases worked where no fault was found. A fifth change, in which a far
read that misses the filter waits for a live back-invalidation of its line and
a back-invalidation waits only for a far WriteBack, has the faults R3-6 and
R3-7. Row R3-8 is a fault of the fix of R3-1.

The sixth change adds pipeline registers for 575 MHz in the outbound tracker,
containment, the conflict unit, the inbound tracker, link transmit and
receive, the remote filter and the snoop tracker. It has the fault R3-9. The
following cases were worked through it from the specification and the RTL,
with no run, and showed no fault: an outbound expiry one cycle before, in and
after the cycle of the far response, an outbound entry freed and allocated
again under the registered free vector and expiry, an inbound expiry beside
far WriteData in its new input register, a local-home snoop just after the
home answers the bridge's far read with the answered bit a cycle late, two
lookups of one line in consecutive cycles with the pending table update, a
data pool line returned to the free list a cycle late beside its credit
return and the pool's reinitialisation, and a header flit that leaves in the
first cycle of a drain while the link is still up.

.. list-table::
   :header-rows: 1
   :widths: 7 35 8 30 20

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - R3-1
     - The far socket holds line X in E and dirty. A far ReadUnique takes the
       way of X, and the back-invalidation of X waits on its conflict lookup.
       A far WriteBack of X reaches the filter first, is taken as held E and
       goes to the local home, and the back-invalidation then waits for it.
       The home orders a core's ReadUnique of X ahead of the WriteBack and
       snoops the bridge. The snoop proceeds past the unanswered WriteBack,
       misses the filter and joins the back-invalidation, which has not sent
       its snoop (against the P7 fix). The snoop waits on the
       back-invalidation, which waits on the WriteBack, which waits at the
       home on the snoop. The snoop should reach the far socket and return
       the WriteBack's data. Instead nothing is sent or answered, the timers
       only mark both snoop-tracker entries expired, and X hangs at the home.
     - high
     - A local-home snoop that misses joins a back-invalidation only after it
       has sent its snoop. While a back-invalidation of a victim held E
       waits on its lookup, a missing snoop is sent to the far socket as for
       a line held E, which answers it with the WriteBack's data. For a
       victim held S the snoop looks up the filter again.
     - Filter unit testbench, snoop of a held-E victim whose
       back-invalidation waits on a far WriteBack
   * - R3-2
     - Every way of a set holds a line in S. A far ReadShared of a new line
       of the set evicts X, held S, and the back-invalidation of X waits on
       its conflict lookup. A far WriteBack of X, which a socket holding only
       S must never send, reaches the filter in that window. A line not held E
       should be answered Comp with its data never taken. The filter returns
       held E instead, because the waiting back-invalidation is matched
       without its held-E flag, so the bridge takes the far data and issues
       the WriteBack to the local home. Only a home that answers Comp to a
       sharer then keeps the erratum's data out of memory.
     - medium
     - A waiting back-invalidation makes a far WriteBack held E only when
       its victim was held E. Otherwise the WriteBack is answered Comp.
     - Filter unit testbench, far WriteBack of a victim held S
   * - R3-3
     - Receive queues per consumer. Worked: the snoop tracker and the inbound
       tracker each stalled while the others take messages, an enqueue and a
       dequeue on one queue in one cycle, a flushed line and a data line of
       one queue in one cycle, a CancelAck in the header flit of its CompData,
       a CancelAck behind CompData still in the output queue or the RAM read,
       and link down with lines in the output queues.
     - none
     - None needed. Credits of one class are still shared by its consumers,
       so a long stall of one can use up the class and slow the far sender of
       the others, but never hang it.
     - Reviewed from the specification and the RTL, no run
   * - R3-4
     - Waiter order in the conflict unit. Worked: sixteen local requests of
       one remote line with one timing out in mid-chain, a woken entry and a
       new entry of its line and kind in one cycle, a far request queued
       behind another while a back-invalidation waits on both, a local-home
       snoop deferred behind an answered far request while far requests keep
       arriving, and a far snoop deferred behind a CompAck-table entry while a
       local request of the line proceeds.
     - none
     - None needed. No starvation, cycle or second crossing of a line was
       found.
     - Reviewed from the specification and the RTL of the unmerged change,
       no run
   * - R3-5
     - Drain snoops. Worked: a local-home snoop that meets a sweep write not
       yet issued, one already issued with the home ordering the snoop first
       and with the home taking the write first, and a back-invalidation
       drained after sending its snoop, with and without a joined snoop.
     - none
     - None needed. The home never takes the old value as good, and each
       line is written at most once.
     - Reviewed from the specification and the RTL, no run
   * - R3-6
     - The conflict unit testbench creates a far-request entry of line Z and
       then a back-invalidation of Z. It still expects the back-invalidation
       to wait for every far-request entry of its line, and it leaves the new
       WriteBack input of the unit unconnected, so every far request looks
       like a read. The unit answers proceed, which the changed table allows
       for a read. The case home_snoops and the three random cases now fail,
       and the wait of a back-invalidation for a far WriteBack is never
       checked in the unit.
     - medium
     - The testbench now marks about a third of its far requests as
       WriteBacks, drives the unit's WriteBack input from them, and expects a
       back-invalidation to wait only for a far WriteBack of its line.
     - unit-conflict.default (passes, 12 of 12)
   * - R3-7
     - The far socket holds line X in E and dirty, and the set of X is full.
       A local-home snoop of X passes its conflict lookup, a far ReadShared
       of another line of the set then takes the way of X, and the
       back-invalidation of X is created. The snoop misses the filter and
       joins it. The far socket writes X back, and the WriteBack's lookup
       finds the snoop and waits for it. The back-invalidation's lookup then
       finds the WriteBack entry and waits for it, because the unit holds a
       back-invalidation behind any far WriteBack entry of its line, not only
       one taken as held E. The back-invalidation should send SnpUnique,
       which the far socket answers with the WriteBack's data. Instead the
       three entries wait on each other, the timers only mark the two
       snoop-tracker entries expired, and X hangs at the home. The wait was
       the same before the change.
     - high
     - A back-invalidation waits only for a far WriteBack that has passed
       its own lookup. Such a WriteBack is at the filter or past it, where it
       is taken as held E or answered Comp, and it never waits for the
       back-invalidation. A WriteBack that still waits at its lookup will
       find the back-invalidation and wait for it, so it no longer holds the
       back-invalidation. Since R3-1 the snoop of step 4 also goes to the
       far socket instead of joining, and the far socket answers it with the
       WriteBack's data.
     - ``race_backinv_writeback`` (passes), which sweeps the snoop and the
       WriteBack across the eviction in 24 rounds. Run on the tree before the
       fix, it found the back-invalidation held behind a WriteBack still at
       its own lookup in two rounds, and passed there only because of the
       R3-1 fix. unit-conflict.default checks the new wait rule.
   * - R3-8
     - The far socket holds line X in E, and a far ReadShared of another
       line of the full set takes the way of X. A local-home snoop of X
       misses the filter while the back-invalidation of X is still at its
       conflict lookup, so the R3-1 fix sends it to the far socket on its
       own. The back-invalidation then passes its lookup and sends SnpUnique
       while that snoop is still out. The far socket sees two snoops of one
       line from this bridge at once, against the rule of one transaction
       per line in each direction, and the second is answered SnpResp_I
       whatever the first took. In the directed case a core of the home
       socket also read a stale value of the line.
     - high
     - The snoop can neither join nor wait for the back-invalidation,
       because the back-invalidation may wait on a WriteBack that the home
       has ordered behind the snoop (R3-1). The back-invalidation therefore
       waits instead. It is marked behind the snoop when the snoop is sent,
       and once its lookup has passed it sends SnpUnique only after that
       snoop has ended. Later local-home snoops of the line look up the
       filter again until the SnpUnique has been sent, and then join it.
     - ``race_backinv_two_snoops`` (passes), which checks on the link that no
       bridge sends a snoop of a line while another is unanswered, in 32
       rounds. On the tree before the fix it fails in four rounds. Filter
       unit testbench, back-invalidation past its lookup while the snoop is
       out.
   * - R3-9
     - Snoop-tracker entry 31 has sent a snoop of line X and taken its far
       answer, and its last step completes in cycle T, so the entry reads
       free in T+1. Its timer is due and is granted by containment in cycle
       T, and no stop names it yet. The expiry leaves containment's register
       in T+1, when a local-home snoop of line Y arrives from the fabric and
       takes entry 31, the highest free entry. The
       filter's input register passes the expiry on in T+2, and the tracker
       checks only that entry 31 is not free, so it marks the new entry
       expired. The stop of the old timer reaches containment in T+2 and the
       new start in T+3, too late to matter. The snoop tracker's timers carry
       no generation, and the outbound and inbound guards against an entry
       allocated in the cycle before have no counterpart here. A new entry
       allocated by the filter pipeline is reached the same way one cycle
       later. When the far answer to the snoop of Y is late past one
       timeout, the specification resends it under a new generation. The
       entry instead takes the expiry as its last. It answers the home
       poisoned SnpRespData_I (SnpResp_I when Y is held S), removes the
       filter entry and sends a SnpCancel, while containment, whose timer
       has no resend flag, leaves the link up. The far socket keeps its copy
       of Y beside the new owner, or its dirty data is lost to a poisoned
       line.
     - high
     - Every snoop-tracker entry keeps a 3-bit allocation count, advanced
       at each allocation by the filter pipeline or a fabric snoop. The count
       goes with every timer start into the generation field of
       containment's snoop timer and comes back with the expiry, and the
       tracker acts on an expiry only when that count equals the entry's.
       One bit would not do, because a start can wait several cycles in the
       start pick while the old timer is still due.
     - Filter unit testbench, expiry of an entry's previous snoop after a
       fabric snoop takes the entry again, then the first expiry of the new
       snoop (passes at 32 and 16 entries). With the count compare removed
       it fails, because the new snoop is not sent again. No top-level
       directed test yet.

Faults found by the contention tests
------------------------------------

The random contention tests let operations of both sockets meet on a small set
of hot lines. The faults below were found by them, or by the directed tests
written for the same races, and each fix is part of the interface
specification. A fault marked open is in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 7 35 8 30 20

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - C-1
     - A woken waiter of a line loses its place to a newer request of the
       same line that arrives during its wake-up, again and again, until its
       timer ends it.
     - high
     - Waiters of one line are served in arrival order within each kind, and
       a new entry that finds a waiter of its own kind waits behind the most
       recent one.
     - unit-conflict.default (arrival order cases), ``waiters`` (passes)
   * - C-2
     - The data pool keeps one ordered queue for its three consumers and the
       RSP class one queue for two, so one stalled consumer holds back the
       messages of the others until a timeout ends the wait.
     - high
     - Every consumer has its own linked queue in the shared store, with
       floors and credits unchanged.
     - unit-link_rx.default, the seven stalled-consumer cases (pass)
   * - C-3
     - A record dropped at a unit's full error queue is not counted anywhere
       that software can read.
     - medium
     - The link units, the outbound tracker and the snoop tracker count
       their dropped records into the error log's overflow count.
     - ``lost_records`` and ``lost_records_outbound`` (pass),
       ``small.lost_records`` (passes, corner run outside CI)
   * - C-4
     - A local-home snoop that meets a snoop before read whose far data has
       arrived and whose WriteBack was issued is sent to the far socket a
       second time and answered SnpResp_I, so the home grants stale memory.
     - high
     - The snoop joins the snoop before read in every phase and is answered
       with its far data.
     - ``race_home_snoop_after_sbr_write`` (passes)
   * - C-5
     - A local-home snoop that joins a snoop before read in the cycle its
       data-less result arrives is never answered, and the line hangs.
     - high
     - Link results are applied before conflict results and read the
       updated joiner.
     - ``race_home_snoop_after_sbr_result`` (passes)
   * - C-6
     - A far read reaches the filter just after its own line was chosen as a
       victim, misses, and is granted without a snoop while another far core
       still holds the line.
     - high
     - A far read that misses while a back-invalidation of its line is live
       retries, and a back-invalidation waits only for a far WriteBack.
     - ``race_upgrade_beside_backinv`` (passes)
   * - C-7
     - A local-home snoop that hits the filter while a snoop before read of
       its line is live is sent to the far socket on its own with the line
       marked S. The far core's dirty data in its answer is refused as an
       illegal snoop result, and the home later grants the old value.
     - high
     - The snoop joins the snoop before read instead.
     - ``race_d1_s1``, ``race_d20_s2``, ``race_linkdown_s8``,
       ``race_d20_s4_wide`` (pass)
   * - C-8
     - A far ReadShared finds its line held E and sends a snoop before read,
       which the far socket answers SnpResp_I. A local-home snoop of the line
       arrives within a few cycles of that result. The bridge issues the far
       read to the local home before the snoop is answered. In
       ``race_d20_s22_wide`` the snoop is answered 74 cycles later with
       SnpRespData_I and data the far socket never sent, and the home grants
       that value. In the heavy-load seed 12 the snoop is never answered, the
       home waits on it with the far read queued behind, and the line hangs.
     - high
     - The snoop before read had already released its far read and freed,
       and port B, which learns of that free a cycle late, offered the snoop
       a join with the entry after it had been allocated to another line. A
       lookup now offers no join with an entry whose free it is being told
       of, and the table ignores a join result that names a free entry. The
       snoop then proceeds as for a far request the home has not answered.
     - ``race_d20_s22_wide``
   * - C-9
     - A far core's WriteBack waits in the request channel, here at the
       port of a quiesced bridge, while a far snoop of its line takes its
       data. The other far core then reads the line unique. The old
       WriteBack reaches the far home while the home records the socket as
       owner, so it gets CompDBID, its stale data is written, and the home
       grants the line again while the second core holds it E. No rule of
       the interface specification covers a WriteBack that reaches the
       bridge after a snoop took its data.
     - high
     - Open. The heavy-load contention seeds 9 and 10 break single writer
       in the same way. In a 200,000-cycle run of seed 11 at a link delay of
       1 the quiesced bridge had already accepted the WriteBack at its port
       before the snoop, which the Comp rule for a WriteBack still unsent in
       the outbound tracker does not cover either.
     - ``race_d1_s25_wide`` (known failure)
   * - C-10
     - A local-home SnpShared of a line held E by a far core is held at the
       far socket past the timeout, so the snoop is sent again under a new
       generation. The far core then answers the first snoop with dirty data
       (SnpRespData_S), which reaches the bridge while the entry waits on the
       resent snoop. The bridge drops that data and passes on the SnpResp_S
       of the resent snoop, so the home loses the far core's store and
       grants the old value.
     - high
     - The late SnpRespData of the first generation is taken as the entry's
       result and answers the local home. The entry then waits for the
       resent snoop and frees at its answer without passing it on, and a
       resent snoop that has not yet left is not sent.
     - ``race_d100_s35_hold``
   * - C-11
     - A far core holds line X in E and dirty. A local-home SnpShared of X
       looks up while the back-invalidation of X is still at its lookup, so
       it is sent to the far socket on its own, as the fix of R3-1 states.
       No far WriteBack of X is outstanding. The back-invalidation's
       SnpUnique reaches the far socket first and takes the dirty data, and
       the home's snoop is answered SnpResp_I. The home grants the old value
       and then answers the back-invalidation's WriteBack Comp, because it
       ordered its own snoop first, so the far core's store is lost.
     - high
     - Fixed by the change of R3-8. The back-invalidation now finds the
       snoop sent past its lookup and sends its SnpUnique only after that
       snoop has ended, so the home's snoop takes the dirty data.
     - ``race_d1_s27_wide``

   * - C-12
     - A far WriteBack is taken as held E and waits at the home, and a
       local-home SnpShared of its line proceeds past it. The far socket
       answers SnpResp_S, because the WriteBack comes from a far core whose
       data an earlier snoop had taken and another far core now holds the
       line. The home then answers the WriteBack Comp, the bridge removes the
       line from the filter, and a later far ReadUnique is granted without a
       snoop while that core still holds the line S.
     - high
     - A Comp to a far WriteBack leaves the filter entry to the result of
       the snoop that the home ordered first. A local-home snoop that
       proceeds past a far WriteBack sets the filter from its own result, as
       it does when no far read of the line is live.
     - ``race_heavy_s7`` (line 0x81276 at cycle 5,420 before the fix). The
       stale WriteBack needs a request held in the fabric while the tracker
       is full, which the directed cases cannot drive.
   * - C-13
     - A local WriteBack is accepted at the request port while the outbound
       tracker is full, and a far snoop takes its data from the local caches
       while it still waits in the request registers. The taken-WriteBack
       compare sees only tracker entries, so the WriteBack is sent later, the
       far home takes it as held E and writes it, and its filter drops the
       line that another local core now holds E.
     - high
     - The compare also covers WriteBacks held in the request registers,
       and a marked WriteBack is answered Comp from its allocation.
     - ``race_heavy_s7`` (line 0x200000080d6f at cycle 5,650 before the
       fix). A full outbound tracker is beyond the directed cases.
   * - C-14
     - A local core issues a WriteBack, and a far snoop takes the line's data
       from it before the bridge accepts the WriteBack, which waits in the
       fabric while the outbound tracker is full or quiesced. Another local
       core then reads the line and holds it E. When the old WriteBack
       arrives, the far home still records this socket as owner and answers
       CompDBID, so the old data is written and the far filter drops the line
       that the new owner holds.
     - high
     - The fabric contract gains WriteDataCancel (data opcode 6, compact
       link opcode 6). The caching agent, which alone knows that a snoop took
       its data, answers the later CompDBID with WriteDataCancel. The bridge
       forwards it on the link, and the far bridge sends it to its home, frees
       the entry and leaves the filter entry as it is. The home keeps its
       memory and its record of the owner.
     - ``race_heavy_s7`` (lines 0x81276, 0x808cb, 0x80049 and 0x80238 from
       cycle 4,991 before the fix), and the message model with ``WBFABRIC``
       set, which reaches the fault when WriteData replaces WriteDataCancel

Flit resynchronization, snoop cancel and drain start
----------------------------------------------------

Four rule changes were reviewed by a reviewer who had no part in them and who
worked cases from the specification alone: header flits found by sync and
control CRC in every state with the scrambler reseeded by every header flit,
the snoop cancel rules of both bridges, the drain that starts at a software
clear of ``CTRL.LINK_EN``, and the take-down at the expiry of any WriteBack
while the link is up. Rows R4-1 to R4-8 are that review's findings. Rows R4-9
and R4-10 were found by the two-socket tests while the changes were merged.
Rows R4-11 to R4-14 were found later, R4-11 and R4-14 by two-socket tests and
the others by reading the RTL.
A row marked open is in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 7 35 8 30 20

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - R4-1
     - A header flit announces lines A and B. An interleaved header flit
       with data count 0 follows, reseeds the far scrambler, and arrives
       flagged with a damaged control word, so it is taken as the data flit
       of A. The data flit of A is then descrambled as B with the wrong mask,
       and its 512 random bits pass the CRC-7 of B one time in 128.
     - high
     - A flagged flit taken as data poisons the rest of its burst, as a
       check mismatch does.
     - ``unit-link_rx.default`` (error causes case), ``tb_flag_data``,
       ``faults``
   * - R4-2
     - A data flit inside a burst is lost or repeated without a flag. The
       next flit is descrambled one step out of step and passes the CRC-7 of
       its line one time in 128, so that line is delivered wrong and
       unpoisoned. The rest of the burst is poisoned and the next header flit
       brings the receiver back in step.
     - high
     - The Ports section of the interface specification now requires the
       link controller to deliver each flit at most once and to flag the
       first flit it delivers after a loss. That flagged flit poisons the
       rest of its burst, or cuts the burst short when it is a header flit,
       so a lost data flit or interleaved header flit never reaches the
       CRC-7 alone.
     - ``unit-link_rx.default`` and ``unit-link_rx.32_32`` (lost data and
       header flits with the next flit flagged, where the next line passes
       the lost line's check)
   * - R4-3
     - A header flit is delivered twice without a flag. The repeat is parsed
       again, takes a pool entry, and drives the running-count difference
       negative, which the receiver takes as lost messages and returns as
       credits, so the far bridge later overruns the pool.
     - medium
     - The Ports section of the interface specification now requires the
       link controller to deliver each flit at most once, so a flit
       repeated without a flag is outside the link's contract.
     - none, the condition is on the integrator
   * - R4-4
     - The far socket holds a line E and clean. The first snoop of a
       local-home SnpUnique reaches the far caches after its SnpCancel, their
       dataless answer is discarded, and the resent snoop is answered
       SnpResp_I. The snooper sees the SnpCancelAck with no answer of the old
       generation and answers the home poisoned, although memory was good.
     - medium
     - A cancelled far snoop sends its dataless result ahead of the
       SnpCancelAck, and one cancelled before its issue sends SnpResp_I, so
       the snooper meets an answer of the old generation and lets the resent
       snoop's answer stand.
     - ``snoop_cancel_clean``. Message model with timeouts at reduced size
       (passes, and fails with the old answer)
   * - R4-5
     - A back-invalidation waits for a local-home snoop of its line and
       expires before its own snoop has left. Its timer restarts, the snoop
       leaves shortly before the restarted timer ends, and the second expiry
       follows after a few cycles of far wait, taking the link down.
     - medium
     - The timer restarts again when the snoop is placed in the SNP send
       queue, and the entry's allocation count advances, so an expiry of the
       earlier run still on its way is dropped.
     - ``snoop_timer_backinv_behind`` (passes, and without the restart the
       four rounds in which the back-invalidation waits take the link down)
   * - R4-6
     - Timeouts said that the snoop-tracker timer stops at the decoded far
       answer, while Cancel kept it running for an entry that holds a
       dataless answer. Built to the first, an entry whose SnpCancel is never
       answered waits for ever.
     - low
     - Timeouts now states that such an entry keeps its timer running. The
       RTL already did.
     - ``snoop_expiry_answer``
   * - R4-7
     - Software clears ``CTRL.LINK_EN`` and polls ``STATUS.QUIESCED``. The
       bit rose with nothing in flight, before any drain, so a reset of the
       bridge alone then lost the lines held E without poison.
     - high
     - The drain starts at the clear, and ``STATUS.QUIESCED`` is set only
       once it has finished with ``i_link_up`` low.
     - ``link_en_clear_drain``, ``linkdown_clear_held``
   * - R4-8
     - ``CTRL.QUIESCE`` stays set for longer than the timeout while a local
       WriteBack waits at the request port. It expires, is answered ErrResp
       and takes the link down, although the link never failed. No timeout
       record is logged for a request that expires there, so the take-down
       has no cause that software can read.
     - medium
     - The request port accepts no local request while quiesced, and the
       requests accepted before take entries and complete. A local request
       that expires while it waits for an entry logs its timeout record.
     - ``quiesce_writeback_held``, ``expire_at_port_record``
   * - R4-9
     - A far ReadUnique is granted E and a local-home SnpShared then finds
       the far cache clean. Its first snoop expires and the dataless SnpResp_S
       of that generation arrives late, followed by the SnpCancelAck. The
       first rule for a SnpCancelAck without data answered the home poisoned
       SnpRespData_I, so the home granted a local core E while the far cache
       kept S.
     - high
     - A late dataless answer of the first snoop lets the resent snoop's
       answer stand, and a poisoned answer keeps the shared state that the
       far socket reported.
     - ``race_d100_s53_far_faults`` (line 0x2000000800ac at cycle 10,506
       before the fix)
   * - R4-10
     - A local request is allocated an outbound entry in the cycle in which
       the drain starts. The drain's answer read the opcode of the entry's
       previous allocation, so a ReadShared allocated there could be answered
       Comp, and a WriteBack ErrResp.
     - high
     - The drain takes the opcode of an entry allocated in that cycle from
       its request.
     - ``meet_linkdown`` (fails before the fix when started from a random
       initial state)
   * - R4-11
     - A snoop-tracker entry frees after its resent snoop is answered and the
       first snoop's late SnpRespData is used. The SnpCancelAck of the first
       generation arrives in the cycle in which a local-home SnpShared takes
       the same entry, and the far socket answers the new snoop SnpResp_I.
       The first-lost rule read the previous occupant's fields, so the home
       got poisoned SnpRespData_I and lost its good line.
     - high
     - The first-lost and first-answered rules skip the cycle in which the
       entry is allocated, and an assertion checks that a new entry starts
       with those bits, its late, answered and expired bits clear.
     - ``snoop_cancelack_realloc``, ``snoop_lateresp_realloc`` and the
       filter unit testbench's reuse cases
   * - R4-12
     - A resent snoop of a line held E is answered SnpResp_I, which is kept,
       and the first snoop's late SnpResp_I arrives. Its timer expires in the
       cycle in which the first snoop's SnpCancelAck releases the kept
       answer. The expiry went ahead as a second expiry, so the home got
       poisoned data and the link was taken down. The same check dropped an
       expiry in the cycle a kept answer or late data left the entry waiting,
       and the entry then waited with its timer stopped.
     - high
     - An expiry is dropped exactly when a far answer applied in that cycle
       ends the wait of the entry or of its joiner. A resent snoop is not
       sent in the cycle its first snoop's late data is applied.
     - filter unit testbench, expiry swept from two cycles before to two
       cycles after each kind of answer
   * - R4-13
     - The error log is full, and link transmit finds an excess credit in
       the cycle before it finds a credit timeout. The excess record won the
       grant, the timeout record was dropped at the closed log, and the link
       was never taken down, so the send queue stayed stuck with the link up.
     - high
     - A pending credit-timeout record holds off excess records at the
       grant, so it leaves two cycles after the timer expires, log open or
       closed. The transmit credit proof checks the bound.
     - ``credit_timeout_full_log`` (offset -7 before the fix), transmit
       credit proof
   * - R4-14
     - A far cache holds a local line clean E, and a local-home SnpUnique of
       it expires and is sent again. The far bridge answers both
       generations SnpResp_I, the first one late, and its SnpCancelAck for
       the first generation is held. The tracker kept the resent snoop's
       answer until that SnpCancelAck, so the timer expired a second time
       first, the home got poisoned SnpRespData_I for a good line, and the
       link was taken down.
     - high
     - A late dataless answer of the first snoop releases a kept answer in
       the cycle it is applied, and a resent snoop's dataless answer that
       comes after it is not kept. The SnpCancelAck then only clears the
       stale mark.
     - ``snoop_cancelack_realloc_dataless``, filter unit testbench's late
       dataless answers in both orders and its expiry sweep
