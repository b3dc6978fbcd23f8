Verification closure
====================

Code coverage
-------------

The two-socket testbench is built once, in ``build/cov``, with Verilator's
line and branch coverage (``--coverage-line``) and cover properties
(``--coverage-user``). ``make test`` runs every test of
``dv/tests/tests.list`` on that build, ``TEST_JOBS`` at a time and each within
``TEST_LIMIT``, and every test writes its own coverage file beside its log.
Known failures run as well, because their traffic adds to the figures.
``make coverage-report`` then reads the results and coverage files of that
run, and ``make coverage`` runs both. ``scripts/coverage.py`` merges the files
with ``verilator_coverage`` and counts the line and branch points of the files
in ``rtl/`` only. The testbench, the cover monitors and the assertion section
at the end of every module are not counted.

A line is covered when any instance of its module reaches it. A branch is
covered when any instance takes it. The target fails when either figure is
under 90%, when a listed test did not run, when a test outside
``dv/tests/known_failures.list`` failed, or when a passing test wrote no
coverage file. The uncovered lines and branches are written to
``build/cov/uncovered.txt``.

Every exclusion is a row of ``dv/coverage/exclusions.tsv`` with its file, its
lines and its reason. A row may name every RTL file only for the assertion
section, from the ``// assertions`` label to the end of the file.

Cover points
------------

The test plan's cover points are rows of ``dv/coverage/cover_points.tsv``.
Each row is read in one of three ways:

- ``log``: a pattern over the logs of the coverage run, summed over every test.
  These are the counts that the testbench prints, such as the conflict-table
  rows and pool floors printed at the end of every contention test and the
  injected and logged faults of the bad-input test.
- ``cover``: a cover property of the coverage build, bound to an RTL module
  from ``dv/coverage/``. These are used where the testbench prints nothing.
- ``pass``: a test that checks the event itself and passed in the coverage run.

A point is hit when its count is above zero. A missed point fails the target
unless it is listed as ``cover:`` and its id, with a reason, in
``dv/tests/known_failures.list``. A listed miss is printed as a known miss.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - group
     - points
     - how it is counted
   * - conflict table rows
     - 14
     - ``cover row`` counts of the contention tests, both bridges
   * - error causes 1 to 16
     - 16
     - faults logged with the right cause in ``faults``, ``faults_s2`` and ``pool_overrun``, causes with no injected fault from the matcher's list of extra records and from the record counts of ``gen_exhausted``, ``credit_timeout`` and ``credit_timeout_rsp``, and the causes that ``late_cancel``, ``silent_home`` and ``linkdown_busy`` check
   * - flit classification outcomes
     - 13
     - every row of the slot checks and flit checks, from the bad-input test, and the header and data flits sent
   * - transmit credit counter at zero and at the far pool size
     - 10
     - cover properties on the transmit credit counters, per credit type (a fall to zero, since every counter starts at zero)
   * - receive pool floor reached
     - 5
     - ``cover pool`` counts of the contention tests and ``credit_zero``, per credit type
   * - link down in each tracker state
     - 28
     - cover properties on the start of the drain with an entry in each state, 11 outbound and 17 inbound
   * - each reset alone in mid-traffic, first access after reset
     - 3
     - the reset notes printed by ``reset_mid``, ``reset_mid_s0`` and ``reset_first_access``, per bridge
   * - corner cases of the requirements
     - 5
     - ``snoop_ack``, ``case_filter_victim_pinned``, ``late_cancel``, ``linkdown_busy`` and ``class_floor`` passing

The state names of the link-down points follow the outbound tracker's state
type and the inbound tracker's state type in the order they are declared. When
a tracker's states change, ``dv/coverage/dcb_cover_out_drain.sv`` or
``dv/coverage/dcb_cover_in_drain.sv`` and the table change with them.

Two of these points need the drain to start in a narrow window. An outbound
entry holds DROP for one cycle, when a request that timed out while it waited
on its lookup has been answered and the lookup then proceeds.
``linkdown_sweep_drop`` makes a read wait on the CompAck-table entry of an
earlier read whose CompAck the requester holds back, lets it time out there,
and takes the link down at each offset from 4 cycles before to 24 cycles after
that CompAck. An inbound entry holds POISON while its poisoned write finds the
write buffer to the home full. ``linkdown_poison_full`` loses one far
WriteData on the link while the home holds back its data input and the
WriteData of five other lines fills the path to it, so the entry expires into
POISON and stays there until the test takes the link down.
``linkdown_poison_held`` loses the WriteData of four WriteBacks at once
behind sixteen others that fill the held path, and gives those sixteen their
CompDBIDs 300 cycles later, so that only the four expire. At most one of their
poisoned writes can find room in the path, and the link goes down 20 cycles
after the four timeouts are counted, so the drain starts with an entry in
POISON whatever the spacing of the data that filled the path.

Link model
----------

The testbench link between the two bridges delays every flit by the link delay
of the test, and it can drop, duplicate, flag or corrupt a message and insert
messages and flits of its own. It can also lose or repeat a flit without
flagging the next one, which the specification's link controller never does,
so the receiver is tried beyond that condition too. It can place a header flit
with one damaged full slot between a header flit and its first data flit. It encodes every flit it passes
on again, and its own model of the receiver's flit classification and scrambler
predicts the records that the receiving bridge must log. It checks that no
CompData_E answers a ReadShared, and it matches each answer to the request of
its own tag and generation, because a late answer can pass after the tag of a
timed-out request has been reused. It never lets a message of the far
transmitter pass an earlier one, because the specification's link controller
never reorders flits. A message held back by a test (the ``hold`` command of a
case file) holds every later message of every class behind it, and held
messages leave in their order of arrival, the messages of one header flit in
one header flit again. The link model checks this order on every header flit it
sends. A test that needs one class of a socket to wait while others move holds
that socket's fabric output instead (``fabhold``), so the far bridge itself
answers late, or withholds credits.

