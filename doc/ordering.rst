Same-line ordering protocol models
==================================

The op table orders every operation on a line behind the operations that arrived before it on the same
line. Reads, full writes, partial writes, correction raw reads and write-backs all take an entry and all
wait for their hazard predecessor, the youngest live entry with the same line at merge. A partial write's
own read takes no entry. Grants are further ordered by the per-source per-slot queues and by the same-ID
rule, and the key store interleaves key loads and slot releases with the traffic. This protocol is
checked with two Murphi models before the op table RTL is written. Both are explicit-state models, run
with rumur, at the smallest sizes at which requests collide.

``make model`` runs ``model/run_models.sh``. The script installs the Debian package ``rumur`` when the
command is missing, generates the verifier of every scenario, compiles it with ``cc -O2 -mcx16`` and runs
it with a limit of five minutes. Any error, deadlock, liveness violation, time-out or output that the
script cannot parse fails the target. The target is not part of CI.

Message model
-------------

``model/smie_messages.m`` treats every unit as an agent that exchanges messages. Each step of the model
is one message or one decision: an arrival, a grant or refusal, the MAC tag of a write, a downstream R, a
downstream B, an upstream answer, a step of a key-store command, a step of the correction job or a bit
flip. Every handler checks that the operation is in a state that expects the message, and a message
that is not expected is an error.

The model contains:

* Two ports and a maintenance source. Port 0 issues two requests and port 1 one. Each request is a
  read, a full write or a partial write, on any of two lines and two slots, with one AXI ID, so any two
  requests of a port on the same channel are same-ID requests.
* Merge in arrival order, the hazard link to the youngest live same-line entry, and the per-source
  per-slot queues. A head is ready when its hazard predecessor has completed and no older same-source,
  same-channel, same-ID request is ungranted.
* Grants and refusals. A ready head whose slot is unbound, keyless, closing or whose refuse mark is
  set is refused at once, and a refusal still waits for the head to be ready. A normal grant needs the
  slot without hold, takes the slot generation and counts one key user.
* The partial write's own read, which leaves its entry in place and goes downstream directly. A
  verified old line is merged and tagged as a write, a failed one is answered with SLVERR and nothing
  is written.
* A downstream that answers outstanding reads and writes in any order. The memory keeps for each
  line the merge number of its last writer, the slot and generation of its tag and a flip flag.
* Per-ID upstream answers, taken by the master in any order the ingress allows.
* The key load (hold, wait for a key use count of zero, new generation) and the slot release (close,
  wait for the key users, zeroize, wait until no unmarked entry of the slot is live, free). A read
  stops using its key at its upstream R handshake, a write at its MAC tag, a partial write at its
  merged tag or at its failed verify, and a raw read at its MAC output.
* The correction job on slot 0: raw read, search (fixed or none, chosen freely), write-back, and the
  stale watch described below.

The model runs in three scenarios, chosen by the constant ``SCENARIO``.

=========  ==============================================================================
Scenario   Content
=========  ==============================================================================
1          Both slots bound to different domains with keys, one key load of either slot
2          Slot 0 bound, slot 1 free. Release of slot 0, bind to the other domain, key load
3          One slot, one request per port, a correction job, one bit flip, and one key load
           or one release of the slot
=========  ==============================================================================

Pipeline model
--------------

``model/smie_optable_pipe.m`` follows the op table cycle by cycle. A cycle is three rule steps: the
arrival with the wake-stage choice, the arbiter pick with the completions, and the clock edge, which
also carries the last key use of at most one operation and the start of a command. The clock edge
computes the next state from the registered state of the cycle. The tables and stages are those of
``doc/design.rst``:

* Two-stage merge. Stage 0 allocates the lowest free entry and compares the line and the ID group
  against the table. Stage 1 writes the entry, its hazard and ID links, its refuse mark and its list,
  and appends it on lane M when it has no link.
* Entries with a valid bit, a state (parked, pending, waking, queued, granted), a free vector, a tail
  bit per line and an ID tail bit per ID group, so that no search for the youngest entry is needed.
* Ready lists threaded through the entries (head, tail, next), one per source, slot and class (read,
  write, partial write), and the refusal list.
* The wake stages. w0 takes one pending entry per cycle in an order the model leaves free, w1 carries
  it, and w2 appends it on lane W ahead of lane M.
* An ID link released at the predecessor's append when both go to the same list, and at its pick
  otherwise.
* The arbiter's count of every list, raised at the edge of an append and lowered at the edge of its
  own pick. The arbiter picks any list with a nonzero count, refusals first (refusal list, lists of
  an unusable slot), and a normal pick only when the slot has no hold.
