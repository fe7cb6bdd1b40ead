Stade-MIE design
================

Stade-MIE is built around one MAC pipeline that accepts a line per cycle and
does not stall. Requests from the four upstream ports and from the maintenance
source are merged into one ordered stream in the op table, granted one per cycle
by the arbiter, and passed through a tweak pipeline that computes
T = AES-128_K1(line address) for each grant. Reads then go downstream, and their
returned lines enter the MAC pipeline as verifies. Writes enter the MAC pipeline
with their data and leave it as tagged lines for the downstream write queue. A
partial write does both, in that order, and enters the MAC pipeline twice.
Everything runs on ``clk`` with the asynchronous reset synchronized once at the
top (``smie_rst_sync``, two stages). What is seen at the ports and registers is
specified in ``doc/interface.rst``, and this document gives the structure that
produces it.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Unit
     - Files
     - Job
   * - Ingress (x4)
     - ``smie_ingress``, ``smie_ingress_rd``, ``smie_ingress_wr``,
       ``smie_ingress_order``, ``smie_ingress_rr``, ``smie_ingress_lowest``
     - AXI4 slave. Trackers, arrival queue with timestamps, burst answers, per-ID
       response order, W register, R and B output buffers
   * - Op table
     - ``smie_optable``, ``smie_optable_merge``, ``smie_optable_wake``,
       ``smie_optable_lists``, ``smie_list_pkg``
     - Merge of five sources, 256 entries, hazard and ID links, wake stages,
       ready lists per source, slot and class, grant stages, refusal output,
       completions
   * - Arbiter
     - ``smie_arb``, ``smie_arb_group``, ``smie_arb_source``,
       ``smie_arb_answer``, ``smie_arb_pkg``
     - List counts, tree of registered partial picks, answer registers,
       two-level deficit round robin, refusal picks, caps, credits, MAC-slot
       meter
   * - Key store
     - ``smie_keystore``, ``smie_keystore_keyuse``
     - Slot table, key RAM copies, key-use counters, BIND, RELEASE and KEYLOAD
       sequences, zeroization
   * - Tweak pipeline
     - ``smie_tweak``
     - Key read, ten AES rounds, tweak RAM, hand-off to the downstream AR queue or
       the write-tag queue
   * - MAC pipeline
     - ``smie_mac``
     - Input select, four block lanes under K1, lane sum, final AES under K2, tag
       compare, generation check, syndrome
   * - Write path
     - ``smie_wpath``, ``smie_wpath_lineq``
     - Write data buffer, write-tag queue, partial-write merge, merge queue,
       downstream write queue, B for writes
   * - Read verifier
     - ``smie_rverify``, ``smie_rverify_pick``
     - Response buffer banks and their grants, release pick and release
       register of each port, bypass register, poison, fault filing
   * - Downstream port
     - ``smie_dnport``
     - AXI4 master. AR queue, read and write limits, R slice, AW and W issue, B
       handling, write error records
   * - Fault queues
     - ``smie_faultq``
     - Per-domain record queues, two filing ports, overflow and drop counters
   * - Registers
     - ``smie_regs``, ``smie_regs_cmd``, ``smie_regs_pkg``
     - APB slave, eight pages, command sequencing, interrupts
   * - Maintenance source, initializer, scrubber, correction search
     - ``smie_maint``, ``smie_init``, ``smie_scrub``, ``smie_search`` and
       its modules (see `Correction search`_)
     - Maintenance jobs and the source they share
   * - Shared
     - ``smie_pkg``, ``smie_aes_round``, ``smie_aes_key_step``, ``smie_sbox``,
       ``smie_ram_1p``, ``smie_ram_1r1w``, ``smie_fifo``, ``smie_rst_sync``
     - Types and widths, AES round and key step, S-box gate network, RAM, FIFO
       and reset wrappers

Request path
------------

Ingress and merge
~~~~~~~~~~~~~~~~~

Each ingress stamps an arrival with the free-running 16-bit time of the op table
(``optable_ingress_time``) and queues it in arrival order. The read and the
write arrival queues of a port hold 32 and 16 entries, one for each tracker, so
an arrival never waits for room. The two queues feed a two-entry output queue
in arrival order, and a write arriving in the same cycle as a read goes first.
Each source presents its head (the oldest arrival not yet merged) and the
arrival time of the request behind it (next). The next of a port is the second
entry of its output queue, or when that entry is empty, the older of the read
and write arrival queue heads. A request not yet visible in any of these was
stamped in the current or the previous cycle and is younger than every head,
which the output register makes at least two cycles old. The maintenance source
presents no next, because its next request is stamped when it is taken.

The merge takes up to two arrivals per cycle on two lanes. Lane 0 takes the
oldest head, comparing the timestamps of the five heads with a wrap-safe
subtraction and breaking ties by lower source. Lane 1 takes the oldest of the
other four heads when it is older than the next of lane 0's source (ties again
to the lower source) and names another line than lane 0's head. It idles
otherwise. Both lanes then take the two oldest waiting arrivals of the engine,
so arrivals still merge in arrival order, and the two arrivals of one cycle
come from different sources and lines and have neither a hazard link nor an ID
link between them. The ten line equalities between the five heads are compared
in parallel with the timestamps. The wrap-safe compare gives the limit on
waiting arrivals stated in ``doc/interface.rst``.

A tracker is taken at the request handshake and stays taken until the upstream
response handshake. Its response enters the R or B output buffer of the port
with the tracker index, and that handshake frees it. The same-ID order is
released earlier, when the response enters the buffer, so the next response of
the ID does not wait for the master.

Op table
~~~~~~~~

An arrival takes any free entry of the 256, which is its identity until it
completes. The entry index is the downstream AXI ID, the tweak RAM index and the
context index. On merge the line is compared with the tail entry of each line
chain, and a match links the new entry behind the youngest live entry of the
same line (hazard link). The (source, channel, ID) key is compared likewise and
links it behind the youngest ungranted entry with the same key (ID link).
Channel is read for OP_READ and write for OP_WRITE and OP_PWRITE. Maintenance
operations have no ID link. An entry that merges while its slot is closing is
marked refused, and the mark stays set after a rebind.

An entry with a link is parked and takes no place in any list. It joins a
ready list only when it has no unfinished hazard predecessor and no ungranted
ID predecessor, so a waiting operation never blocks another. Ready entries of
one list are granted in the order they were appended, which can differ from
arrival order. Same-line order is kept by the hazard links and same-ID order by
the ID links, and AXI leaves other requests unordered.

The requirements place same-line serialization in a 64-entry address table.
Here it is done by the line compare array of the op table itself, which holds
the line of every one of the 256 entries. An operation stays on its line from
merge until its downstream response, about 150 cycles with a 120-cycle memory,
so a table of 64 lines would hold the engine to about 0.42 lines per cycle. A
separate table would also need its own allocation, a stall when full and a
second compare for every merge, and the op table already compares every entry
in every cycle for the ID links.

Ready lists
^^^^^^^^^^^

The ready lists are FIFO lists threaded through the entries. There is one list
for each source, slot and class (960 lists), one write-back list for each slot
and one refusal list for each source, 1,029 in all. Every entry of a list has the same MAC
cost, credits and cap, so the arbiter needs only the number of entries of each
list and never the kind of its head.

=============  ==============  ===============  ========  ==========================  ==========
Class          Port            Maintenance      Cost      Credits                     Cap
=============  ==============  ===============  ========  ==========================  ==========
Read           OP_READ         OP_SCRUB         1         AR                          ``max_rd``
Write          OP_WRITE        OP_INIT          1         Write tag, write queue      ``max_wr``
Partial        OP_PWRITE       OP_RAW           2 or 0    AR and write queue, or AR   ``max_wr``
Write-back     none            OP_WBACK         1         Write tag, write queue      none
=============  ==============  ===============  ========  ==========================  ==========

Costs, credits and caps of the Partial class are those of OP_PWRITE for a port
and of OP_RAW for the maintenance source. Maintenance operations are not capped.
A ready entry with the refused mark joins the refusal list of its source instead
of its class list. A release waits for every maintenance operation of its slot, so at most
one unmarked write-back of a slot is ungranted at any time. The write-back
target is still a list, so the arbiter treats every class alike. The list of an
entry is fixed in merge stage 1 from its source, slot, kind and refused mark,
and the list index is class x 320 + source x 64 + slot, then 960 + slot for
write-backs and 1,024 + source for refusals. Every list is written by one
source (write-backs come only from the maintenance source), so the two merge
lanes of a cycle never append to the same list.

=====================  ===========  ===================================================
Table                  Size         Access per cycle
=====================  ===========  ===================================================
Head                   1,029 x 8    Read by g0, written by g1 and by the three append lanes
Tail                   1,029 x 8    Read and written by the three append lanes, read by g1
Nonempty               1,029 x 1    As the head table
Next                   256 x 8      Written by the three append lanes, read by g0 and g1
Pending                256 x 1      Set by any number of wakes, one cleared by w0
=====================  ===========  ===================================================

The append lanes are W (wake stage w2), M0 and M1 (merge stage 1, lanes 0 and
1). Within one list lane W goes first. M0 and M1 never meet in one list, so a
list takes at most two appends per cycle, W and one merge lane.

The head and tail tables are larger than 4,096 bits and still stay in flops,
because they take up to four writes per cycle (three appends and the head
advance) where ``smie_ram_1r1w`` has one write port, and g1 reads the tail in
the same cycle as the three lanes. The next table takes three writes per cycle. The
line and ID compare arrays (256 x 34 and 256 x 12) compare every entry in every
cycle and are flops for the same reason. The line compare array is the largest
flop array.

Entry states
^^^^^^^^^^^^

=========  ===========================================================
State      Meaning
=========  ===========================================================
Parked     Merged with at least one link still set
Pending    Both links clear, waiting for the wake stages
Waking     In wake stage w1 or w2
Queued     In its list (class, write-back or refusal list)
Granted    Popped by grant stage g0, live until it completes
=========  ===========================================================

Each cycle the op table takes up to two merges, up to four completions and one
pick.
Their effects on the entries at the clock edge are listed below. All of them
read the registered state of the cycle.

=========================  ==========================================================
Event                      Effect
=========================  ==========================================================
Merge stage 1, each lane   Writes the entry and its links. An entry without links
                           is appended on its lane (M0 or M1), or made pending
                           (see below)
Completion (up to four)    Frees the entry and clears the hazard wait of its
                           hazard successor
Pick, grant stage g0       Marks the popped entry granted and clears its ID tail
                           bit
Grant stage g1             Advances the head of the list popped in g0 one cycle
                           before, and clears the ID wait of the ID successor of
                           the popped entry when that successor waits on the pick