A test can also pass the credits of one type one at a time with a gap of its
choice between them, add an unearned credit of every type in each cycle for a
while, drop every message of one opcode, flag the header flit that carries a
data message of one opcode, and keep the link up for some cycles after a link
enable falls, as a link controller does that first tells its partner.

Contention tests
----------------

The contention tests ``race`` and ``race_heavy`` let the cores of both sockets
issue random operations on a small set of hot lines of both homes, and then
wait for the traffic to drain. Every state change is checked for single
writer, every delivery against the reference model's value, and every line
that crosses the link against the grant order of its home. Every far request
must be answered within the specification's bound plus 62 cycles of slack,
counted without the cycles in which the fabric held the bridge's response or
data output. An error response, a poisoned line or a logged fault fails the
test unless the table below allows it. The options below change the stimulus,
and a seed run without them gives the same traffic as before they were added.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - plusarg
     - stimulus
   * - ``race_lines=N``
     - N hot lines per home (12 for ``race``, 150 for ``race_heavy``). A third
       share all low 20 address bits, a third share only the filter set, and
       a third lie in distinct sets.
   * - ``race_cycles=N``
     - N cycles of traffic (20,000)
   * - ``race_stall``
     - every 3,000 cycles the fabric outputs of one socket are held back for
       600 cycles
   * - ``race_quiesce``
     - with ``race_stall``, the stalled bridge is then quiesced for 800 cycles
   * - ``race_one_set``
     - every hot line of a home lies in one filter set, so that more than 16
       of them keep the set evicting
   * - ``race_pair_wb=P``
     - P% of the reads of a remote line also write back another line of the
       same filter set that the core holds E, as a cache replacing a victim
       would
   * - ``race_snoop_all=P``
     - the local homes snoop the bridge for P% of the core reads even when
       they do not record the line there, as a home with an imprecise
       directory may
   * - ``race_hold=N``
     - every N + 2,000 cycles one socket stops issuing operations, and 600
       cycles later its snoop output is held for N cycles. Far snoops held
       past the timeout are sent again under a new generation. Error
       responses, timeouts (cause 13) and late responses (cause 6) are then
       allowed, and the grant order is not checked.
   * - ``race_far_late=N``
     - from cycle 1,000, every 3N cycles the link output of one socket is
       held for N cycles, and answers that reach it in the last 100 of them
       for 60 cycles more. N is set above the timeout, so far answers come
       late, snoops and Cancels are sent again, and the late SnpRespData of a
       snoop sent again answers the home early. As a hold ends, a core of the
       other home reads every line whose snoop was sent again, so that the
       home can snoop the bridge again while the resent snoop is out. No
       WriteBack crosses the
       link, in either direction, from 300 + 2D cycles before a hold until
       260 + 2D cycles after its N cycles end (D is the link delay), and a
       core keeps a far WriteBack back while the other core of its socket has
       a request of the line outstanding. A WriteBack answered past the
       timeout takes the link down, and the held socket's own WriteBack waits
       in the link behind its held answers. Error responses, poisoned lines,
       timeouts (cause 13) and late responses (cause 6) are allowed, and the
       grant order is not checked. The error logs are drained during the
       test. A second CancelAck for a Cancel that was sent again must raise
       no record, and a second answer to a SnpCancel must be logged as a
       duplicate or orphan response.
   * - ``race_far_linkdown``
     - with ``race_far_late``, a WriteBack is held back only when it is
       generated, and only one from the other socket to the held socket's
       home, and no core reads the lines of resent snoops. WriteBacks then
       time out after they have left, and the link goes down during the
       holds.
   * - ``race_dup_tags=R``
     - R in 100,000 far requests and snoops are sent twice under the same
       tag and generation. The error logs are drained during the test, and
       at least 99% of the repeats must be logged as duplicate far tags
       (cause 12) with their class, opcode, tag and generation. A record of
       any other cause than 6, 12 or 13 that the test does not expect fails
       the test.
   * - ``timeout_cfg=H``
     - ``TIMEOUT`` written to both bridges before link up, in hex

A far request finds its tag live under another generation when the requester
side has reused the tag while the far WriteData of its last WriteBack is still
on its way to the local home, or when a snoop is sent again after its timeout.
A home that snoops only the agents it records never snoops the bridge while
a far request that it has answered is still live. It serializes each line,
so it starts no other transaction of the line before the CompAck of a far
read or the WriteData of a far WriteBack, and it answers Comp to a far
WriteBack only when it no longer records the bridge. The conflict row of a
local-home snoop deferred behind an answered far request is therefore reached
only with ``race_snoop_all``, or after a fault has left the home's record of
the bridge wrong. A local-home snoop meets another snoop-tracker
entry of its line only after that entry has answered the home early from a
late SnpRespData, which needs ``race_far_late`` or the directed test
``late_home``. With ``race_hold`` the far bridge gets the SnpCancel before its
caches answer and discards their result, so no late data comes. A far request
or snoop finds its tag live under the same generation only when the far side
repeats a message, which ``race_dup_tags`` and ``dup_far_tag`` do with the
link model's duplication.