* The registered pick, grant stage g0 (head, or the second entry behind the pop in g1, granted mark,
  ID wake), grant stage g1 (head advance), and the registered grant output, in the cycle of which the
  tweak pipeline reads the key.
* Up to four completions per cycle: read completion, write completion, write-path completion of a
  failed partial write, and the completion of a refused entry in its refusal output cycle.
* The key-use count, raised by the pick in g0 and lowered by the last key use, the key load and the
  release of slot 0 with the registered live query, and a rebind with a new key.

Stage 0 forwards three events of its own cycle, because it reads the registered table:

=================  ================================================================================
Forward            Rule
=================  ================================================================================
Stage 1            An arrival in stage 1 with the same line, or the same ID group, is the predecessor
Completion         An entry completing in this cycle is no hazard predecessor
Pick               An entry popped by g0 in this cycle is no ID predecessor
=================  ================================================================================

Stage 1 in turn sets no hazard link whose predecessor completes in its cycle, no ID link whose
predecessor is popped in its cycle, and no ID link to a same-list predecessor that is already queued
or is appended on lane W in its cycle. Grant stage g0 takes ``next`` of the entry in g1 when both
stages hold the same list. An append to a list whose only entry g1 pops in the same cycle leaves the
new entry as head and tail.

Two scenarios run, with two sources (two arrivals and one), two slots, two lines and two entries, so the
third arrival waits for a free entry and every pair of requests can meet on a line, an ID group or a
list. Scenario 1 loads the key of slot 0 once and draws reads, full writes and partial writes.
Scenario 2 releases slot 0 and rebinds it with a new key, and draws reads and full writes.

Checks
------

The same properties are checked in both models where they apply.

==============================  ============================================================================
Property                        Check
==============================  ============================================================================
Ownership                       Every key use (tweak at grant, MAC tag, MAC verify, last use) is under the
                                slot generation and binding that the operation took at its grant. An
                                operation merged while its slot was bound and open is granted only under that
                                binding. An operation merged while its slot was closing is never granted with
                                a key. A slot is freed only when no operation of its binding is live
Data                            A line is read only after every older same-line operation completed, and it
                                never holds a younger write. Writes reach memory in arrival order. A
                                write-back never overwrites a write newer than its raw read
Order                           Same-line operations are granted and complete in arrival order. Same-ID
                                requests are granted in arrival order, and their answers leave in arrival
                                order
Progress                        From every state, a state is reachable in which every request has been
                                answered exactly once and every command has ended (liveness). A state without
                                any enabled rule other than the final one is a deadlock
Key use count                   The count of each slot equals the operations holding a key use
Tables (pipeline model)         No entry is both free and valid. The head and tail of a busy list are valid
                                entries of that list. The arbiter count of a list plus a pick of it in flight
                                equals its queued entries. A parked entry has a link. Only a ready entry is
                                appended. A pick finds a queued entry of its list. An ID successor parked on
                                an append is never released by a pick. Every completion finds a granted
                                entry outside the grant stages, so every entry completes exactly once
==============================  ============================================================================

Decisions
---------

The models fix the following points, which the plan leaves open.

* A read stops using its key at its upstream R handshake, so the key load and the release wait for it.
  This is deadlock-free only because of the same-ID grant rule: a granted read can wait only for older
  same-ID reads, and those are granted already. The rule therefore serves progress as well as latency.
* The key store reads the key-use count no earlier than the second cycle in which hold (or closing)
  is high. The count is raised by the registered pick, so a pick made in the last cycle before the
  arbiter sees hold reaches the count one cycle after hold is seen.
* The refuse mark is set in merge stage 1 from the closing bit. In the pipeline it is needed for
  safety, because the registered live query can miss an entry that is still in the merge stages when
  the release frees the slot (case P6). In the message model, whose live query is exact, the release
  is safe without the mark, and the mark only keeps a steady stream of new operations from holding the
  release off.
* An operation that merged while its slot was free, after a release had ended, carries no mark. It is
  refused when the slot is still free at its grant, and it is served under the binding in force at its
  grant otherwise. The hardware cannot tell such a request from one issued after the bind.
* The stale watch runs from the raw read's grant to the write-back's grant. It is set by the grant of a
  full write to the line, by a partial write to the line whose old line verified, by a key load of the
  slot and by a release of the slot. A refused operation never sets it. A stale write-back is refused at
  its grant, nothing is written, and the job reports stale. Every write counted by the watch is ahead of
  the write-back in the line's hazard chain, so the flag is final before the write-back can be picked.