Wake stage w0              Takes the waiting ID successor of the entry in w1 when
                           its only wait is on that entry, otherwise one pending
                           entry in round-robin order over the 256, into w1
Wake stage w1              Reads the list of the entry, and clears the ID wait of
                           its ID successor when that successor waits on the append
Wake stage w2              Appends the entry on lane W
Append (W, M0 or M1)       Marks the entry queued and raises the count of its list
                           in the arbiter at the same edge
Link cleared               A parked entry whose last wait cleared in this cycle
                           becomes pending, unless w0 takes it in that cycle
=========================  ==========================================================

An ID successor waits on the append of its predecessor when both go to the
same list, and on its pick otherwise. Lane W appends in wake-stage order, so a
successor that enters w1 after its predecessor is appended after it. The wait
on the append is therefore released when the predecessor is in w1, and w0 takes
such a successor in the next cycle ahead of the round robin, so a chain of
same-ID requests of one list leaves a hazard behind at one entry per cycle.
Merge stage 1 resolves a same-list ID predecessor from its registered state. A
predecessor that is queued or in w2 lets the new entry append on its merge lane
in the same cycle, because lane W goes ahead of the merge lanes in one list. A predecessor in
w1 makes the new entry pending without a link. Otherwise the link is set and
released by the predecessor's w1. An ID link to another list is dropped when
the predecessor is granted and otherwise released by its g1.

All three lanes can append in one cycle. When lane W and a merge lane append to
a list whose only entry g1 pops in the same cycle, the lane-W entry becomes the
head and the merge-lane entry follows it.

Wakes are level changes of per-entry bits and not messages, so none is lost. A
completion clears the hazard wait of one entry, g1 and w1 clear the ID wait of
one entry each, and any number of these clears land in one cycle on different
bits or on the two bits of one entry. The entry becomes pending at the edge
where its last wait clears, whichever event clears it, and the pending bit
stays set until w0 takes it. In the worst cycle four completions clear four
hazard waits, g1 and w1 clear one ID wait each, lane W appends one entry and
merge stage 1 appends a ready arrival on each of M0 and M1. The entries concerned are
distinct, and the pending ones drain one per cycle. A merge cannot lose a wake
either, because every release event that merge stage 1 could miss (a
completion, a grant, an entry in w1) is read from its registered state in that
stage, and a link is set only to a predecessor whose release still lies ahead.

The wake stages take at most one entry per cycle while the merge can take two.
Entries without a link, which are most arrivals, bypass the wake stages on
their merge lane. Every other entry passes the wake stages once and is then
picked, at most one pick per cycle, so over a long interval the wake stages
carry no more entries than are picked. A burst of wakes (four completions in one
cycle, for example) leaves at most 256 entries pending, and they drain one per
cycle. A pending
entry waits at most 256 cycles behind the round-robin pointer, or longer only
while w0 serves same-ID chains, which are bounded by the entries behind them.

Merge stages
^^^^^^^^^^^^

The merge takes two stages, each with two lanes. Stage 0 compares each lane
against the registered table and takes the refused mark from the closing bit of
the slot, one cycle after the arrival is accepted. Stage 1 writes the entries,
their links, refused marks and lists. Stage 0 forwards two events of its own
cycle. An arrival in either lane of stage 1 with the same line or ID group is
the predecessor, and an entry completing in this cycle is no hazard
predecessor. The two lanes of stage 1 differ in line and in source, so at most
one of them matches a lane of stage 0 on the line and at most one on the ID
group. The two lanes of one stage need no compare with each other. Stage 1 drops a hazard link whose
predecessor completes in its cycle and resolves the ID link as described above.
The refused mark is needed for safety as well as progress, because the
registered live query can miss an entry still in the merge stages when a release
frees its slot. The models behind these rules are described in
``doc/ordering.rst``.

Two free entries for the next arrivals are found one cycle ahead of their use
and held in ``alloc_op_q[0]`` and ``alloc_op_q[1]``. A register that gave its
entry away (or holds none) is loaded at the edge, register 0 with the lowest
free entry and register 1 with the highest, from the entries that are free and
neither held nor in a merge stage. Only the registers that need loading are
loaded. When a single such entry exists, it goes to register 0 if register 0 is
loading and otherwise to register 1. Lane 0 uses register 0 when it holds an
entry and register 1 otherwise, and lane 1 uses the other one. An arrival is
taken on lane 0 only in a cycle in which an entry is held and on lane 1 only
when both are held, so a full table stops the merge. A completion frees its entry at the end
of its c1 cycle, which is the cycle after the completion input, or for a
refusal the cycle after g1. The search sees the entry free in the next cycle
and holds it at the end of that cycle, so the first cycle in which the freed
entry can take an arrival is c1 + 2. When no entry was held in c1, because the
table was full, the oldest waiting arrival is taken in c1 + 2 on lane 0.

=============================  ================================================
Completion event               Operations completed
=============================  ================================================
Downstream R accepted by MAC   READ, SCRUB, RAW (``dnport_optable_cpl_rd``)
Downstream B                   WRITE, PWRITE, INIT, WBACK (``cpl_wr``)
Partial write fails its read   PWRITE (``wpath_optable_cpl``)
Refusal output                 Every refused operation
=============================  ================================================

The op table answers the key store's release query with
``optable_keystore_slot_live``. It is set while the queried slot has any of
these:

- a valid entry without the refused mark,
- a valid maintenance entry, with or without the mark,
- a maintenance arrival in either lane of merge stage 0 or 1,
- a request in the output register of the maintenance source or in the request
  register of one of its clients (``maint_optable_slot_pending``).

Parked, pending, waking, queued and granted entries all count. Maintenance
operations count until they complete, because their clients issued them under
the old binding. An init line or write-back that merged after a rebind would be
written under the new owner's key, and a raw or scrub read would be verified
under it. Upstream entries with the mark do not count, so a master that keeps
naming the slot cannot stall the release. All stages are read in the same
cycle and a request moves by one stage per cycle, so the answer cannot miss a
request that moves between them. A release that closes a slot with parked
operations waits for them, because each one becomes ready when its predecessors
finish, is picked as a refusal from its class list (the slot is no longer
usable), and completes.

Reset clears the valid, state, pending, tail-bit, link-valid and nonempty bits
and the merge, wake and grant stage valid bits. The head, tail, next and entry
field tables need no reset, because only entries and lists marked valid, queued
or nonempty are read.

The correction search drives ``search_optable_job_stale``, one level per job.
Merge stage 1 records the job of each unmarked write-back by slot
(``wback_job_q``, the domain bits of its ``trk``), and the arbiter's stale bit
of slot s is the level of the job recorded for s. The record is written at the
edge at which the write-back joins its list, so the arbiter never reads it
before. A write-back whose stale bit is set is picked as a refusal, like an
entry with the refused mark, and nothing is written. A write-back is therefore
refused only for a stale event of its own job. The search takes its result from
the output that carries the write-back: ``optable_tweak_grant`` means it was
written (FIXED) and ``optable_refuse`` means it was not (STALE), whatever its
own stale bit shows at that time, because the bit can change between the pick
and the grant output.

Arbiter
~~~~~~~

The arbiter keeps a count of the queued entries of every list (1,029 counts of
9 bits). The counts are flops, because three appends and one pick update them
in every cycle, and one count can rise by two (lane W and a merge lane). A
count rises at the edge of an append and falls at the edge after the pick
(``pick_q``), and a2 subtracts the picks not yet counted, so it is exact for
the picks without any window. A list can therefore be picked in
consecutive cycles for as long as its count stays above zero, and grant stage
g0 takes the second entry of a list popped one cycle before (see `Grant path`_).
The initializer, which issues all its lines through one Write list of the
maintenance source, can be granted a line in every cycle that its weight and
the meter allow.

The pick is a tree of registered partial picks in three stages.

=====  ===================================  =====================================
Stage  Inputs                               Output register
=====  ===================================  =====================================
a0     Counts, slot state, cap and credit   One candidate per group of eight
       room as registered                   slots of a source (40)
a1     Group candidates                     One candidate per source (5)
a1     Answers of this cycle, list counts,  Read and write answer registers of
       appends of the last cycle, cap       two entries per port source (16
       counts and slot state as registered  entries)
a2     Source candidates, answer            ``pick_q``
       registers, the picks of the last
       three cycles, the answers of this
       cycle
=====  ===================================  =====================================

In a0 every slot leaf marks each nonempty list as a refusal, normal or late
candidate. A list is a refusal candidate when its slot is not usable (unbound,
without a key, or closing) or, for a write-back list, when the stale bit of its
slot (the level of the job recorded for the slot) is set. It is a normal
candidate when its slot is usable and without a key-load hold, its cap and
credits have room as registered, and (for a write-back list) the stale bit is
clear. It is a late candidate when it would be normal but its cap or its
credits have no room as registered. The leaf turns round robin over its refusal
and normal classes alike, and offers a late class only when it has neither. The
group then chooses a slot among its eight in round-robin order within the first
nonempty tier of these:

1. slots with a refusal or normal candidate and a positive deficit,
2. slots with a refusal or normal candidate whose deficit would be positive
   after a refill (above minus the slot's quantum),
3. any slot with a refusal or normal candidate,
4. any slot with a late candidate.

a1 chooses by the same tiers among the eight group candidates of a source and
the refusal list of the source, which takes part as a ninth candidate with a
deficit of its own and a quantum of one. A candidate carries its list, the list
count saturated at 7, whether it is a refusal or late, whether its source had a
refusal or normal candidate with a positive deficit, whether it had one that a
refill would make positive, and whether it was the only refusal or normal
candidate of its source. Late candidates count in none of these. a2 does not
use the second of these, because it tiers its own pick on the requester
deficits.

The late tier keeps a slot that has reached its cap, or a class without
credits, in the candidate registers as long as its source has nothing else to
offer. a2 checks the cap and the credits exactly in every cycle, so the slot
can be picked in the cycle in which its answer is registered (the cycle after
the upstream R or B handshake), with ``pick_q`` one cycle later. Through the
registered room the same pick comes three cycles later, after a0 and a1. A
late candidate is offered only when its group or source has no other
candidate, so it never displaces one. A group with several late slots turns
round robin over them, so with several capped slots of one source the slot
held in a2 is often not the one whose answer comes next. The answer registers
described below offer the place of such a slot to a2 one cycle later than the
late path.

Each slot has two cap counts of 8 bits, ``cap_rd_count_q`` for reads under
``max_rd`` and ``cap_wr_count_q`` for OP_WRITE and OP_PWRITE under ``max_wr``.
A count rises by one at the edge after a counted pick in ``pick_q``, which is
a normal pick of a read or write of a port, and falls by the number of answers
of its slot and class registered in the cycle. Each port gives at most one
read answer (``ingress_arb_rdone_valid`` with ``ingress_arb_rdone_slot``) and
one write answer (``ingress_arb_bdone_valid`` with ``ingress_arb_bdone_slot``)
per cycle, one cycle after the upstream R handshake of the last beat or the B
handshake, so a count can fall by up to four in one cycle. Only operations
counted at a normal pick are answered in this way. A refused request, a burst
included, gives no answer, because an answer that was never counted would take
the count below zero and leave the slot without room for good. A release or a
bind does not clear the counts, because a write stays counted until its
upstream B, which can come after the release has completed and the slot has
been bound again.

The next count of a slot is its count plus a counted pick of the slot in
``pick_q`` less the answers of the slot in this cycle, and the slot has room
when the next count is below the cap as it is now. The next count is
registered as the count and its room as the a0 room (``cap_rd_room_q`` and
``cap_wr_room_q``). a2 makes the same comparison for the slot of each source
candidate in a form that leaves the answer inputs last. From registers it forms
the number of answers that the slot needs for room, which is the count plus a
pick of the slot in ``pick_q`` less the cap plus one, and the slot has room
when that number is at most zero or when the answers of the slot in this cycle
reach it. For an R handshake in cycle T the answer is registered in T+1, a late
candidate of the slot that a2 holds can be picked in T+1, and a0 sees the room
in T+2. ``smie_arb_chk`` asserts that the answers never take a count below zero
and that a counted pick finds its count below the cap in force at the pick.

Each port source has a read and a write answer register of two entries
(``answer_entry_a2_q``), loaded beside a1 from the answers of each cycle. An
answer can load an entry when it opens the cap of its slot. Before the answers
of the cycle, the slot's count plus a counted pick of the slot under the same
cap in ``pick_q`` is at or above the cap as it is now, the next count is below
it, and the slot is usable. These conditions are formed per slot, the first
from registers and the cap alone, and selected by the slot of each answer. A
register takes the first such answer of its class, from its own port first and
then in port order, for which its source has an entry to offer. An answer of
one port is offered to every port source, because any source that uses the
slot can take the place. The read register takes the Read list of the slot.
The write register takes the Write or the Partial list, and when both have an
entry to offer it takes the one that the class turn of the slot gives, as a0
would.

An entry holds the list and the number of its entries that may be picked, which
is the count of the list saturated at 7, less its appends in the previous cycle
and less a pick of the list in ``pick_q``. Without the appends of the previous
cycle, no entry is picked sooner after its append than through a0, a1 and a2.
An entry is offered in the two cycles after its load, which covers the time
until a0 and a1 offer the slot as normal from the registered room. At the end of
its first cycle its count falls by a pick of its list in ``pick_q``, and at the
end of its second cycle it is cleared. A load takes the entry that is not in its
first cycle. A register loads at most once per cycle, so no entry is replaced
while it can still be offered, and answers in consecutive cycles each keep
their place. When two read answers, or two write answers, return places to one
source in the same cycle, only the first is loaded, and the slot of the other
is offered through a0.

a2 checks an entry from registers alone. Its count must be above a pick of the
same list in ``pick_q``, and its slot must be usable and without hold as they
are now. The count register of its slot plus a counted pick of the slot under
the same cap in ``pick_q`` must be below the slot's cap as it is now, so a cap
lowered after the answer is obeyed. The count register already includes the
answer that loaded the entry. The credits of the class, the meter, the reserve
described with the meter and ``keystore_arb_tweak_block`` are checked as for a
normal candidate. The answers of the current cycle are left out, which can only
delay a pick. An entry whose slot became unusable, whose list was emptied by the
picks since the answer, or whose place was taken by another pick therefore
fails its check.

A port source offers one candidate to the five-way choice. Its answer entries
come first when one of them passes its checks, the entry in its second cycle
ahead of one in its first cycle and reads ahead of writes. Otherwise the
candidate held from a1 is offered, so an entry that fails never hides a held
late candidate whose room returns in the cycle. A held refusal or normal
candidate gives way for the cycle because a0 and a1 offer its slot again, while
an answered place is offered only for two cycles. An answered pick takes from
the held candidate whether its source had a positive candidate, which decides
the refill of the source's slots. Its slot is charged only down to zero when the
held candidate is late or absent, because its source then had no refusal or
normal candidate, as at a late pick.

With the upstream R or B handshake in cycle T, a late candidate held in a2 is
picked in T+1 at the earliest, with ``pick_q`` in T+2, and granted in T+4. The
place of any other capped slot of a port source is picked from an answer entry
in T+2 at the earliest and granted in T+5. Places returned to one source in
consecutive cycles are picked in T+2 and T+3 when the source is picked at each
chance, and so are a read and a write answer of the same cycle. A place that is
not picked within the two cycles of its entry, and an answer that was not
loaded, come back through a0 and a1, which pick them in T+4 at the earliest and
grant them in T+7. An answered candidate is not picked in T+1, because the slot
of an answer arrives 500 ps into the cycle, and its list count, slot state and
cap would have to be selected from it ahead of the five-way choice.

The slot and group pointers of a0 and a1 advance at every choice they offer,
not only at picks, so a source whose candidate is not picked offers another
slot in the next cycle, and the deficits, which change only at picks, decide
the shares. The class turn of a slot advances only at a pick of the slot, so
that its reads and writes share its grants even when one class is offered more
often.

a2 serves five requesters, the sources. A requester is eligible when the
candidate that it offers passes the exact checks below. The choice is a deficit
round robin over the five, with the port weights and the maintenance weight. A
normal pick is charged its MAC cost and a refusal is charged one slot, to the
source and to the slot (or to the source's refusal list), so refusals take a
share of their own source and slot and never more. A source's refusals and its
normal work take turns in its slot and group choices, so neither holds back the
other. Among eligible requesters a positive deficit goes first in round-robin
order. When no eligible requester is positive but a requester with a candidate
still is, the pick is made among the eligible ones without a refill, so that a
candidate that misses a check for a cycle keeps its share. Otherwise every
requester is refilled, and the pick goes to an eligible requester that is
positive after the refill, in round-robin order, or to any eligible one when
none is. A refill is made only in a cycle with a pick, so no deficit changes in
a cycle without an eligible requester, for example while the meter is empty.
Within the tier that makes the pick, eligible late candidates go first, in
round-robin order among themselves, because they have waited for their room. A
requester is late when the candidate it offers is a late one held from a1 or an
answered one, and a late candidate is eligible only when its room has returned.
The round-robin pointer of a2 moves past the picked requester at every pick, a
late-first pick included. The refill pick must respect the refilled deficits,
because a requester whose charge exceeds its quantum (a weight-1 source of
partial writes) would otherwise take the refill picks in turn with the others
and run into debt that it never repays, and would receive more than its share
while the others receive less.

A pick made while no other requester has a candidate is charged only down to
zero, and a deficit that is already negative keeps its value. A source has a
candidate when its a1 register holds a refusal candidate, or a normal or late
candidate with cap and credit room by the exact checks of this cycle, or when
one of its answer registers holds a candidate with that room. A late or answered
candidate also needs its list count above the picks in flight, because it can
stay in its register after its list has emptied. Such a candidate counts also
when another check holds it back (the slot state, the meter or
``keystore_arb_tweak_block``, and for a normal candidate the list count). A
candidate without cap or credit room counts as none, so it does not hold back
the refill. A refill treats each requester in one of three ways. Refilled as
backlogged, a positive deficit is set to the quantum and one at or below zero
gains the quantum. Refilled as idle, the deficit becomes the smaller of zero and
the deficit plus the quantum, so a positive balance is lost and any debt is kept
less one quantum. Kept, the deficit does not change. The quantum is the weight,
and one for a weight of zero.

==============================================  ==================
Requester at a refill                           Refilled
==============================================  ==================
With a candidate                                As backlogged
Candidate with cap room, without credit room    As backlogged
Read or full write without cap room             As backlogged
Partial write without cap room                  Kept
Without a candidate                             As idle
==============================================  ==================

The first row that fits any candidate of the requester decides, and an
answered candidate without cap room is left out.

The share definition owes a source nothing while it has no room under its cap,
but it owes a source that waits for credits its share, so a source that waits
for credits keeps its balance without holding back the refill. A request whose
place returns with the upstream handshake in cycle T has work from T+1 and is
backlogged from its earliest grant in T+4. Picked at its first chance it is
granted in T+4 from a2 or in T+5 from an answer entry, so it is backlogged for
at most one cycle and receives one MAC slot, at least the share owed to it.

A capped source of reads or full writes keeps a balance of at most one quantum.
It is positive when its room returns once a refill has come while it was
capped, provided that its deficit before that refill was above minus its
quantum, and it is then picked late first in the positive tier. Its balance
holds it to about its weight fraction f of the MAC slots, and each return gives
it work in H cycles in which the others are owed less, H = 3 for a late pick
from a2 and H = 4 for a pick from an answer entry. With one return for every
1/f MAC slots, which is the worst case, the others receive
(1 - f) / (1 - H x f²) of their share, at least 0.908 at f near 0.18 for H = 3
and 0.933 at f near 0.13 for H = 4.

A capped source of partial writes keeps its deficit, because its two MAC slots
exceed that share by more than the other ports can give. A weight-1 source of
partial writes, usually left at -1 by its pick, then waits for two refills
after its room returns. A source of partial writes of weight 2 or more is
usually left at zero or above by its pick and is picked at the first refill
after its room returns. Held to its weight fraction of the MAC slots and picked
at its first chance, it leaves the others (1 - f) / (1 - H x f² / 2) of their
share in the same worst case, about 0.79 at f near 0.42 for H = 3 and 0.85 at f
near 0.29 for H = 4, below the 0.90 of the specification.

Nothing is owed to the others while they have no work, so a source that sends
partial writes alone carries no debt into the time when the others return.

a2 checks every candidate exactly. For a candidate held from a1, the list count
minus the picks of the same list made in the last three cycles must be above
zero. A normal candidate also needs its slot usable and without hold as they are
now, the stale bit clear for a write-back, room under the slot's current cap as
given above, the credits of the class above a pick in ``pick_q`` that takes the
same credit, a meter of at least one token and ``keystore_arb_tweak_block`` low,
and a late candidate is checked in the same way. An answered candidate is
checked from its own registers as given above. A refusal candidate must still
meet the condition that made it one in a0, which is an unusable slot or, for a
write-back, a set stale bit. A candidate of a refusal list needs only its
count. A candidate that fails is not picked in this cycle, and its source offers
another candidate in the next. A normal candidate whose slot has become unusable
or whose write-back has become stale is therefore never picked as normal.

The credits are taken and the cap counts rise at the edge after the pick, when
``pick_q`` is valid, and the list counts fall at the same edge. A refusal still
needs a queued entry, so it waits for its hazard and ID predecessors like any
operation. A normal pick needs all of these:

- a queued entry of a usable slot without a key-load hold,
- room under the slot's cap (``max_rd`` for OP_READ, ``max_wr`` for OP_WRITE and
  OP_PWRITE, maintenance not capped),
- the credits of the class (see `Credits and reservations`_),
- at least one token in the MAC-slot meter,
- ``keystore_arb_tweak_block`` low.

The slot deficits of a source are charged the MAC cost of a normal pick, or one
for a refusal, when ``pick_q`` is valid, and all slots of the source with its
refusal list are refilled at a pick whose source had no refusal or normal
candidate with a positive deficit. At that refill a slot with an entry in any
of its lists is refilled as backlogged, whether its lists are refusal, normal
or late candidates, and a slot without entries is refilled as idle. A capped
slot of partial writes therefore gains its quantum at the slot level, where its
requester keeps its deficit. Slot deficits only share the grants of their own
source, so that balance moves grants between the slots of one source and never
takes any from another source. An unusable slot is refilled with the quantum of
the weight in its slot table entry. A pick whose slot was the only refusal or
normal candidate of its source is charged only down to zero, like a requester
alone in a2. The slot deficits reach a0 in the cycle after ``pick_q``, so the
slot choice can lag the charge by up to three picks, and several picks in a row
can each refill. No balance rises above one quantum.

Deficits are 10-bit signed registers. A deficit at or below -256 is not
charged, so debt stops growing there. The bounds below hold for every requester
and slot deficit and are asserted in ``smie_arb_chk`` and
``smie_arb_group_chk``.

- A deficit never falls below -257, the largest MAC cost charged at -255.
- A deficit rises only at a refill, and then to at most one quantum of the
  weight in force.
- A pick made alone leaves the deficit at or above the lower of zero and its
  value before the pick.
- In a2, a pick of a positive requester, or a pick at a refill of a requester
  that the refill makes positive, leaves a deficit of at least -1.

``smie_arb_chk`` also asserts that an eligible requester counts as a candidate
and a capped one does not, that a refill treats a capped requester by the cost
of its candidate as the table above gives, and that the pick stays in its tier
with late candidates first.

Deeper debt comes only from a pick made while a requester with a candidate holds
the refill back, or from a refill pick when no eligible requester becomes
positive. The slot choice has no bound of the last kind, because it sees the
slot deficits up to three picks late.

The meter gains one token per cycle, up to a cap of 2 that applies before the
cost of the pick in ``pick_q`` is subtracted. Any head is eligible while the
meter holds at least one token, and its full cost is subtracted at the pick, so
a partial write can be picked with one token. A partial write therefore
competes on equal terms with single-cost operations and is not starved by them,
and the operations granted in any interval need no more MAC input cycles than
the interval has plus the cap and the raw reads granted in it. They reach the
input at different delays after their grants (see `MAC pipeline`_), so the
lines offered to the input in a given interval can still exceed it for a while.

A pick of cost 2 leaves the meter without a token in the next cycle, in which a
new answer entry is first offered. In a cycle in which an answer can load an
entry, a normal candidate of cost 2 is therefore not eligible, unless it is a
late candidate held in a2, whose own room can return in that cycle. The
condition (``meter_reserve_a2``) is formed per slot from registers, as a cap
full before the answers, a usable slot and an entry that some port source
would offer, and selected by the answer slots, so a cap lowered below its count
can hold a partial write back for nothing. The reserve is skipped in the cycle
after one, so that answers in every cycle cannot hold partial writes off. An
entry loaded in such a cycle can find the meter empty and is then picked in its
second cycle.

The arbiter's registers take the values below at reset.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Registers
     - Value after reset
   * - List counts, candidate registers of a0, a1 and a2, pick history, answer
       entries with the appends of the previous cycle, deficits, cap counts, cap
       and credit room of a0, reserve flag
     - Zero
   * - Slot, candidate and requester pointers, class turns of the slots
     - Lowest index first
   * - Credit counters
     - Sizes of their queues (64 for the write queue, 32 for the AR and
       write-tag queues)
   * - MAC-slot meter
     - Its cap of 2

The estimates below count two-input gate levels from register to register, and
for a2 and the answer registers also from the answer inputs, which reach a unit
synthesized alone 500 ps after the clock (see `Synthesis`_). They have not
been compared stage by stage with the synthesized netlist, whose report gives
only the worst path into each unit. A source is late when its held candidate is
late or an answer entry passes, so the late flag does not wait for the checks of
the held candidate. An answered candidate joins the held candidate's eligibility
beside the refusal check, so the path through the held candidate keeps its
levels.

.. list-table::
   :header-rows: 1
   :widths: 10 78 12

   * - Stage
     - Longest path
     - Levels
   * - a0
     - Count nonzero, eligibility, class turn, four-tier eight-way round robin, candidate select
     - 28
   * - a1
     - Four-tier nine-way round robin, candidate select
     - 20
   * - a2
     - Cap count and cap select, answers needed for room (count, pick and cap), count against three picks, tiered five-way deficit round robin with late candidates first, pick select
     - 31
   * - a2 from the answer inputs
     - Answer slot compares, answers against the number needed, eligibility, tiered five-way deficit round robin with late candidates first, pick select
     - 24
   * - a2 from the answer inputs through the reserve
     - Reserve condition select (64 to 1), eight answers, eligibility, tiered five-way deficit round robin with late candidates first, pick select
     - 26
   * - a2 from the answer registers
     - Cap count and a pick against the cap of each slot, slot select (64 to 1), eligibility, tiered five-way deficit round robin with late candidates first, pick select
     - 30
   * - Answer registers from the answer inputs
     - Answer slot decode, answers of each slot, next count against the cap, slot select (64 to 1), choice among four answers, entry select
     - 33
   * - Merge select
     - Wrap-safe time compares of five heads and a next, line equalities, lane select
     - 18
   * - m0
     - Line compare (34 bits), tail and forward masks of two stage-1 lanes, 256-way encode
     - 21
   * - m1
     - Predecessor state read (256 to 1), list compare, link and append decode
     - 24
   * - w0
     - Round-robin find-first over 256 pending bits and encode, successor select
     - 27
   * - w1
     - List of the entry (256 to 1)
     - 12
   * - w2
     - Tail read (1,029 to 1), order of three lanes, next and tail write decode
     - 23
   * - g0
     - Head read (1,029 to 1) or next read (256 to 1), select, state update decode
     - 20
   * - g1
     - Head advance, entry fields (256 to 1), slot domain and generation (64 to 1)
     - 24

Grant path
~~~~~~~~~~

==========  =================================  =================================
Stage       Register                           Work
==========  =================================  =================================
a0          ``group_cand_a1_q`` (arbiter)      Slot leaves and group choice
a1          ``source_cand_a2_q``,              Group choice of each source,
            ``answer_entry_a2_q``              answer register loads
a2          ``pick_q`` (``arb_optable_pick``)  Five-way deficit round robin,
                                               exact checks
g0          ``grant_op_g1_q`` (op table)       Head of the picked list, or the
                                               second entry behind g1, granted
                                               mark
g1          ``optable_tweak_grant`` or         Head advance, ID wake, context
            ``optable_refuse``                 with the slot's domain and
                                               generation of this cycle
t0          ``key_ctx_s1_q`` (tweak)           Key RAM read of the slot
t1 to t10   ``round_state_q[1..10]``           Whitening with round 1, rounds 2
                                               to 10, key step beside each
t10 out     tweak RAM write, FIFO push         {T, context} at the op index,
                                               AR queue or write-tag queue
==========  =================================  =================================

A grant reaches the AR queue or the write-tag queue 13 cycles after its pick
cycle. A refusal leaves at g1 to the read verifier (reads) or the write path
(writes), and the entry completes in the next cycle.

When the list picked in g0 is the list popped by g1 in the same cycle, g0 takes
``next`` of the entry in g1 instead of the head, which g1 is still writing. The
arbiter picks a list in two consecutive cycles only when its count was at least
two, so that entry is already linked. An entry appended to a list is in
``pick_q`` four cycles after its append at the earliest (a0, a1, a2), a request
that is taken by either merge lane without a link is in ``pick_q`` six cycles
after it is taken (eight after its arrival at a port), and a same-ID successor
in another list that merged before its predecessor's pick is in ``pick_q`` no
earlier than eight cycles after its predecessor. A successor that merges after
that pick drops its ID link and can be in ``pick_q`` five cycles after its
predecessor.

MAC pipeline
~~~~~~~~~~~~

The MAC input takes one line per cycle and none while ``keystore_mac_block`` is
high. Merges go first. A returned line and a write tag offered together take
turns. The turn register (``wtag_turn_q``, returned line first after reset) flips
in every cycle in which both are offered and one of them is taken, and keeps its
value in cycles with a merge, a key write or only one of them offered. While both
wait, each enters within two input cycles without a merge or a key-write block.
The meter charges an operation at its grant, but a write tag reaches the input
about 14 cycles after its grant and a returned line at least about 21 cycles
after it (about 140 with a 120-cycle memory), so the lines offered to the input
in a stretch of cycles can exceed one per cycle. Returned lines ahead of write
tags would let a run of reads hold every write pick through the write-tag
credits, and serving in grant order would do the same, because a returned line
is older than every write tag granted during its read trip. The line data,
stored tag and context travel beside the stages in flops.

==========  =================================  =================================
Stage       Register                           Work
==========  =================================  =================================
s0          ``line_s1_q``, key and tweak RAM   Input select, key read (slot),
            outputs                            tweak RAM read (op)
b1          ``block_state_q[1]``               B_i XOR T·x^i XOR K1 and round 1
                                               in four lanes
b2 to b10   ``block_state_q[2..10]``           Rounds 2 to 10 under K1, one key
                                               step shared by the lanes
f1          ``final_state_q[1]``               Lane sum, whitening with K2,
                                               round 1
f2 to f9    ``final_state_q[2..9]``            Rounds 2 to 9 under K2
f10         ``out_q`` (``mac_out``)            Round 10 (bytes 0 to 7 kept), tag
                                               compare, generation check,
                                               syndrome
==========  =================================  =================================

``mac_out`` is valid 21 cycles after the accept cycle. The generation check
compares the context's generation with the slot's current generation in the
last stage.

Read latency
~~~~~~~~~~~~

The added latency of a read is counted to the first cycle in which its response
is valid on the upstream R channel. It starts at the later of the first cycle
in which the memory offers the line (``m_axi_rvalid`` high with its ID) and the
cycle after the upstream R handshake of the previous read of its port and ID
(for a burst, of its last beat). Responses of one port and ID leave in AR
order, and the second of these cycles leaves that wait out. The registers on
the path are listed below.

=====  ========================================  ==========================
Count  Register                                  Unit
=====  ========================================  ==========================
1      R register slice                          ``smie_dnport``
2      MAC input stage with key and tweak read   ``smie_mac``
3-12   Block rounds 1 to 10                      ``smie_mac``
13-21  Final rounds 1 to 9                       ``smie_mac``
22     Final round 10 with tag compare           ``smie_mac``
23     Release register (bypass or buffer)       ``smie_rverify``
24     R output buffer                           ``smie_ingress``
=====  ========================================  ==========================

An unloaded read finds RREADY high and is released 24 cycles after its first
RVALID, within the budget of 26. The release pick of its port looks at the
fresh MAC output in the cycle it appears and sends it straight to the release
register when the port has room and the tracker is first in ID order, so the
response buffer adds no cycle. Under load a returned line can wait in the R
slice while a partial-write merge or a write tag takes the MAC input. Merges
come only from verified partial writes, and while returned lines wait the write
tags take at most every other input cycle. Once verified, a line that is first
in ID order leaves through the bypass while its port has room and holds no entry
with the first mark, and it is not held by the other ports, by lines that waited
for their predecessors or by refusals (see `Read verifier`_). Lines that waited
for a predecessor are read from the response buffer bank of their port pair,
which serves one of its two ports per cycle, and their count starts only at the
release of that predecessor. The budget at 90% load is 40 cycles. It rests on
the latency runs and does not follow from the bound of the read verifier on a
line that waited for its predecessor, which is far higher. Both budgets apply
while the master of the port keeps RREADY high and no burst answer of the port
is active, because no other response of the port may come between the beats of
a burst.

Write path
~~~~~~~~~~

Each ingress places an accepted W beat of a line write in its W register
(``ingress_wpath_wbeat_valid``), and the write path grants one register per
cycle, round robin, into the one write port of the write data buffer. The
ingress raises WREADY while the register is empty or granted, and the grant
depends on the four registers alone, so no input reaches WREADY in the same
cycle. A beat waits at most three cycles for its grant and is written in the
cycle after it. The arrival of its write is queued at the W handshake and
passes the merge, the arbiter and the tweak pipeline before its write tag can
read the buffer, so the beat is always written first. The buffer is indexed by
{port, write tracker}, and a beat does not wait for room. The write-tag queue
holds granted OP_WRITE, OP_INIT and OP_WBACK contexts. Its head reads the buffer
(an init line uses zero data without a read) and is offered to the MAC as a
write tag.

At the MAC output a line of OP_WRITE, OP_INIT or OP_WBACK, and an OP_PWRITE line
with ``merged`` set, go to the downstream write queue, and the B of an upstream
write is sent once the line is in the queue. An OP_PWRITE line without
``merged`` that passed (tag equal, generation current, no downstream error) is
merged byte-wise with the buffered new data by strobe and queued in the merge
queue (32 lines) for the MAC merge input. One that failed gets a B of SLVERR,
completes its entry and returns its write-queue credit, and nothing is written.
Refused writes get a B of SLVERR from the refusal output.

Read verifier
~~~~~~~~~~~~~

The OP_READ line at the MAC output in the current cycle (the fresh line) is
released at once or written to the response entry of its port and read tracker.
Its response is OKAY with poison 0 when the tag is equal, the generation current
and there was no downstream error, and SLVERR otherwise, with poison set when
the tag or the generation failed. A refused read from g1 writes only the flags
and the slot of its entry (ready, refused, SLVERR, poison 0, not counted) and no
word of the buffer, so the fresh line is the only writer of the response buffer.
Faults of all MAC output kinds are filed from here (READ, PWRITE, SCRUB,
DN_READ), and the downstream port files DN_WRITE.

The response buffer has two banks of 64 lines, one for ports 0 and 1 and one
for ports 2 and 3. A bank is indexed by {low port bit, read tracker} and has one
write and one read per cycle, and the fresh line is written to the bank of its
port. Each port has its own release pick and its own release register, so every
port can release a response in the same cycle. Of the responses released in one
cycle, at most one per bank is read from the buffer and at most one is the fresh
line, and the others are refusals, which carry no data. An entry is eligible
when it is ready, its tracker is first in ID order
(``ingress_rverify_order_ok``) and its port has room (``ingress_rverify_room``).
The fresh line is eligible at its port under the same two conditions. The R
output buffer of each ingress holds four beats, and room is high while its
registered count is at most two and no burst answer of the port is active. The
two free places take the response in the release register and the one picked in
the current cycle, because the ingress pushes the release register into the
buffer without a ready. A burst answer becomes active in the cycle after the
ingress takes it, which it does only once the burst is first in its ID order,
and ends with the cycle in which its last beat enters the buffer. A burst that
waits for an earlier read of its ID therefore does not hold that read back.

Every entry carries a first mark, which is set when a verified line is written
to it while its tracker is first in ID order. Such a line lost the pick for want
of room, or because its port read the buffer in that cycle. A refused read is
written without the mark. In every cycle each port first makes its own pick, the
highest-ranked eligible candidate below.

====  ===================================================================
Rank  Candidate
====  ===================================================================
1     Verified entry, while an entry with the first mark is eligible
2     Fresh line
3     Verified entry
4     Refused entry
====  ===================================================================

The mark decides only whether the port reads the buffer ahead of its fresh
line. The verified entry read is the same at ranks 1 and 3. One turn per port
takes the first eligible verified entry, with or without the mark, at or after
the tracker that follows the last verified entry read at the port. Refused
entries take a turn of their own in the same way.

A port whose own pick is of rank 1 or 3 asks for the bank of its port pair. A
bank grants one asking port per cycle, and when both of its ports ask it grants
the one that was not granted last (``rbuf_last_odd_q``, the even port first
after reset). The final pick of a granted port is its verified entry. A port
that asks and is not granted takes its fresh line when that is eligible, and
otherwise its refused entry, if any, and a port that does not ask keeps its own
pick. The grant ignores the ranks, so that the wait of a port for its bank
depends on the other port of the bank and not on the way the masters take
responses.

Only the final pick clears an entry, moves a turn and enters the release
register. A fresh line that is not the final pick of its port is written to its
entry in the same cycle, and the entry of a granted port is read from its bank.
The final pick of cycle t is in the release register of the port in cycle t + 1
(``rverify_ingress_r_valid[p]`` and ``rverify_ingress_r[p]``). Its data comes
from the bypass data register for a fresh line and from the read data of the
port's bank for a buffered entry, and it is zero for a refusal. The four release
registers share the bypass data register, and the two ports of a bank share its
read data, because in one cycle at most one port takes the fresh line and at
most one port of a bank reads it.

The ranks follow from the way the read latency is counted (see `Read latency`_).
A verified line that is first in ID order at the MAC output is already counted,
so every cycle it waits here adds to its figure. While the master takes every R
beat of a port and no burst answer of the port is active, the R output buffer
holds at most one beat and room stays high. A port without marked entries then
does not ask while its fresh line is eligible, so a line that is first in ID
order leaves the read verifier in the cycle after it leaves the MAC, without the
buffer.

Marked entries are left by cycles without room, such as an RREADY-low stretch or
a burst answer. A port that holds one asks in every cycle and is granted at
least in every other cycle. A line of the port that is first in ID order and
arrives in one of its grant cycles is written with the mark, although the port
has room. The number of marked entries therefore falls only at grants that read
a marked entry while no such line of the port arrives, and it can stay up for
as long as such lines keep arriving in grant cycles. Each marked entry is
picked at most 63 cycles after it becomes eligible, because at most 31 other
verified entries of its port go ahead of it in turn and the other port of the
bank is granted at most once before each grant to its port. After a stretch
without room, a line that is first in ID order is therefore picked at most 63
cycles after room returns, and a line that arrives later at most 64 cycles
after it leaves the MAC.

A verified line that waited for a same-ID predecessor is counted from the
release of that predecessor. It is eligible two cycles after the pick of its
predecessor, in the cycle in which the predecessor is valid on the R channel.
While its port has room, every cycle of its wait is of one of three kinds. In at
most 31 of them its port reads another verified entry, because these go ahead
in turn. In at most 32 its port asks and the other port of the bank is granted,
because that happens at most once before each grant to the port, the grant that
reads the entry included. In the others its port takes its fresh line. A
verified tracker released here can come back only after its next read has
passed the request path, the memory and the MAC, which takes more than 45
cycles, so a port releases at most 31 verified lines of other trackers, read or
fresh, in any 46 cycles. A wait of W cycles is therefore at most
31 x ceil(W / 46) + 32, so the entry is picked at most 187 cycles after it
becomes eligible and is valid on the R channel at most 189 cycles after its
predecessor.

Turns, and not the lowest tracker first, are needed for these bounds because a
port is not granted its bank in every cycle. A lower tracker that leaves through
the buffer can come back as a fresh line, be written to its entry again and pass
a higher entry a second time, which the turn prevents until the higher entry has
been picked. One turn serves both marks, because a port whose lines keep
arriving in its grant cycles never runs out of marked entries, and an entry
without the mark would then never be read.

A refused read passes neither the memory nor the MAC, and its tracker can come
back 14 cycles after its release. Refusals therefore go last, so that they never
hold back a verified line, and take turns by tracker, so that they cannot hold
back each other. A refusal carries no latency requirement, and only its same-ID
successors wait for it, which are counted from its release. A port with an
eligible refusal releases a response in every cycle, because a port that is not
granted falls back to its fresh line or its refusal. The refusal is passed by at
most 31 other refusals, and a port releases at most 31 verified lines in any 46
cycles, so while its port has room a refusal is picked at most 124 cycles after
it becomes eligible.

Reset clears the ready flags, first marks and entry flags, the release
registers, the two turns of each port and the fault output, and it sets
``rbuf_last_odd_q`` of each bank. The buffer banks and the bypass data register
are not reset, because they are read only for a ready entry or a valid release.

Downstream port
~~~~~~~~~~~~~~~

The AR queue (32 entries) issues reads while fewer than 128 are outstanding. The
R register slice feeds the MAC input and back-pressures the memory only when the
MAC input is given to a merge or to a write tag on its turn, or is
blocked for a key write. The slot of each read
is kept by op index from AR issue. Tagged lines from the write queue are split
into independent two-entry AW and W queues. A line is taken into them only
while fewer than 64 writes are counted from that point to their B, so at most
64 are outstanding from AW to B. Kind, slot, domain and line of each write are
kept by op index from the same point, so a BRESP error can be filed to the
right domain.

Key store
---------

The slot table holds, for each slot, the bound flag, domain, weight, caps, key
valid flag, 8-bit generation, closing flag and hold flag. The keys sit in one
RAM copy per reading pipeline (tweak, MAC and search), each row {K2, K1} with K1
in bits [127:0]. A reader sets ``rd_en`` and the slot in cycle n and gets the
row in cycle n+1. To write a row, the key store raises the block output of all
copies, and writes them in the same cycle once block has been high for a
cycle and no reader has read in that cycle or the one before, so a read in
flight keeps its data.

A key-use counter of each slot counts operations that are granted and have not
passed their last key use.

======================================  ========  ================================
Event                                   Change    Operations
======================================  ========  ================================
Normal pick                             +1        Every kind
Upstream R handshake of a counted read  -1        OP_READ
MAC output                              -1        OP_WRITE, OP_INIT, OP_WBACK,
                                                  OP_SCRUB, OP_RAW, OP_PWRITE with
                                                  ``merged`` set, OP_PWRITE whose
                                                  old line failed
======================================  ========  ================================

Counting a read down at its R handshake, and not at its MAC output, keeps a line
verified under the old key from being released after a key load. The drain
cannot wait forever on it, because a read's R handshake waits only for older
same-ID reads of its port, which were granted before it (ID link) and need no
further grant, for the release pick of its port, which is bounded (see
`Read verifier`_), and for the master.

======================  ========================================================
Command                 Sequence
======================  ========================================================
BIND                    Checks and updates the slot table in one step
KEYLOAD                 Sets hold, waits four cycles for picks in flight, waits
                        until the key-use count of the slot is zero, writes
                        {K2, K1} into all copies, increments the generation,
                        sets key valid, clears hold
RELEASE                 Sets closing, waits four cycles, waits until the key-use
                        count is zero, writes zeros into all copies, clears key
                        valid, waits until the op table's release query
                        (``optable_keystore_slot_live``) no longer reports the
                        slot, clears bound and closing
Zeroization             After reset, writes zeros into all 64 rows of each
                        copy, then raises ``keystore_top_ready``
======================  ========================================================

Each page can have one key store command in progress, so up to eight run at
once. The register block hands a command over right after its CMD write, and the
key store checks the commands against the slot table in the order of their CMD
writes. Each slot drains on its own counter, so a master that stops taking R
delays only the commands of the slots it reads. Slots that have drained queue
for the key RAM write in the order they finished (lower page first in one
cycle), and the key store writes the copies for one slot at a time with the
block protocol above. A release then waits for the op table's live report of its
slot, and the query visits the releasing slots in turn. The key store reports at
most one completion per cycle, naming the page.

Register block
--------------

``smie_regs`` is the APB slave. It decodes the page and offset, registers the
read data and error at every clock edge with PSEL high, and holds the interrupt
enable and line, the popped fault record and the correction result and flips of
each page, and the host registers. ``smie_regs_cmd`` is instantiated in it and
holds the command registers of every page (``CMD``, ``CMD_STATUS``, the
``ARG_*`` registers, the key staging words and ``SLOT_STATUS``). It returns
their read data to the read multiplexer of ``smie_regs`` in the same cycle, and
it sequences the commands. A CMD write sets the page busy and hands the command
to one of three paths by its opcode.

=====================  ===========================================================
Path                   Commands and hand-over
=====================  ===========================================================
Key store              KEY_LOAD, SLOT_BIND and SLOT_RELEASE. One page per cycle,
                       round robin, is loaded into a valid and ready register
                       towards the key store, and its key staging words are
                       cleared in the same cycle. The page stays busy until the
                       key store reports the completion that names it.
Local                  PORT_WEIGHT, FAULT_POP and every other opcode, which
                       completes with BAD_ARG. One command is taken at a time,
                       round robin, and keeps its page busy for three more
                       cycles before the next one is taken, because a pop reaches
                       the count and head of the fault queue a cycle or two
                       after it is taken.
Jobs                   INIT_RANGE, CORRECT and SCRUB_REGION, checked in the order
                       of their CMD writes (see `Job commands`_)
=====================  ===========================================================

In the cycle a command is taken, an accepted PORT_WEIGHT writes the source weight
in ``smie_regs``, FAULT_POP loads the fault record of its page, and an accepted
CORRECT sets the correction result of its page to RUNNING.

Maintenance source
------------------

The initializer, the scrubber and the correction search present their
operations through ``smie_maint``, which is source 4 of the op table. Each
client holds its request until it is taken. ``smie_maint`` takes one request
per cycle, round robin over the clients that have one, into its output
register, and stamps it with the op table time of that cycle, which is the
arrival of the operation. The initializer issues one OP_INIT per line of its
job, in ascending order. The scrubber issues one OP_SCRUB per
``SCRUB_INTERVAL`` cycles while enabled. The search issues one OP_RAW for its
line and, on a fixed result, one OP_WBACK with the corrected data. The
maintenance weight sets the share of the source, and its operations are not
capped.

Each client limits its operations in flight.

===========  =====  ======================  ==================================
Client       Limit  In flight from          Until
===========  =====  ======================  ==================================
Initializer  48     Taken by the source     Downstream B (``dnport_maint_bdone``)
                                            or refusal
Scrubber     8      Taken by the source     MAC output or refusal
Search       17     Request register load   Raw read: MAC output or refusal.
                                            Write-back: grant or refusal
===========  =====  ======================  ==================================

The search's 17 are one raw read or write-back per job, at most one raw read
per domain left by a job that went stale after its raw line entered the MAC
pipeline, and one left by a release from the host page (see `Epochs`_). These
limits do not reserve op table entries. The upstream trackers hold at most 192
entries (128 reads and 64 writes), and the clients above at most 73. A granted
write-back keeps its entry until its downstream B and is bounded only by the
write path (32 write tags, 64 write queue entries and 64 downstream writes).
The table can therefore fill, and arrivals then wait for a free entry (see
`Progress`_).

The clients do not withdraw a request when its slot starts closing. The
request is held until the source takes it, merges with the refused mark and is
refused, and the release waits for it.

Job commands
~~~~~~~~~~~~

A CMD write of INIT_RANGE, CORRECT or SCRUB_REGION pushes its page into an
eight-entry FIFO of the register block, and the head is checked in one cycle
against the registered slot table (owner, ``keystore_slot_usable``, range).
Commands are therefore checked in the order of their CMD writes across pages.
An accepted INIT_RANGE waits in a valid and ready register until the
initializer takes it, and the page stays busy until the initializer reports
the end of its job. SCRUB_REGION and an accepted CORRECT are passed on as
one-cycle pulses and complete at once. Each page keeps its correction result,
data weight and flips, written only by the search result that names the page.

Initializer
~~~~~~~~~~~

The register block hands the accepted INIT_RANGE jobs to ``smie_init`` in that
order. The initializer queues them in an
eight-entry page FIFO with the arguments held per page, which never fills
because a page has one command at a time. One job runs at a time. The next line
is loaded into the request register in the cycle the previous one is taken, so
a line can be offered in every cycle while fewer than 48 are in flight.

A job stops when the closing flag of its slot is seen or one of its lines is
refused. No line is loaded after that, and the job ends with NOT_BOUND once its
lines in flight have ended. A queued job whose slot shows the closing flag is
marked cancelled, and it ends with NOT_BOUND as soon as it starts. A job that
issued all its lines ends with OK once the last one has ended.

Alone, the initializer is bound by its 48 lines in flight over a round trip of
about 170 cycles with a 120-cycle memory (maintenance register, merge, arbiter,
tweak, write-tag queue, MAC, write queue, memory), which gives about 0.28 lines
per cycle. Under full upstream load with all weights at 1 the source is owed a
fifth of the MAC slots, but the longer round trip of a loaded write queue
leaves the job well below that. ``top_init_rate`` in ``make test`` prints both
rates for a 2,048-line job.

Scrubber
~~~~~~~~

``smie_scrub`` keeps one region per domain in flops (slot, base, lines and a
cursor). A SCRUB_REGION command writes the region of its page and clears the
cursor, and zero lines clear its valid bit. A turn pointer visits the domains
with a region in ascending order, and each read takes the line at base plus
cursor and advances the cursor, which wraps to 0 at the region's end.

A gap counter is loaded with the interval less one when the maintenance source
takes a read, and counts down. A new read is loaded into the request register
when the count reaches one, so reads are taken exactly ``SCRUB_INTERVAL``
cycles apart when nothing waits. While ENABLE is clear the counter holds the
full interval. An interval of 0 is treated as 1.

A region is dropped when the closing flag of its slot is seen in this cycle or
one of the two before. The register block checks the owner of a new region two
cycles before the region is written, so a release that ends inside that window
still removes it. With 8 reads in flight and a read round trip of about 170
cycles, the scrubber makes at most about 0.05 reads per cycle however short the
interval.

Correction search
~~~~~~~~~~~~~~~~~

The correction search (``smie_search``) holds up to eight jobs, one per
domain, and one candidate engine that the jobs share in turns. The engine has
three AES-128 pipelines of ten round stages, with the round keys expanded beside
the state (``smie_search_aes``, built from ``smie_aes_round`` and
``smie_aes_key_step``). Pipelines A and B run under K1 and the final pipeline
under K2. The keys are read from the search key copy at the start of each turn
and are held in flops only for that turn. When the turn ends they are cleared,
together with every round key left in the pipelines.

=====================  ==========================================================
Module                 Content
=====================  ==========================================================
``smie_search``        Pipeline B, final pipeline, compare stage, ``cand_accept``
``smie_search_jobs``   Job table, stale watch, raw read and write-back requests,
                       line store, results
``smie_search_ctrl``   Turns, key read, prologue (T and the unflipped blocks)
``smie_search_ahead``  Walk of the outer index sets, pipeline A, run-ahead FIFO
``smie_search_feed``   Search order, outer sums, pipeline B input
``smie_search_aes``    Ten-round pipeline with flush and round-key wipe
``smie_search_pkg``    Candidate position and the search order functions
=====================  ==========================================================

Candidate arithmetic
^^^^^^^^^^^^^^^^^^^^

A candidate of weight j flips the bit indices i_1 < ... < i_j. The last one is
the inner index c, in block k. The others are the outer indices, the first
being a in block ka and the last outer index being in block kb (kb = ka at
weight 2, the block of the second index at weight 3). The prologue gives the
tweak powers T·x^i, the unflipped block outputs E_i and their sum S_0. The lane
sum of a candidate is

.. math::

   S = O \oplus \mathrm{AES}_{K1}(B_k \oplus T x^k \oplus m_k)

where m_k holds every flip of the candidate in block k, and O is the sum of the
other three blocks with their outer flips. Pipeline B computes the AES term, one
candidate per cycle, and O rides beside it. O depends only on the outer set and
on k:

===========  ==================================================================
Weight       O
===========  ==================================================================
0            S_0 ^ E_0, with k = 0 and no flip, so that S = S_0
1            S_0 ^ E_k
2 and 3      P when k = kb, and P ^ F ^ E_k when k > kb
===========  ==================================================================

P is the sum of all blocks other than kb under the outer flips, and F is the
output of block kb with its outer flips. At weight 2, P = S_0 ^ E_ka and F is
block ka flipped at a. At weight 3, P = S_0 ^ E_kb, to which E_ka ^ F_a is
added when ka differs from kb, where F_a is block ka flipped at a alone, and F
is block kb flipped at the second index (and at a when they share the block).

Pipeline A computes F_a and F ahead of use. They are needed only when a later
block follows, so only for outer indices below 384: F_a for every a below 384
at weights 2 and 3, and at weight 3 the pair value for every second index below
384. The walk issues them in the order in which the feed consumes them, into a
FIFO of four entries. Room is reserved when a block enters pipeline A, so a push
always fits. Each entry carries its outer set, and the bound checker compares it
with the set of the feed at every pop. The feed takes F_a into a register when
it starts a new first index at weight 3 and reads F from the FIFO head, popping
it with the last candidate of the set (c = 511).

Pipeline stages
^^^^^^^^^^^^^^^

==========  ==============================  ===================================
Stage       Register                        Work
==========  ==============================  ===================================
Feed        ``pos_q``, ``partial_q``        Next position, P at a setup
B input     ``b_plain_q``, ``b_outer_q``    B_k ^ T·x^k ^ m_k, and O
B1 to B10   pipeline B rounds               Whitening under K1 in B1
F1 to F10   final rounds                    S = E'_k ^ O and whitening in F1
Compare     ``cmp_diff_q``, ``cmp_pos_q``   Tag bytes 0 to 7 XOR stored tag
==========  ==============================  ===================================

``cand_accept`` is high when the compare stage is valid and the popcount of
``cmp_diff_q`` is at most w - j. A candidate reaches the compare stage 22
cycles after it is issued. Every acceptance count reads ``cand_accept``, which
the top-level testbench forces for one cycle to obtain a second acceptance.
The first accepted position of a job and a count saturating at two are kept in
the job table.

Bubbles
^^^^^^^

The feed issues one candidate per cycle except in a setup cycle, in which it
computes P for a new outer set, and when the candidate needs F and the FIFO is
empty. Setups fall at the start of each turn and each weight, at each new first
index of weight 2, and at weight 3 at each new first index and where the second
index enters a new block. F is needed only in sets of at least 128 candidates,
so pipeline A stays ahead of the feed and the FIFO runs empty only in the first
sets of a turn, for at most the pipeline latency. A single job sees no such
stall.

======  =============  ============  ==============  =======================
w       Candidates     Setups        Engine cycles   CMD to result, unit
======  =============  ============  ==============  =======================
1       513            2             515             724 (measured)
2       131,329        513           131,842         132,042 (measured)
3       22,370,049     1,788         22,371,837      22,372,038 (measured)
======  =============  ============  ==============  =======================

The last column was measured in the unit testbench (``make test-search`` for
weights 1 and 2, ``make search-w3`` for weight 3) with a raw read returning
about 135 cycles after the request, and includes the prologue (about 30
cycles), the drain of the last candidates (22 cycles) and the write-back's
grant. At the top level ``make search-w3-top`` measures 22,372,074
cycles from the CMD write of a weight-3 job to its result. There the raw read
takes about 140 cycles, so a weight-2 job is expected to end about 132,100
cycles after its CMD write, and ``top_search_w2_time`` in ``make test`` checks
it against the target of 135,000.

Turns
^^^^^

``smie_search_ctrl`` picks a waiting job round robin, reads the keys when the
key store does not block the copy, computes T through pipeline A, then the four
unflipped blocks, and runs the feed. The walk of pipeline A starts once T is
known. A turn counts 4,096 issued candidates. At its end the engine stops only
when another job waits. It then drains pipeline B, the final pipeline and the
compare stage, stores the position of the next candidate in the job table, and
clears the keys, pipeline A and the FIFO. A job resumes at the stored position,
with a new prologue and a setup, and pipeline A restarts its walk at the outer
set of that position. A switch costs about 50 cycles.

Jobs and the stale watch
^^^^^^^^^^^^^^^^^^^^^^^^

===============  ================================================================
Job state        Leaves on
===============  ================================================================
Raw request      Request register loaded (waits while the domain's last
                 corrected line is unread)
Raw wait         Line (NONE on a downstream error), refusal (STALE)
Search           End of the search: NONE, AMBIGUOUS, or write-back request
Write-back req   Request register loaded
Write-back wait  Grant (FIXED), refusal (STALE)
Done             Result sent, one page per cycle, lowest page first
===============  ================================================================

The watch of a job starts at its raw read's grant and keeps its slot and line.
It sees a grant of OP_WRITE, OP_INIT or OP_WBACK to the line (other than the
job's own write-back), a passing OP_PWRITE MAC output with ``merged`` clear for
the line, and the hold or closing flag of the slot. The first event ends the job
at once with STALE, except while its write-back is in flight. Then the event
sets the job's level of ``search_optable_job_stale`` until the write-back's
grant or refusal, and that answer decides the result. The closing flag of the
job's slot ends the job also before the raw read's grant. The search and the
arbiter see the closing and hold flags in the same cycle. The job's level
follows one cycle later, and a write-back refused for its slot state leaves the
op table at least three cycles after the a2 check, so the level is set before
the refusal reaches the job. Events of the maintenance source are taken as the
job's own only when their kind, domain and epoch match an operation of the job
in flight and the job is in the state that waits for them.

The line store holds the raw line and stored tag of each domain in flops (4,096
and 512 bits). On a single acceptance the accepted mask is XORed into the stored
line, and the write path reads the corrected line from there, registered, when
the write-back's write tag leaves the write-tag queue. A new job of the domain
waits for that read before its raw read is requested, because its raw line would
otherwise overwrite the corrected line. The wait starts at the write-back's
grant. The write tag enters the write-tag queue 11 cycles later, behind at most
31 write tags, and leaves it when the three-entry output stage ahead of the MAC
input has room. The write-tag credits cover the queue and that stage, so at most
31 write tags are ahead of it, and it and each of them enter the MAC within 2
input cycles without a merge or a key-write block. The write tags ahead and
the partial writes not yet merged all hold write-queue credits, so together
they number at most 63, and a merge takes at most two input cycles with its
buffer read. The wait therefore ends within 12 + 2 x 32 + 2 x 32 = 140 cycles
of the grant, plus two cycles for each merge of a partial write granted after
the write-back that enters the MAC ahead of the write tag and the cycles in
which key writes block the MAC input meanwhile (up to 5 for each key write). A second line store (4,096 flops) would remove the
wait and is not built, because the wait follows only a FIXED result and delays
no key, record or result of another job. A reset drops every job and clears all
control state.

Epochs
^^^^^^

A job takes a 2-bit epoch when its command is accepted, the lowest one without a
raw read of the domain in flight, and its requests carry ``{epoch, domain}`` in
``trk`` (``TRK_W`` is 5, ``DOMAIN_W`` 3). A raw read in flight when its job ends
stays tracked by domain and epoch (``raw_fly_q``) until the op table refuses it
or its line leaves the MAC pipeline. Its completion in the op table, when the
MAC takes the line, is too early, because a new job could take the epoch and
then load the old line. A raw read of an ended job therefore never loads the
line store and is never taken for an event of the current job, and a new job
does not wait for it.

A domain has at most two raw reads of ended jobs in flight. A release from the
host page can leave one, and the host page runs one command at a time, which
completes only after that read is answered. A job that goes stale after its raw
line has entered the MAC pipeline leaves one for at most 21 cycles, and the
next job's raw read cannot have been answered by then. A release or key load
from the domain's own page leaves the page busy until its raw read is answered,
so no new job starts meanwhile. At most three of the four epochs are therefore
busy when a command is accepted, and a raw read never waits for an earlier
job's raw read. A job cannot end with its write-back in flight, because the
write-back wait ends only at the write-back's grant or refusal, so write-backs
need no epoch of their own.

Credits and reservations
------------------------

Each consumer of the MAC output has room reserved before the operation is
granted, which is why the pipeline needs no stall.

.. list-table::
   :header-rows: 1
   :widths: 24 10 30 36

   * - Resource
     - Size
     - Taken
     - Returned
   * - Op table entry
     - 256
     - At merge
     - At completion
   * - AR queue credit
     - 32
     - At pick of OP_READ, OP_PWRITE, OP_SCRUB, OP_RAW
     - When the AR leaves the queue
   * - Write-tag queue credit
     - 32
     - At pick of OP_WRITE, OP_INIT, OP_WBACK
     - When the head enters the MAC
   * - Write queue credit
     - 64
     - At pick of OP_WRITE, OP_PWRITE, OP_INIT, OP_WBACK
     - When the line leaves the queue for AW and W, or when a partial write
       fails (up to two per cycle)
   * - Downstream read limit
     - 128
     - At AR issue
     - At the R handshake
   * - Downstream write limit
     - 64
     - When the line enters the AW and W queues
     - At B
   * - Read response entry
     - 128
     - With the read tracker at AR
     - With the tracker at the upstream R handshake
   * - Write data entry
     - 64
     - With the write tracker at AW
     - With the tracker at the upstream B handshake
   * - Slot cap ``max_rd``
     - per slot
     - At normal pick of an upstream OP_READ
     - At the upstream R handshake
   * - Slot cap ``max_wr``
     - per slot
     - At normal pick of an upstream OP_WRITE or OP_PWRITE
     - At the upstream B handshake
   * - MAC-slot meter
     - cap 2
     - Cost at normal pick
     - One token per cycle

An AR or write-tag credit is taken at the edge after the pick and comes back
about 17 cycles later when nothing waits: 13 cycles to the queue, the pop, and
the registered return. 32 credits therefore carry one pick per cycle of a
single class with about 15 cycles to spare for waits at the queue head. A
write-tag head waits for room in the three-entry output queue to the MAC, whose
write-tag input comes after merges and takes turns with returned lines, and a
head that reads the write data buffer (OP_WRITE) also waits in a cycle in which
a verified partial write reads the buffer for its merge. While returned lines
wait, the write tags still take every other input cycle, so the write-tag
credits come back during a run of reads. Init lines and write-backs do not
read the buffer.

A partial write holds its write-queue credit through its read, and no
downstream write credit, so partial writes waiting on the memory do not block
other ports' writes. Full writes need about 58 of the 64 downstream write
credits at 0.475 writes per cycle with a 120-cycle memory.

RAMs
----

Arrays of 4,096 bits or fewer are flops, and so are the op table and arbiter
arrays that are compared in every cycle or written more than once per cycle
(see `Ready lists`_). Other larger arrays sit behind ``smie_ram_1p`` and
``smie_ram_1r1w``, which map to the ASAP7 macros below in layout and carry
behavioural models for simulation.

.. list-table::
   :header-rows: 1
   :widths: 30 16 8 46

   * - RAM
     - Size
     - Ports
     - Macro
   * - Key copy (tweak, MAC, search)
     - 64 x 256
     - 1RW
     - ``fakeram7_64x256``, three copies (two without the search)
   * - Tweak RAM, T and context
     - 256 x 198
     - 1R1W
     - ``fakeregfile_128x64`` x 8
   * - Write data buffer
     - 64 x 576
     - 1R1W
     - ``fakeregfile_64x64`` x 9
   * - Merge queue
     - 32 x 526
     - 1R1W
     - ``fakeregfile_64x64`` x 9, half of each used
   * - Downstream write queue, line, tag and context
     - 64 x 646
     - 1R1W
     - ``fakeregfile_64x64`` x 11
   * - Downstream write context
     - 256 x 46
     - 1R1W
     - ``fakeregfile_128x64`` x 2
   * - Read response buffer, one bank per port pair
     - 2 x 64 x 512
     - 1R1W
     - ``fakeregfile_64x64`` x 8 per bank
   * - Fault queues, one bank per filing port
     - 2 x 128 x 50
     - 1R1W
     - ``fakeregfile_128x64`` x 2

The platform's Liberty and LEF views do not define what a ``fakeregfile`` read
returns when it addresses the word written in the same cycle. The macro has
separate ``wclk`` and ``rclk`` pins. Its only arc to ``rdata_out`` starts at
``rclk``. No arc leads from ``wclk``, ``wen_in`` or ``wdata_in`` to
``rdata_out``, and no check relates the two clocks. The ``memory_read`` and
``memory_write`` groups name only the address bus of each port, and the LEF
gives pin shapes only. The Verilog model that the platform ships under the same
name has the pins of a one-port RAM (``addr_in``, ``we_in``), so it does not
describe this macro either. ``fakeram7_64x256`` has one port, so a read and a
write never share a cycle. Its arc from ``clk`` to ``rd_out`` does not depend
on ``we_in``, so the output after a write or an idle cycle is not defined, and
the wrapper holds the last word read.

No unit relies on the answer. The two queues built on ``smie_ram_1r1w`` in the
write path read only entries counted in an earlier cycle, and the tweak RAM,
write buffer, read response banks, write context and fault queues read an
entry only in a cycle after the one that wrote it. The behavioural model returns
the old word. The bound checker ``smie_ram_1r1w_chk`` asserts on every instance
that no cycle out of reset reads the address it writes, and no top-level test of
either build has tripped it.

Synthesis
---------

``make synth`` synthesizes the full-size default build at 2,500 ps with the
OpenROAD flow on ASAP7 and times it as one design. Every unit instantiated by
``smie_top`` is synthesized alone from ``syn/config.mk``, up to ``SYN_JOBS``
at a time. The four ingress ports are synthesized once each because they differ
in ``PORT``. The top level is then synthesized with every unit left as a black
box, which leaves the reset synchronizer and the wiring between units.
``syn/stitch.py`` joins the glue netlist and the unit netlists into one
hierarchical netlist, which the flow loads and times with
``syn/constraint.sdc`` at the slow corner on data pins. ``syn/check.tcl``
reports the cell count, area, slack at both corners and the worst path into
each unit instance.

Every unit is synthesized and laid out alone with the port budgets of
``syn/constraint.sdc``, counted from the clock at one register of the unit.

==========  ===============  ===============
Port        Maximum delay    Minimum delay
==========  ===============  ===============
Input       500 ps           50 ps
Output      500 ps           -50 ps
==========  ===============  ===============

An input is assumed to change no earlier than 50 ps after the clock, and the
negative minimum output delay makes every unit hold each output until 50 ps
after the clock. A path from a register of one unit into a register or RAM of
the next therefore meets hold when both units meet their own and the clock
reaches both at the same time.

A unit is optimized only within its own boundary, so logic is not moved or
shared across units, and a constant at a unit input is not propagated into
it. A flat run of the whole design was stopped after two hours in ABC
technology mapping, while the unit runs finish side by side.

Build options
-------------

``SMIE_HAS_SEARCH`` and ``SMIE_HAS_SCRUB`` are parameters of ``smie_top``.
Without the search there is no ``smie_search`` and no search key copy. Without
the scrubber there is no ``smie_scrub``. The effect at the registers is given in
``doc/interface.rst``. CI lints and tests the default build and the minimal
build with both set to 0.

Sizes
-----

The sizes of the op table and the arbiter are constants of ``smie_pkg``, each
set from a macro whose default is the size of the shipped design. Every width
and count that follows from them is derived in the packages, so a build with
the defaults is the design described here. Other values serve unit builds of
the op table and the arbiter only (the formal proof of the op table and a
layout trial at reduced size). The other units are written for the defaults.

.. list-table::
   :header-rows: 1
   :widths: 20 10 40 30

   * - Macro
     - Default
     - Constants
     - Rule
   * - ``SMIE_NUM_PORTS``
     - 4
     - ``NUM_PORTS``, ``PORT_W``, ``NUM_SRCS`` = ``NUM_PORTS`` + 1,
       ``SRC_W``, ``SRC_MAINT`` = ``NUM_PORTS``
     - At least 1
   * - ``SMIE_ADDR_W``
     - 40
     - ``ADDR_W``, ``LINE_W`` = ``ADDR_W`` - 6
     - More than 6
   * - ``SMIE_NUM_SLOTS``
     - 64
     - ``NUM_SLOTS``, ``SLOT_W``, ``NUM_GROUPS`` = ``NUM_SLOTS`` / 8
     - Power of two, at least 16 for the arbiter
   * - ``SMIE_NUM_OPS``
     - 256
     - ``NUM_OPS``, ``OP_W``, ``LIST_COUNT_W`` = ``OP_W`` + 1
     - Power of two

The list table follows from the sources and slots: ``CLASS_LISTS`` =
``NUM_SRCS`` x ``NUM_SLOTS`` lists per class, ``NUM_LISTS`` = 3 x
``CLASS_LISTS`` + ``NUM_SLOTS`` + ``NUM_SRCS`` and ``LIST_INDEX_W`` =
``$clog2(NUM_LISTS)`` (320, 1,029 and 11 by default). A list index places
{source, slot} after the class base, which is why the slot count must be a
power of two. An arbiter group holds eight slots. A table with fewer than eight
slots is one group, which only a build without the arbiter can use.
``smie_optable`` and ``smie_arb`` stop elaboration with an error when their
rules are not met. A reduced build is selected with the defines alone, for
example ``-DSMIE_NUM_OPS=64 -DSMIE_NUM_SLOTS=16`` for slang or Verilator and
``VERILOG_DEFINES`` in the layout flow.

Progress
--------

No wait in the engine can form a cycle, and each request is answered once.
The argument orders live operations by merge order.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Wait
     - Waits for
   * - Merge of an arrival
     - A free entry, freed by completions of merged operations
   * - Hazard link
     - Completion of an older same-line entry
   * - ID link
     - Grant of an older entry with the same source, channel and ID
   * - Ready list order
     - Grant of the entries queued ahead in the same list, which are ready and
       wait only for the resources of a pick
   * - Refusal pick
     - The two links above, the turn of its slot (or of its source's refusal
       list) in the slot and group choices of its source, and the turn of its
       source in the a2 deficit round robin
   * - Normal pick
     - Hold, cap, credits, meter, tweak block and the turn of its source
   * - Granted operation
     - Downstream responses and the MAC, which does not stall
   * - Upstream response
     - Older same-ID responses of the port, the release pick of the port, which
       is bounded (see `Read verifier`_), and the master's READY
   * - Key load or release drain
     - Granted operations of the slot passing their last key use
   * - Release completion
     - Entries of the slot merged before the release, and the init lines, scrub
       reads, raw reads and write-backs of the slot issued before the release
       took effect, wherever they wait

The link waits point only to older entries, and a ready list holds only entries
without links. The resources of a normal pick are held only by granted
operations, and a granted operation needs no further grant to finish. The MAC
input serves merges first, and returned lines and write tags offered together
take turns. Merges come one for each verified partial write, and a returned line
or write tag at its head enters within two input cycles without a merge or a
key-write block, so none of them waits without bound. A granted read's response
waits for older same-ID reads of its port, which the ID link has granted before
it, so the same-ID rule serves progress as well as latency. The release pick of
the port serves refusals after every verified line and in turn by tracker, so a
flood of refusals does not delay a verified response, and every refusal is
released in bounded time. A hold blocks only ungranted operations of its slot
and ends when the granted ones have passed their last key use. A release turns
each ungranted operation of its slot into a refusal. Upstream operations merged
after it carry the refused mark and are not counted, so a master that keeps
naming the slot cannot stall it. The maintenance operations of the slot are
counted until they complete, but no client issues one for a closing slot. The
initializer stops its job, the scrubber drops the region, the search ends the
job, and the register block rejects CORRECT and INIT_RANGE on a slot that is not
usable. Their number therefore only falls. Each of them is taken by the source
within three turns, merges once an entry is free, and then waits only for its
same-line predecessors and its refusal pick, none of which waits on the release.
Same-line requests of other slots can lengthen the release in this way.

Refusals and normal picks share one deficit round robin in a2, in which each
refusal is charged one slot to its source. A requester with an eligible
candidate is therefore picked within one round of the five requesters, and a
flood of refusals from one source takes only that source's share. Within a
source the a0 and a1 pointers advance at every offer and refusals share the
slot and group tiers with normal candidates, so every list of the source with a
refusal or normal candidate is offered within a bounded number of cycles. A
refusal candidate of a released slot is thus picked in bounded time even while
another master keeps its own refusal list full, and the release completes. The
bound follows the slot quanta of the source, because a released slot takes its
turns among the other slots of its source. A released slot of quantum 1 beside
a busy slot of quantum 255 of the same source is refused about once in 256
picks of the source, so a release of a slot with many queued requests can take
tens of thousands of cycles.

The oldest live operation therefore waits for nothing but resources held by
granted operations, which finish without further grants, and it is granted or
refused and completes. By induction all operations complete. The read of a
partial write takes no entry, and the write cannot wait on itself. A write
arrives only with all its data, and a master that holds back W data behind a
read's response blocks only its later writes. The argument assumes that the
memory answers all requests and that the masters accept R and B responses
eventually.