A core whose WriteBack is outstanding gives the line's data to a snoop like
any other holder and answers a later CompDBID with WriteDataCancel. The home
that takes the cancel keeps its memory and its owner record. The report line of a contention test gives the number
of cancels sent by the cores and taken by the homes. The two must be equal
when the test saw no error response and no poisoned line, because a cancel
lost to containment reaches the home as a poisoned write.

Meeting tests
-------------

The meeting tests land two events on one entry, line, filter set or error log
in one cycle. The cycle in which two events meet inside the bridge depends on
its pipeline depth, which is not visible at the ports. Each test therefore
sweeps the relative timing of the two events one cycle at a time over a window
wider than that depth, and checks at every step an outcome that the
specification allows. Where the outcome changes inside the window, the test
also checks that the sweep crossed the change. Every step uses new lines, and
the reference model checks data values and single writer throughout.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - meeting and sweep
     - checked at every step
   * - ``meet_timeout_data``
     - The data flit of a far CompData and the expiry of its outbound
       ReadShared entry, with a timeout of 200 one-cycle ticks
       (``timeout_cfg=c80001``). The far home's answer is delayed so that the
       flit arrives from 10 cycles before to 10 cycles after the expiry, from
       a round trip measured first.
     - The read ends either with data, no record and no Cancel, or with
       ErrResp within the answer bound, one timeout record, a Cancel, its
       CancelAck, and a late-response record exactly when the data came.
       Both outcomes occur in the sweep.
   * - ``meet_cancelack_late``
     - A late CompData and the CancelAck of its generation. The link model
       holds both and releases them in one header flit (CancelAck in the
       first slot, ahead of the data group) or with the CancelAck 1 to 3
       cycles after the data flit.
     - One timeout and one late-response record per read, and none for the
       CancelAck of a resent Cancel. A read stream of 4,000 cycles afterwards
       raises no record.
   * - ``meet_line_free``
     - A local ReadShared accepted in 13 consecutive cycles around the free
       of the line's CompAck-table entry (CompAck held 16 cycles), and from
       6 cycles before to 6 after its outbound WriteBack entry frees as the
       WriteData leaves.
     - The read completes with the right data within 1,000 cycles and leaves
       on the link after the CompAck or the WriteData. The offsets -1, 0
       and 1 occur in both sweeps.
   * - ``meet_snoop_data``
     - A far SnpUnique that its home ordered after the far read, arriving 1
       to 6 cycles after the data flit of the read's CompData. The link model
       holds both and releases them with that spacing.
     - The snoop is deferred. It reaches the local caches after the CompAck,
       which the requester holds for 30 cycles, and both requests complete
       with the right data.
   * - ``meet_filter_set``
     - Two operations on two lines of one filter set, for every ordered pair
       of far ReadShared, ReadUnique and WriteBack and home SnpShared and
       SnpUnique, reaching bridge 0 0, 1 and 2 cycles apart from delays
       measured first. Then a back-invalidation, caused by a far ReadShared
       of a seventeenth line of a full set, beside each far kind, a home
       SnpUnique and a second eviction.
     - After each pair the far cores write every line they hold E, and the
       home's cores read every line unique, which reaches the far copies
       only through the filter. A lost or wrong filter entry therefore shows
       as a data or single-writer failure. Link snoops of one line never
       overlap.
   * - ``meet_linkdown``
     - The link goes down from 4 cycles before to 4 cycles after the
       allocation of a local ReadShared, and around the arrival of its data
       flit.
     - ErrResp for every read of the first sweep, data or ErrResp in the
       second, never both. Every drain ends quiesced, and reads in both
       directions complete after the last link up.
   * - ``meet_log_pop``
     - A pop of ``ERR_LOG_HEAD1`` from 0 to 47 cycles after an orphan Comp is
       injected, first with one record in the log and then with the log full.
     - With room, the pop returns the older record and the new one stays.
       With the log full, the pop returns the oldest record, and the new
       record is kept (``COUNT`` 32) or lost (``COUNT`` 31 and one
       ``OVERFLOW``). Once lost at one offset it is lost at every later one.
       ``ERR_COUNT[4]`` counts every record, lost or kept.
   * - ``snoop_cancelack_realloc``
     - A local-home snoop of a line the far socket holds E and has written
       expires and is sent again (timeout 40 ticks of 3 cycles). The far
       bridge sends the first generation's data ahead of its SnpCancelAck
       and answers the resent snoop SnpResp_I, and the entry frees. A home
       snoop of a second line, which the far socket holds E clean or S, is
       released at 48 offsets around the cycle its entry takes that
       SnpCancelAck. The meeting cycle is found at the ports from the
       generation a new snoop takes.
     - The second snoop is answered SnpResp_I, or SnpResp_S while the far
       cache keeps its copy, unpoisoned. The home keeps its value, the link
       stays up and each sweep has a round in the meeting cycle. With
       ``+realloc_kinds=16`` (``snoop_cancelack_realloc_dataless``) both
       generations of the first snoop are answered without data.
   * - ``snoop_lateresp_realloc``
     - The same reuse of a snoop-tracker entry, met by a late dataless answer
       of the earlier snoop's first generation, by a SnpCancelAck that finds
       that answer lost, by late data after its SnpCancelAck, and by a copy
       of the resent snoop's answer.
     - The new snoop's answer, the home's value and the error records are as
       the Generations section judges the old message, and the link stays
       up.