* An ID successor of the same list is released at its predecessor's append, because FIFO order in the
  list then keeps the ID order, and one of another list at its predecessor's pick. Merge stage 1 must
  look at the predecessor's state as well as at the events of its cycle, because a ready predecessor
  merged one cycle earlier has already been appended (case P8).
* Grant stage g0 reads the head of a list from the registered head table unless g1 pops the same list
  in its cycle, and then takes the popped entry's ``next`` (case P7). The arbiter count keeps g0 from
  needing an entry that is not yet linked.
* A release makes a correction job of the slot stale. A job that is searching ends at once, and a
  write-back that merges later is refused.

Left out
--------

The models do not contain weights, caps, credits and the MAC meter (the arbiter may always idle),
read and write trackers, the AXI channels themselves, burst errors, downstream errors, fault queues,
the search itself (its result is chosen freely), the initializer and the scrubber, more than one key
load or release per run (except the release, rebind and key load sequence of scenario 2), and reset.
Arrivals that meet in the same cycle are ordered by the merge before they reach the models. The
message model uses one AXI ID. Scenario 3 of the message model uses one slot and one request per port,
and the pipeline model uses two entries and three arrivals, because larger sizes run past five minutes.
Scenario 2 of the pipeline model leaves out partial writes for the same reason.

The pipeline model leaves out the arbiter tree, whose top stage checks every candidate exactly against
the counts and slot state that the model's arbiter reads directly, and the write-back register and its
stale bit. With two entries no cycle has more than two completions, so the case of four completions,
a pick and a merge in one cycle rests on the argument in ``doc/design.rst`` and on the directed tests.
The message model keeps one queue per source and slot in arrival order, which is a stricter order than
the ready lists, so its results still hold for the orders it explores.

Results
-------

rumur 2025.02.02, eight threads, on a shared machine. Times include the liveness check.

======================  ========  ==========  ==========  =======  ======
Model                   Scenario  States      Rules       Seconds  Result
======================  ========  ==========  ==========  =======  ======
``smie_messages``       1         678,156     2,209,449   24       Pass
``smie_messages``       2         574,219     1,848,819   18       Pass
``smie_messages``       3         1,161,012   3,953,852   43       Pass
``smie_optable_pipe``   1         3,631,604   6,194,016   244      Pass
``smie_optable_pipe``   2         2,534,626   3,927,627   138      Pass
======================  ========  ==========  ==========  =======  ======

The message model rows are from the run before the ready lists, which do not change that model. The
pipeline model rows are from the ready-list model, run with ``cc -O2 -mcx16`` on a machine loaded to
about twice its core count. Scenario 1 is the closest to the five-minute limit.

Counterexamples and directed tests
----------------------------------

Both models pass with the rules of the design. Each rule that the models depend on was then removed on
its own, and the counterexample that the checker produced became a directed test. Cases P1 to P6 come
from the pipeline model before the ready lists, and P7 and P8 from the ready-list model (scenario 1). The stimulus gives
the order of events at the ports. The expected outcome is that of the full design.

