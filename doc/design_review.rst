Design review
=============

The architecture was reviewed twice before its RTL was written, by reviewers
who had only the requirements and the plan and worked concrete cases through
it. Findings DR-1 to DR-13 come from the first review and R2-1 to R2-6 from
the second, which reviewed the revised plan. Every fix below is part of the
interface specification and the microarchitecture.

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
     - not yet written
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
     - pipeline model, local configuration (not run yet). Directed test not
       yet written.
   * - DR-3
     - A far read stream needs a filter lookup and an allocation write per
       read. With one-port macros and writes only in idle cycles, the home
       side serves one read every two cycles and read data reaches 50 % of
       cycles.
     - high
     - The filter is split into set-interleaved banks of 256-set one-port
       macros with six ways per word. A lookup and an update proceed in one
       cycle in different banks.
     - throughput measurement, not yet written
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
     - pipeline model, local configuration (not run yet). Directed test not
       yet written.
   * - DR-5
     - A read stream larger than the filter costs a back-invalidation per
       read, taking a header slot and a snoop-tracker entry, and data flits
       stay near 77 % of cycles.
     - medium
     - None in the design. The throughput test states its footprint within
       the far filter and also reports the figure with the filter full.
       Back-invalidations have 8 reserved snoop-tracker entries, and Evict
       sends no link message.
     - throughput measurement with a full filter, not yet written
   * - DR-6
     - A flagged header flit loses a CompData. The outbound entry times out
       and its generation is marked stale, but no late response comes to
       clear the mark. At one bad message in 1,000 the generations run out
       and allocation hangs.
     - high
     - Cancel and SnpCancel name the timed-out tag and generation, and the
       far side answers CancelAck after every message it had queued for that
       transaction. The mark clears at CancelAck, at the late response or at
       link down. A Cancel is resent after a further timeout, and exhausted
       generations take the link down.
     - ``tb_flag_data.case`` (flagged flits carrying a CompData) and
       ``tb_drop_data.case`` (a lost CompData), each followed by a read of a
       new line. Exhaustion of all generations is not yet written. Message
       model with drops and timeouts (not run yet).
   * - DR-7
     - Sixteen requests to one remote line queue behind the first. Timers ran
       only while waiting on the far socket, so with a silent far home the
       sixteenth request is answered after sixteen timeouts.
     - high
     - Outbound and snoop-tracker timers start at acceptance and run in every
       state. An entry that expires before its message leaves is answered
       without sending it.
     - not yet written
   * - DR-8
     - With strict class priority and a full data stream, every header flit
       fills all four slots with compact data headers. A waiting request or
       snoop never gets a slot and times out with no fault on the link.
     - high
     - After an SNP or REQ message has waited through two header flits, the
       next header flit gives one slot to the class that has waited longest.
     - not yet written
   * - DR-9
     - A far erratum announces three data flits and sends two. The receiver
       trusts the count and delivers the next header flit to a core as good
       CompData. A line whose content looks like a header can also be taken
       for one.
     - high
     - Data flits are scrambled. Every flit is classified by sync and CRCs,
       also where data is expected, and a mismatch is logged as a wrong beat
       count with the orphaned lines delivered poisoned.
     - not yet written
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
     - not yet written
   * - DR-11
     - A read needs an allocation and two entry updates (far CompData, local
       CompAck), but each tracker took one response per cycle, which caps
       reads at one every two cycles.
     - high
     - Each tracker has three update ports of one event per cycle
       (allocation, link responses, fabric responses), with a fixed outcome
       when two name one entry.
     - throughput measurement, not yet written
   * - DR-12
     - The closed loop of 128 reads settles near 94 %. At 95 % data flits the
       far transmitter's header batching adds about 19 cycles, and entries
       were also held through the CompAck tail.
     - high
     - The loop equation is stated with its ceiling. Read entries release
       into the CompAck table at data delivery, no CompAck crosses the link,
       and freed entries go straight to waiting allocations. The bridge's own
       latencies together must stay within 15 cycles.
     - throughput measurement, not yet written
   * - DR-13
     - The receive pool was sized per data flit, but a read stream puts
       header-only messages into the home side's pool. With a longer link the
       REQ credits run dry and the read rate falls well below the target.
     - medium
     - Separate header pool (shared by REQ, SNP and RSP with floors) and
       data pool (DAT). The credit loop each pool covers, and the link
       latency that allows, are stated.
     - flood of one class down to its floor, not yet written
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
     - ``tb_remote_evict.case`` covers the Evict form. The E form is not yet
       written. Message model (not run yet).
   * - R2-2
     - A far erratum sends the data flits of one header flit in swapped order
       with the right count. Each line passes every check and reaches the
       wrong requester as good data.
     - high
     - Each compact header carries a CRC-7 of its line's unscrambled data,
       and the compact groups of a header flit share a group CRC. A mismatch
       poisons that line and every later line of the burst and logs a wrong
       beat count. A slot holds at most 5 lines and a header flit 20.
     - not yet written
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
     - pipeline model, local configuration (not run yet). Directed test not
       yet written.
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
     - not yet written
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
     - ``tb_linkdown.case`` (link down with reads in flight from both
       sockets, then link up and a new read). Message model with link down
       (not run yet).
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
     - message model with timeouts (not run yet). Directed test not yet
       written.
   * - note
     - When a far snoop or its answer is lost and expires, the filter entry
       is removed while the far socket may still hold the line in S. This
       socket stays correct, because lines held E are poisoned.
     - low
     - No separate fix. The link is taken down after the second expiry
       (R2-6), and the far socket's drain then removes its stale copy
       (R2-5).
     - covered with R2-6