A local Evict is answered at once and never reaches the far filter, so
``meet_filter_set`` has no Evict pair. The home model never answers ErrResp,
so ``meet_timeout_data`` meets the expiry with data only. With the log full,
``meet_log_pop`` cannot tell the offset at which the pop and the new record
meet in one cycle from the one after it, so it checks the order of the
outcomes but not the offset at which they change.

Every meeting test passes in the CI run of this revision, and none is on the
known-failures list.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - test
     - result
     - wall time
     - processor time
   * - ``meet_timeout_data``
     - pass
     - 26 s
     - 13 s
   * - ``meet_cancelack_late``
     - pass
     - 21 s
     - 10 s
   * - ``meet_line_free``
     - pass
     - 20 s
     - 9 s
   * - ``meet_snoop_data``
     - pass
     - 6 s
     - 2 s
   * - ``meet_filter_set``
     - pass
     - 101 s
     - 46 s
   * - ``meet_linkdown``
     - pass
     - 111 s
     - 54 s
   * - ``meet_log_pop``
     - pass
     - 58 s
     - 22 s

Bound tests
-----------

The bound tests check the timeout bound, the drain status, cancels of requests
and snoops, and the error counters, each in one directed scene. Each names its
checks with a token at the start of the failure message, and the list of known
failures gives the token of the first one that fails.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - scene
     - checked
   * - ``quiesced_request_bound``
     - A ReadUnique offered while ``CTRL.QUIESCE`` is set, which stays set
       for 300 cycles (timeout 4 ticks of 16 cycles, link delay 4).
     - Accepted only after the clear, then answered with data within the
       answer bound of its acceptance, and sent on the link once.
   * - ``parked_request_bound``
     - Sixteen ReadShared accepted while link enable is set and the link is
       down, and four ReadUnique just after link up. The far bridge's header
       pool has one REQ entry and no shared part, and its credit passes once
       in 60 cycles.
     - Every request answered within the answer bound of its acceptance.
   * - ``snoop_answer_writeback_held``
     - A far ReadShared of a line that the far socket wrote, whose snoop
       before read is resent. The late data, the SnpCancelAck and the answer
       to the resent snoop reach bridge 0 together, and the fabric holds the
       WriteBack of the far data for 70 cycles.
     - The link stays up, and the line is written once with the far data.
   * - ``snoop_timer_backinv_behind``
     - A far ReadShared of a seventeenth line of a full filter set evicts a
       line that the far socket wrote. A home core's ReadUnique of that line
       follows at an offset that grows by one cycle in each of 24 rounds, so
       that the home snoop crosses the back-invalidation's lookup (timeout 40
       ticks of 4 cycles). The far bridge's answers are held until 28, 34 or 40 cycles
       before the resent home snoop would expire. In four rounds the
       back-invalidation waits for the home snoop, expires while it waits and
       sends its snoop late in its restarted timer, and the far socket answers
       it at once.
     - From that snoop's departure until the timeout plus 4 cycles later, the
       link stays up in every cycle, no other snoop, Cancel or SnpCancel
       leaves either bridge, and neither bridge logs a record. The answer is
       SnpResp_I, because the home snoop took the far copy. At the end the
       snoop tracker is empty, and the home has taken no request of the
       bridge and holds the far data unpoisoned. Records read by an access 4
       cycles after the departure belong to the wait, because the timer
       restarts before the snoop leaves and a snoop-tracker record is
       counted within 5 cycles. In every round both reads complete and the
       home holds the far data.
   * - ``snoop_gen_exhausted_link_down``
     - Home snoops of lines the far socket wrote, one at a time. The link
       loses every first snoop and every SnpCancelAck, so stale generations
       pile up on the snoop-tracker entries.
     - The link goes down when a first snoop expires with no generation left
       in its entry, and generations exhausted is logged.
   * - ``link_en_clear_drain``
     - Software clears ``CTRL.LINK_EN`` in traffic while the link stays up
       for 100 more cycles, polls for ``STATUS.QUIESCED`` and then resets
       the bridge alone.
     - ``QUIESCED`` only with the link down and no drain running, no flit
       sent or parsed after the clear, and the line held E by the far socket
       written poisoned.
   * - ``idx_zero_race``
     - The random contention test with late far answers, repeated far tags
       and timeouts.
     - ``o_rsp_out_idx`` and ``o_dat_out_idx`` of both bridges are zero in
       every transfer other than CompDBID and CompData.
   * - ``compack_wait_read_data``
     - Thirty-six reads while the requesters hold their CompAcks for 2,000
       cycles.
     - Every read gets its data.
   * - ``overflow_flood_count``
     - An unearned credit of every type in each of 400 cycles, with the
       error log never read.
     - ``COUNT`` 32 and ``OVERFLOW`` 1,968 when read a few cycles after the
       last one, and the same values 1,500 cycles later.
   * - ``expired_request_unsent``
     - Ten reads with one REQ credit every 30 to 40 cycles (timeout 4 ticks
       of 16 cycles).
     - A request answered ErrResp never leaves afterwards, and no Cancel
       names a request that left after it expired.
   * - ``cancel_copy_spacing``
     - The scene of ``expired_request_unsent``.
     - Copies of a Cancel leave more than a timeout apart, none later than 16
       cycles after its CancelAck arrived, and no CancelAck is logged as a
       duplicate or orphan response.
   * - ``flagged_snoop_data_poison``
     - A home snoop of a line the far socket wrote, whose SnpRespData_I
       travels in a flagged header flit.
     - The home gets the written data or poisoned data, never a dataless
       answer, and the link stays up.
   * - ``cancelled_snoop_data_sent``
     - A far snoop of a line a local cache wrote. The link loses the resent
       snoop, and the caches answer 20 cycles after the SnpCancel arrived.
     - Bridge 0 sends the cancelled snoop's data before its SnpCancelAck,
       and the far home never gets a dataless answer or stale data.
   * - ``lost_outbound_flood``
     - The error log of bridge 0 is filled and never read. Then 24 reads
       lose their CompData on the link and expire together (timeout 16
       ticks of 32 cycles). Then four rounds of 24 reads whose CompData
       arrives from 12 cycles before to 12 cycles after the expiry bound,
       so that late responses meet the timeouts in the outbound tracker.
     - With timeouts only, ``OVERFLOW`` rises by 24, read from 5 cycles
       after the last ErrResp, ``ERR_COUNT[13]`` by at most 24 a cycle
       later, ``COUNT`` stays 32, and both hold 1,000 cycles later. In each
       later round ``OVERFLOW`` rises by the number of ErrResp plus the
       number of late CompData, read 64 cycles after the last of them, and
       holds 1,000 cycles later.
   * - ``flush_link_en_clear``
     - Bridge 0 is reset alone, and its caches take 400 cycles to flush.
       Software sets ``CTRL.LINK_EN`` during the flush and clears it about
       25 cycles later.
     - ``STATUS`` reads ``FLUSH`` 1 and ``DRAINING`` 0 in the flush, and
       ``DRAINING`` 1 after the clear. ``QUIESCED`` is read only after the
       flush is done and no sooner than a sweep of every filter set after
       the clear. ``o_link_en`` stays low until software sets it again,
       and reads then cross the link both ways.
   * - ``quiesce_writeback_held``
     - Software sets ``CTRL.QUIESCE`` and waits for ``STATUS.QUIESCED``.
       A local cache then offers the WriteBack of a far line it wrote, and
       the quiesce stays set for the answer bound plus 100 cycles (timeout
       4 ticks of 16 cycles, link delay 4).
     - ``o_req_in_ready`` stays low from 8 cycles after the write of
       ``CTRL`` until the clear. The WriteBack is then answered CompDBID
       within the answer bound, no timeout is counted, the link stays up,
       and the far home holds the written value.
   * - ``expire_at_port_record``
     - The requesters hold their CompAcks, so 32 reads fill the CompAck
       table and 128 more hold every outbound entry with decoded data. A
       ReadShared and a ReadUnique then wait at the request port for an
       entry (timeout 8 ticks of 64 cycles).
     - Both are answered ErrResp within the answer bound and never sent.
       ``ERR_COUNT[13]`` rises by 2, and the log holds exactly two timeout
       records, of class REQ with the opcodes of the two requests.
   * - ``drain_held_far_requests``
     - Software sets ``CTRL.QUIESCE``, and three far reads of local lines
       reach bridge 0. Software then clears ``CTRL.LINK_EN`` with
       ``QUIESCE`` still set, waits for ``QUIESCED`` and writes ``CTRL`` = 1.
     - No read reaches the home while quiesced, the far reads end in
       ErrResp from their own bridge's drain, and bridge 0 neither gives
       its home a request for their lines after the drain started nor
       sends CompData for their tags.
   * - ``drain_held_far_requests_quiesced``
     - The scene of ``drain_held_far_requests``, with ``CTRL`` = 3 at the
       relink and ``QUIESCE`` cleared 300 cycles after the credit grant.
     - The same checks, and the whole capacity of bridge 0's pools is
       granted within 400 cycles of link up while ``QUIESCE`` is set.
   * - ``drain_held_far_requests_full``
     - 128 far ReadUniques of local lines while bridge 0's home holds its
       request input, so eight wait outside the inbound tracker. Software
       clears ``CTRL.LINK_EN``, and the home takes requests again 300 cycles
       into the drain.
     - No more lines reach the home after the drain started than inbound
       entries were live at its start, none after the drain ended, and no
       CompData leaves after the relink.
   * - ``cancel_resend_spacing``
     - Eight reads of far lines kept outstanding for five timeouts while the
       link loses every CompData and CancelAck of the far bridge (timeout 2
       ticks of 10 cycles), so each outbound entry piles up stale
       generations. The answers pass again 20 timeouts later.
     - At least one entry has Cancels of three generations, and every copy
       of a generation leaves more than (``TICK_COUNT`` - 1) times
       ``TICK_PERIOD`` cycles after that generation's copy before.
   * - ``cancel_resend_starved``
     - The scene of ``cancel_resend_spacing``.
     - Every generation still unanswered has a copy within the last 10
       timeouts before the answers pass again.
   * - ``late_after_cancelack``
     - A far read expires while the link holds every answer of the far
       bridge (timeout 8 ticks of 64 cycles). The link then passes the
       CancelAck and delivers the CompData 30 cycles after it, first while
       the outbound entry is free and then once a new read holds the entry
       under its next generation.
     - Each read is answered ErrResp once within the answer bound, and one
       Cancel is sent. Beside its timeout record, the late CompData is
       logged as a duplicate response while the entry is free and as an
       orphan response once the entry is reused. The read that reuses the
       entry gets the value of its own line.
   * - ``out_realloc_meet``
     - One outbound entry is made to expire and is then allocated seven times
       while every other entry is held busy, so that its next generation is
       the stale one. A CancelAck of that generation, a late CompData, a late
       Comp, a second CancelAck and a repeated CompData each reach the link
       input from 10 cycles before to 8 cycles after a new request to the
       entry (timeout 64 ticks of 16 cycles).
     - The new request skips the stale generation until its CancelAck has
       arrived, completes with its own line's data unpoisoned, and every
       message is logged as the Generations section judges it, or dropped
       without a record. Each case has a round in the allocation cycle.
   * - ``writeback_expiry``
     - A local WriteBack of a far line that a local cache wrote, while the
       far home answers its bridge only after three timeouts (timeout 8
       ticks of 64 cycles).
     - ErrResp within the answer bound, ``o_link_en`` of bridge 0 falls
       after the expiry and within that bound, and no WriteData is sent.
       Bridge 0 logs one timeout of class REQ with the WriteBack's tag and
       generation, and bridge 1 logs one link down. After the relink the
       far home holds the line poisoned with zero data, and a read of it
       returns poison.
   * - ``stale_cleared_link_down``
     - The link loses every request and Cancel of bridge 0, and reads are
       sent one at a time until one outbound entry has four stale
       generations (timeout 8 ticks of 32 cycles, link delay 4). The link
       then goes down and comes back, and a read stream follows.
     - No stale generation is allocated. Every resend of the entry in the
       next three timeouts carries all four stale generations, more than
       (``TICK_COUNT`` - 1) times ``TICK_PERIOD`` cycles after the copy
       before it. After the link down no Cancel is sent, and the entry's
       next nine allocations take consecutive generations. Each bridge logs
       one link down, and bridge 0 one timeout per read and nothing else.
   * - ``credit_timeout_full_log``
     - The error log of bridge 0 is filled with bad control words and never
       read, and the far bridge keeps its credit returns. Far reads take
       every DAT credit of bridge 0, and one more far read leaves its
       CompData waiting for a credit (timeout 200 ticks of 1 cycle). A local
       ReadUnique of its line follows, so the home snoop waits for the far
       read. A first round finds the take-down from the ports. In each later
       round one excess REQ credit return reaches bridge 0 at an offset from
       that take-down, 80 cycles ahead once and then at every offset from 14
       cycles ahead to 3 cycles after. Every round starts from a relink.
     - ``o_link_en`` of bridge 0 falls no sooner than a whole credit wait
       and no later than the timeout plus the link delay plus 64 cycles
       after the last ReadShared left the far bridge, and ``COUNT`` stays
       32. ``ERR_COUNT[16]`` rises by 1 in the first round, and
       ``ERR_COUNT[16]`` and ``ERR_COUNT[9]`` by 1 each in the round 80
       cycles ahead. In the other rounds they rise by at most 1 each and
       by at least 1 together, because link transmit can drop one of two
       records found in one cycle while the log is full, and ``OVERFLOW``
       rises by at least 2. A return presented once ``o_link_en`` has
       fallen is only reported, because the specification does not say
       whether the drain judges it. The ReadUnique and eight requests after
       the relink are answered within the answer bound.