.. list-table::
   :header-rows: 1
   :widths: 6 16 30 26 22

   * - Case
     - Rule removed
     - Counterexample
     - Directed test
     - Expected outcome
   * - M1
     - Same-ID grant rule (message model, scenario 1)
     - Port 1 reads line X on slot 0. Port 0 reads line X on slot 1 with ID 5, then line Y on slot 0
       with ID 5. The line Y read is granted and verified, and waits for the ID 5 answer of the line X
       read. A key load of slot 0 holds the port 1 read and waits for the line Y read's R handshake.
       Deadlock
     - The same three reads, with the key load of slot 0 issued after the third read is accepted and
       before the port 1 read is granted (long downstream latency on line X)
     - The key load completes. All three reads return OKAY, and the two ID 5 reads return in order
   * - M2
     - Hazard wait (message model, scenario 1)
     - A read is granted while an older same-line write is still live and reads the old line
     - Full write to line X followed by a read of X on another port, with the write's B delayed
     - The read returns the written data
   * - M3
     - Key-load drain (message model, scenario 1)
     - A read is granted under generation 1, the key load bumps slot 0 to generation 2, and the read is
       verified under the new key
     - Key load of a slot with reads and writes of the slot in flight on every port
     - Every operation granted before the load is tagged or verified under the old key and returns
       OKAY. The load completes after the last of them
   * - M4
     - Release waits for the live entries (message model, scenario 2)
     - A read of slot 0 is still queued when the release frees the slot
     - Release of a slot with a read of the slot queued behind a same-line operation of another slot,
       then bind to another domain and key load
     - The release ends only after the queued read is answered with SLVERR. Nothing is granted under
       the new binding for the old queue
   * - M5
     - Stale watch on full writes (message model, scenario 3)
     - ``correct`` on line X. After the raw read, a full write to X is granted and written. The search
       reports a fix, and the write-back overwrites the newer data
     - ``correct`` on line X with one flipped bit, and a full write to X issued after the raw read is
       granted and before the search ends
     - The job reports stale, no write-back is made, and X holds the written data
   * - M6
     - Stale watch on partial writes (message model, scenario 3)
     - As M5 with a partial write to X whose old line verifies
     - As M5 with a partial write to X whose old line is intact. A second test flips a bit of X first,
       so that the partial write fails its verify
     - The first test reports stale and X holds the merged line. In the second, the partial write is
       answered with SLVERR, nothing is written, and the job reports fixed
   * - P1
     - Stage 1 forwarding of the hazard link (pipeline model, scenario 1)
     - A write to line X merges, and a read of X merges in the next cycle. Stage 0 of the read does not
       see the write, which is still in stage 1, so the read has no hazard link and is granted first
     - A write on port 0 and a read on port 1 of the same line accepted in the same cycle, so that they
       merge in consecutive cycles (the lower port merges first). Repeat with the ports swapped, and with
       a write after a write
     - The read that merges after the write waits for the write's B and returns the written data. With
       the ports swapped the read merges first and returns the old data
   * - P2
     - Stage 0 completion forwarding (pipeline model, scenario 1)
     - A write of line X completes in the cycle in which a partial write of X is in stage 0. The partial
       write links to the freed entry. A later read of X takes that entry and links behind the partial
       write, so the two wait for each other
     - A same-line arrival swept from two cycles before to two cycles after the B of the line's only
       live write, followed by a third same-line request
     - Every request completes in arrival order and no port hangs
   * - P3
     - Stage 0 pick forwarding of the ID link (pipeline model, scenario 1)
     - A partial write with ID 5 is popped by the grant stage in the cycle in which the next ID 5 write
       of the port is in stage 0. The new write links to an entry that is already granted and is never
       woken
     - Two same-ID writes of one port to different lines, the second accepted in each cycle of a window
       around the grant of the first
     - Both writes are granted and answered in order
   * - P4
     - One-cycle drain wait (pipeline model, scenario 1)
     - Hold of slot 0 rises in the cycle the arbiter picks a write of slot 0. The key store reads a key
       use count of zero in the next cycle and bumps the generation while the write is in the grant
       stage, so the tweak pipeline reads the new key for an operation of the old generation
     - Key load of slot 0 with its command write swept across the cycles around a pick of a slot 0
       write
     - No generation mismatch is asserted. The write is tagged under the old key and a later read
       under the new key reports a tag mismatch only for lines written before the load
   * - P5
     - Head-ready clear after a pick (pipeline model, scenario 1)
     - A queue with one entry is picked in two consecutive cycles, and the second pick finds the queue
       empty
     - One read alone in its queue and an arbiter with no other ready head
     - Exactly one grant and one R
   * - P6
     - Refuse mark (pipeline model, scenario 2)
     - A write of slot 0 merges after closing has risen. While it is in merge stage 1, the registered
       live query shows no live entry of the slot, so the slot is freed and rebound, and the write is
       granted under the new key
     - Release of a slot with a write of the slot accepted in each cycle of a window around the start
       of the release, then bind to another domain and key load
     - Every write accepted after closing rose is answered with SLVERR, also after the rebind, and
       nothing is written under the new key
   * - P7
     - Second-entry forward in g0 (pipeline model, scenario 1)
     - Two full writes of port 0 with one ID, to two lines of slot 1, are both queued in the Write list.
       The arbiter picks the list in two consecutive cycles, and the second g0 reads the head that g1
       has not yet advanced, so the first write is popped twice
     - Same-ID and distinct-ID full writes of one port to one slot and distinct lines, offered back to
       back so that the Write list holds several entries, with an arbiter free of other work
     - One grant per write, one B each, in ID order, and the list is granted in consecutive cycles
   * - P8
     - Stage 1 check of a same-list predecessor already queued (pipeline model, scenario 1)
     - Two reads of port 0 with one ID, to two lines of slot 0, merge in consecutive cycles. The first is
       ready and appended in its stage 1. The second links to it as a same-list ID successor in stage 0
       and waits for an append that has already happened, so it is never queued
     - A burst of same-ID reads of one port and slot to distinct lines, accepted in consecutive cycles,
       and the same burst with a one-cycle gap
     - Every read is granted and answered in order and no port hangs