The list of known failures names the bound tests that fail on this
revision, with the token of the first failing check. The ErrResp of a read
is presented after its expiry is reported, so ``lost_outbound_flood`` takes
the last ErrResp as the latest cycle in which the outbound tracker can have
found a timeout record. The specification gives no such cycle for the
judgement of a data flit, which is why the late rounds read their counts
later.

Quiesce, drain and reset tests
------------------------------

These tests take one bridge out of service while traffic crosses it and
check what the specification states for the ports, the registers and every
line's value afterwards.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - scene
     - checked
   * - ``quiesce_port_window``
     - Software sets ``CTRL.QUIESCE`` of bridge 0 while 24 reads of far lines
       wait at its request port. While it is quiesced, six far ReadShared
       reach it, its home snoops a line the far socket wrote, and the far
       home snoops a line socket 0 wrote. Software then clears the quiesce.
     - ``o_req_in_ready`` is low in every cycle from the third after the
       access phase of the setting write to the second after the clearing
       one, and high in the third, when the first waiting read is taken.
       The reads taken before the port closed complete before
       ``STATUS.QUIESCED`` reads 1, which raises ``IRQ_STATUS.QUIESCED``.
       At least four of the six far reads keep their header-pool credits and
       none reaches the home until the clear. Both snoops complete with the
       written data while quiesced. Every read then completes with data and
       every credit returns.
   * - ``drain_relink_values``
     - Each socket holds lines of the other written in E, clean in E and in
       S, has written some back, and holds lines of its own home written.
       Software clears ``CTRL.LINK_EN`` of bridge 0 while 16 reads cross the
       link. After both drains the link is enabled again and every line is
       read across it.
     - Lines held E by the far socket are poisoned at their home with zero
       data and are read poisoned. Every other line keeps its value at the
       home and in the read, and only the reads in flight at the clear may
       end poisoned. ``ERR_COUNT[15]`` counts no link down at bridge 0,
       whose link enable fell first, and one at bridge 1, and both set
       ``IRQ_STATUS.LINK_DOWN`` and ``IRQ_STATUS.QUIESCED``.
   * - ``reset_first_cycle_ports``
     - Each bridge in turn is reset alone after 2,000 cycles of random
       traffic. A ReadShared of a far line, a home SnpUnique and an APB
       write of ``IRQ_MASK`` are presented in the first cycle after the
       reset.
     - The four fabric inputs are ready in that cycle, and the APB write
       completes in it without wait states and reads back. The request,
       taken with ``CTRL.LINK_EN`` at 0, is answered ErrResp within 32
       cycles and never sent, and the snoop is answered SnpResp_I within 32
       cycles. Random traffic then completes after the relink.

The specification answers a request taken while ``CTRL.LINK_EN`` is 0, and
a snoop that misses the empty filter, at once without giving a cycle count,
so these tests allow 32 cycles.

Every test that resets a bridge alone drops the bridge's outstanding work from
the testbench's agents in the first cycle of the reset. A transfer that the
bridge makes in the last cycle before the reset is taken by its agent first,
and a request given to the home in that cycle is dropped with the rest of the
bridge's work. The values of the lines that the reset can lose, those held E
by the far socket and those whose far WriteBack the home has not completed,
are no longer checked.

Burst fault tests
-----------------

The burst fault tests place one link fault in a burst of five lines. The
link holds the lines of five far reads or five WriteBacks until every data
flit has left the sending bridge, and then presents them under one header
flit with the fault in place and an empty header flit after the last data
flit. Each test runs one phase per fault and position. A line ahead of the
fault must arrive with its own data, every later line poisoned with zero
data, and the receiving bridge must log exactly the records that Flit
classification gives, with their flit numbers, while the sending bridge
logs none. Every request must be answered within the answer bound. After
the last phase, eight clean reads cross the link each way, and every credit
type must be back at its sender.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - scene
     - checked
   * - ``burst_faults_read``
     - CompData of socket 0's reads, from bridge 1 to bridge 0. Before each
       data flit in turn: the flit flagged, a flagged interleaved header
       flit, a header flit with a damaged control word that passes the
       line's check when taken as data, a header flit with a damaged slot
       CRC, a header flit with data count 1 and a Comp of tag 250, or the
       data flit lost and the next flit flagged.
     - The lines and records of each phase, the Comp of tag 250 logged as
       an orphan response in the phase where it is decoded.
   * - ``burst_faults_write``
     - WriteData of socket 0's WriteBacks, from bridge 0 to bridge 1, with
       the faults of ``burst_faults_read``.
     - The lines as written at the home, and the records of each phase.
   * - ``burst_faults_header``
     - Reads and WriteBacks as above, with the fault in the announcing
       header flit: a data count one above or one below the compact counts,
       or the header flit lost and the first data flit flagged (timeout 16
       ticks of 64 cycles).
     - Every line dropped, so each read ends with ErrResp and each line is
       written poisoned at its home. The count or flag records, the run of
       unannounced data flits or the cut of the unfinished burst, and one
       timeout record per line.

Mutants
-------

``make mutants`` runs every row of ``dv/mutants/mutants.tsv``. Every row is
armed in one copy of the tree, each testbench named in the table is built once
from it, and each row's test runs with that row alone active, after the same
test has passed with none. The rules for finding and arming a row and counting
a kill are in ``dv/mutants/README.md``. The run fails on a survivor that is not
waived, on a row that could not be built, placed or run, on a test that fails
with no row active, and on more than two waivers.

M34 is proved equivalent instead of tested. It changes how port B of the
conflict unit flags an outbound entry allocated on port A in the same cycle,
and that flag matters only if the entry's response has arrived by the next
cycle. The outbound tracker clears the arrived mark of the entry it allocates
in the cycle it offers the lookup, so the mark is always low then.
``formal/conflict_port_b_equiv.sby`` compares port B with the fault against
port B without it under that rule, at 32 tracker entries and without a depth
bound, and fails without the rule.

One ``make mutants`` run on a clean clone of this revision (four workers,
on a shared machine) killed 26 of the 30 rows, proved M34 equivalent and
waived M07 and M23, in 498 s of wall time. M12 survived it. M12 moves the
mark of WriteBacks waiting on their lookup to every other state, and since
WriteDataCancel a WriteBack whose data a far snoop took is then sent and its
cache cancels the data, so no data check fails. Its row now names
``wb_taken_unsent``, which checks that such a WriteBack gets Comp and never
reaches the link, and ``scripts/mutants.py run M12`` kills it.

Parameter corners
-----------------

``make test-corners`` builds the two-socket testbench at the small corner
(TRACKER_DEPTH 32, FILTER_SETS 256, PA_WIDTH 44) and at the large corner (256,
4,096 and 52) and runs the list of ``dv/tests/corners.mk`` on each build,
``JOBS`` tests at a time. A test may run for ``CORNER_LIMIT_small`` (600 s)
or ``CORNER_LIMIT_large`` (1,800 s) of wall time, and one that is cut off
fails. The corners run outside CI.

One ``make corner-large JOBS=2`` run on this revision, on a shared machine
under a load of about 20 on 8 cores, passed all 41 tests. The build took
1,393 s and the tests 983 s. The slowest tests and the two random runs are
listed below, and every other test took at most 61 s. With the far filter
full (65,536 lines) read data takes 43.2% of the cycles, with one
back-invalidation per read, and ``throughput`` measures 95.2%. The small
corner was not run on this revision.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - test
     - result
     - wall time
     - processor time
   * - ``throughput_filter_full``
     - pass
     - 359 s
     - 174 s
   * - ``case_snoop_unanswered``
     - pass
     - 312 s
     - 101 s
   * - ``case_credit_starvation``
     - pass
     - 126 s
     - 51 s
   * - ``tb_flag_data``
     - pass
     - 113 s
     - 33 s
   * - ``tb_drop_data``
     - pass
     - 109 s
     - 35 s
   * - ``random_bp_s1``
     - pass
     - 65 s
     - 34 s
   * - ``random_s1``
     - pass
     - 63 s
     - 35 s

Build time
----------

Verilator inlines the tasks of a module into their callers. Called directly
from the dispatch, the tests compile to one C++ function of about 130,000
lines, which gcc builds alone for about 20 minutes of processor time. Every
test is therefore called inside a fork of its own, which Verilator emits as a
separate function, and the model compiles in ``JOBS`` groups of similar size.
Both builds give the same output on the seven tests compared (``latency``,
``regs``, ``race_d20_s2``, ``random_bp_s1``, ``tb_remote_read``,
``credit_zero`` and ``faults``), and run at the same speed within 6%. The
builds below were measured at ``JOBS=2`` on a shared machine under a load of
10 to 27 on 8 cores. The build with the tests called directly was not
measured for ``make coverage-build``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - build
     - wall time
     - processor time
     - largest compile
   * - ``make top-one``, tests called directly
     - 1,596 s
     - not recorded
     - over 1,140 s
   * - ``make top-one``, tests called in forks
     - 976 s
     - 843 s
     - 398 s
   * - ``make coverage-build``, tests called in forks
     - 1,266 s
     - 1,249 s
     - 613 s

Results
-------

The coverage run of ``make test`` in a clean-clone ``.ci/run`` of this
revision gave the figures below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - figure
     - target
     - measured
   * - RTL lines
     - 90%
     - 97.7% (2,458 of 2,516)
   * - RTL branches
     - 90%
     - 98.1% (1,701 of 1,734)
   * - cover points
     - all hit
     - 94 hit

``linkdown_sweep_drop`` reaches the outbound DROP point,
``linkdown_poison_held`` the inbound POISON point and ``linkdown_retry`` the
inbound RETRY point. In ``linkdown_retry`` the far socket shares three full
filter sets while its fabric holds back every far snoop, so new far reads of
those sets take all 32 snoop-tracker entries with back-invalidations and the
rest retry. The link goes down at six offsets from 150 to 1,400 cycles after
the reads, and the snoops are released 30 cycles later.

The contention tests with a faulty far side were run one at a time on this
revision and printed the row counts below. Row 5 is hit wherever far tags are
repeated, and every repeat was logged as a duplicate far tag. Row 9 is not hit
by any of them except ``race_d100_s65_far_faults_stall``, which counts every
row. Their counts of rows 3, 4, 5, 6 and 11
are too high, because the cover monitor kept far requests retired by a Cancel.
It now drops them at the CancelAck and drops far snoops at the SnpCancelAck,
and that change has not yet run.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - rows 1 to 14
   * - ``race_d20_s51_far_faults``
     - 1085 99 2365 6486 886 0 443 1904 0 59 1370 249 1 0
   * - ``race_d1_s52_far_faults``
     - 1748 176 2794 10301 1441 0 1721 2606 0 63 1983 263 2 0
   * - ``race_d100_s53_far_faults``
     - 408 26 919 2771 336 0 116 815 0 17 473 134 2 0
   * - ``race_d20_s61_far_faults_one_set``
     - 841 123 2626 8640 984 2503 620 1556 0 120 1324 177 0 15
   * - ``race_d100_s65_far_faults_stall``
     - 253 33 452 877 69 58 84 503 4 67 167 67 1 1

Continuous integration
----------------------

``.ci/run`` installs its packages and then runs three parts at once, each
with its own log in ``build/ci`` and its own exit status. The run fails when
any part fails, and each log is printed whole when its part ends.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - part
     - commands
     - cores
   * - tests
     - ``make lint elab test``, then ``make coverage-report``, at ``nice`` 5
       and 1,200 s per test
     - ``JOBS`` and ``TEST_JOBS`` equal to the core count
   * - formal
     - ``make formal``
     - half the cores
   * - mutants
     - ``make mutants``, at ``nice`` 10
     - half the cores

The tests and the mutants run at lower priority than the proofs because the
outbound tracker's timeout proof has taken 240 to 510 s of its 540 s limit,
and their builds would otherwise share its core. The tests run instrumented
for coverage, so they keep the 1,200 s limit per test of the former separate
coverage run. The proofs start longest first. The two-socket
testbench is built once for the tests and coverage, and ``make mutants``
builds its own copy with the deliberate test bugs armed.

A whole ``.ci/run`` of this revision, on a clean clone with an empty HOME
and an 8-core machine that also ran one unit layout, passed in 1,100 s
(tests 1,098 s, mutants 684 s, formal 131 s). The unit testbenches and the register header check run while
the instrumented testbench builds.

Protocol models
---------------

``make model`` runs the rumur models outside CI, each within five minutes.
The message model runs as written and in its ``WBFABRIC`` variant, in which
a far snoop can miss a WriteBack still in the fabric. That variant took
885 s with both cores of socket 0 requesting, so ``make model`` runs it with
``HOMECORES`` set to 1, which keeps core 1 of socket 0 idle and cuts the
states from 4,521,264 to 391,882. States in which two cores of socket 0 hold
or request the line together are then checked only by the model as written.
The timeouts, Cancel and SnpCancel, and the link down they cause run only in
the ``TIMEOUTS`` variant, which does not finish in five minutes at the size of
the model as written. ``make model`` therefore runs it with one core in each
socket, one outbound entry and one far-request entry, and with only the
snoop tracker's entries expiring. The specification's
Protocol model results section gives every run and what each model leaves
out.
