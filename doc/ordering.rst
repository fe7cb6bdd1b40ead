Same-line ordering protocol models
==================================

The op table orders every operation on a line behind the operations that arrived before it on the same
line. Reads, full writes, partial writes, correction raw reads and write-backs all take an entry and all
wait for their hazard predecessor, the youngest live entry with the same line at merge. A partial write's
own read takes no entry. Grants are further ordered by the ready lists and by the same-ID rule, and the
key store interleaves key loads and slot releases with the traffic. This protocol is checked with two
Murphi models. Both are explicit-state models, run with rumur, at the smallest sizes at which requests
collide.

``make model`` runs ``model/run_models.sh``. The script installs the Debian package ``rumur`` when the
command is missing, generates the verifier of every run with two threads (``MODEL_THREADS`` sets
another count), compiles it with ``cc -O2 -mcx16`` and runs it with a limit of five minutes. A missing
tool, a generation or compile error, any error, deadlock or liveness violation, a time-out and output
that the script cannot parse each fail the target. The target is not part of CI. Further
arguments of the script replace its list of runs, each written as ``model:scenario`` followed by
``:CONSTANT=value`` for every constant set apart from the model's value, for example
``model/run_models.sh build/model smie_messages:1:PICK_COUNT=false``. The rule-removal runs below are
made this way.

Message model
-------------

``model/smie_messages.m`` treats every unit as an agent that exchanges messages. Each step of the model
is one message or one decision: an arrival, a wake, an arbiter pick, a grant or refusal, the MAC tag
of a write, a downstream R, a downstream B, an upstream answer, a step of a key-store command or a step
of a correction job. Every handler checks that the operation is in a state that expects the message,
and a message that is not expected is an error.

The model contains:

* Up to two ports and the maintenance source. Each request is a read, a full write or a partial write,
  on any of two lines and two slots, with one AXI ID, so any two requests of a port on the same channel
  are same-ID requests.
* Merge in arrival order with the hazard link to the youngest live same-line entry and the ID link to
  the youngest ungranted entry of the same source, channel and ID. An entry with a link is parked. A
  same-list ID predecessor that is already queued sets no link, a parked one sets a link released at
  its append, and a predecessor in another list sets a link released at its grant.
* Wake. A parked entry whose links have cleared is appended to its list at any later step and in any
  order, which stands for the pending bit and the wake stages.
* The ready lists as FIFO lists: one per source, slot and class (read, write, partial), one write-back
  list per slot and one refusal list per source, which takes the source's entries with the refuse
  mark.
* The arbiter counts. A list can be picked while its queued entries outnumber its picks in flight, so
  it can be picked again before the first pick has popped its entry. Scenario 1 allows two picks in
  flight and the others one. A pick is a refusal when the list is a refusal list, its slot is not
  usable, or it is a write-back list whose next write-back is stale. A normal pick needs a usable slot
  without hold and counts one key user at once.
* Grant. The oldest pick pops the head of its list. A refusal completes the entry, and a normal grant
  takes the slot's generation and binding at that step, so a slot change between pick and grant is
  explored.
* The partial write's own read, which leaves its entry in place and goes downstream directly. A
  verified old line is merged and tagged as a write, a failed one is answered with SLVERR and nothing
  is written.
* A downstream that answers outstanding reads and writes in any order. The memory keeps for each
  line the merge number of its last writer and the slot and generation of its tag.
* Per-ID upstream answers, taken by the master in any order the ingress allows.
* The key load (hold, wait for a key use count of zero, new generation) and the slot release (close,
  wait for the key users, zeroize, wait until the release query reports no live entry, free). The query
  counts every unmarked entry of the slot, the maintenance register of ``smie_maint`` and the search's
  own request register. A read stops using its key at its upstream R handshake, a write at its MAC tag,
  a partial write at its merged tag or at its failed verify, and a raw read at its MAC output.
* Correction jobs on slot 0, one per domain as in ``smie_search_jobs``: raw read, search (fixed or
  none, chosen freely), write-back, the stale watch and the flags of operations in flight. The search
  loads one request at a time into its own request register, which feeds the maintenance register,
  which feeds the merge. Each move takes a step of its own.
* The stale mark of a job. It is set by a stale event while the job's watch runs and stays until the
  watch ends, which is at the end of the job or, when its write-back is in flight, at the grant or
  refusal of that write-back. By default the mark refuses only its own job's write-back.

Four constants each remove one rule of the design. The first two restore rules that the RTL had before
the stale mark was given to the job and the release query counted the search's request register.

======================  =======  ====================================================================
Constant                Default  When changed
======================  =======  ====================================================================
``STALE_PER_SLOT``      false    A stale mark refuses every write-back of the job's slot instead of
                                 the write-back of its own job
``LIVE_SEARCH_REG``     true     The release query no longer counts the search's own request
                                 register
``PICK_COUNT``          true     A list can be picked whenever it holds a queued entry
``SAME_LIST_ID_WAIT``   true     A same-list ID successor is appended without waiting for its
                                 predecessor
======================  =======  ====================================================================

The model runs in four scenarios, chosen by the constant ``SCENARIO``.

=========  ==============================================================================
Scenario   Content
=========  ==============================================================================
1          Both slots bound to different domains with keys, port 0 issues two requests and
           port 1 one, one key load of either slot
2          Slot 0 bound, slot 1 free, two and one requests without partial writes. Release
           of slot 0, bind to the other domain, key load
3          One slot, one request per port, a correction job of domain 0 and one key load
4          Slot 0 bound to domain 0 and slot 1 to domain 1, one request on port 0. A
           correction job of domain 0 on slot 0, release of slot 0, bind to domain 1, key
           load and a correction job of domain 1 on slot 0
=========  ==============================================================================

Pipeline model
--------------

``model/smie_optable_pipe.m`` follows the op table cycle by cycle. A cycle is three rule steps: the
arrivals, the wake-stage choice with the arbiter pick, and the clock edge, which also carries the
completions, the last key use of at most one operation and the start of a command. The clock edge
computes the next state from the registered state of the cycle. The tables and stages are those of
``doc/design.rst``:

* Two merge lanes. Lane 0 takes the next arrival in merge order, and lane 1 the arrival after it in
  the same cycle, which has the other source and the other line. The model has two sources and two
  lines, so lane 1 has no other choice.
* Two allocation registers, loaded at the clock edge from the free entries of the registered free
  vector. Only a register that gave its entry away or holds none is loaded, register 0 with the
  lowest free entry and register 1 with the highest. A single free entry goes to register 0 when it
  is loading and to register 1 otherwise. Lane 0 uses register 0 when it holds an entry and register 1
  otherwise, and lane 1 uses register 1 and runs only when both hold an entry. An entry that
  completes can therefore take an arrival two cycles later.
* Two-stage merge with two lanes in each stage. Stage 0 compares each lane against the table and
  both lanes of stage 1 and takes the refuse mark from the closing bit of the slot. Stage 1 writes
  the entries, their hazard and ID links, marks and lists, and appends each entry without a link on
  its lane (M0 or M1).
* Entries with a valid bit, a state (parked, pending, waking, queued, granted), a free vector, a tail
  bit per line and an ID tail bit per ID group, so that no search for the youngest entry is needed.
* Ready lists threaded through the entries (head, tail, next), one per source, slot and class (read,
  write, partial write), and one refusal list per source.
* The wake stages. w0 takes one pending entry per cycle in an order the model leaves free, w1 carries
  it, and w2 appends it on lane W. Within one cycle the lanes append in the order W, M0, M1.
* An ID link released at the predecessor's append when both go to the same list, and at its pick
  otherwise.
* The arbiter's count of every list, raised at the edge of an append and lowered at the edge of its
  own pick. The arbiter picks any list with a nonzero count or idles. A refusal list, or a list of an
  unusable slot, is picked as a refusal, and any other list only when its slot has no hold. Refusals
  have no precedence over normal picks.
* The registered pick, grant stage g0 (head, or the second entry behind the pop in g1, granted mark,
  ID wake), grant stage g1 (head advance), and the registered grant output, in the cycle of which the
  tweak pipeline reads the key.
* Completions from one read return, one write response and one write path per cycle, a partial write
  completing on either of the last two, and the completion of a refused entry in its refusal output
  cycle.
* The key-use count, raised by the pick in g0 and lowered by the last key use, the key load and the
  release of slot 0 with the registered live query, and a rebind with a new key.

Stage 0 forwards three events of its own cycle, because it reads the registered table:

=================  ================================================================================
Forward            Rule
=================  ================================================================================
Stage 1            An arrival in either lane of stage 1 with the same line, or the same ID group, is
                   the predecessor. The two lanes of stage 1 differ in line and source, so at most one
                   matches on each
Completion         An entry completing in this cycle is no hazard predecessor
Pick               An entry popped by g0 in this cycle is no ID predecessor
=================  ================================================================================

The two lanes of one stage are not compared with each other. Stage 1 in turn sets no hazard link whose
predecessor completes in its cycle, no ID link whose predecessor is popped in its cycle, and no ID link
to a same-list predecessor that is already queued or is appended on lane W in its cycle. Grant stage
g0 takes ``next`` of the entry in g1 when both stages hold the same list. An append to a list whose
only entry g1 pops in the same cycle leaves the lane-W entry as head and a merge-lane entry behind it.

Three scenarios run, with two sources (two arrivals and one), two slots and two lines, so every pair of
requests can meet on a line, an ID group or a list.

========  =======  ==================================================================================
Scenario  Entries  Content
========  =======  ==================================================================================
1         2        Key load of slot 0. Reads, full writes and partial writes. The third arrival waits
                   for a free entry
2         2        Release of slot 0, then a rebind with a new key. Reads and full writes
3         3        No command. Reads and full writes. An arrival on either lane of stage 0 can meet
                   an arrival on the other lane of stage 1
========  =======  ==================================================================================

With two entries both lanes can merge in one cycle, but no entry is then left for an arrival in the
next, so the forwarding across lanes is reached only in scenario 3.

Six constants each remove one rule of the pipeline, and a seventh replaces one rule with a simpler
one. The case column names the counterexample that the rule answers.

=======================  =======  ====================================================================  ====
Constant                 Default  When changed                                                          Case
=======================  =======  ====================================================================  ====
``FWD_MERGE``            true     Stage 0 does not forward from stage 1                                 P1
``FWD_CPL``              true     Stage 0 does not forward the completions of its cycle                 P2
``FWD_PICK``             true     Stage 0 does not forward the pick of its cycle                        P3
``DRAIN_WAIT``           1        At 0, the key store reads the key-use count in the first cycle of
                                  hold or closing                                                       P4
``FWD_POP``              true     Grant stage g0 reads the registered head also when g1 pops the same
                                  list                                                                  P7
``ID_QUEUED_CHECK``      true     Stage 1 skips a same-list ID link only for a predecessor appended on
                                  lane W or popped in its own cycle, not for one already queued         P8
``ID_APPEND_RELEASE``    true     Every ID link is released at its predecessor's pick, also within a
                                  list
=======================  =======  ====================================================================  ====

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
                                entry outside the grant stages, so every entry completes exactly once. The
                                allocation registers hold distinct entries that are neither free nor valid
Merge lanes (pipeline model)    Lane 1 of stage 1 is valid only with lane 0, and the two lanes differ in
                                source and line. No lane of stage 0 matches both lanes of stage 1 on the
                                line, or both on the ID group
Lists (message model)           The queued entries of a list hold distinct places. A grant pops a queued
                                entry of the picked list. A same-list ID successor is never still parked when
                                its predecessor is granted
Jobs (message model)            A raw read or write-back is granted with a key only under the binding in force
                                when its job was accepted. A write-back is refused for a stale mark only when
                                the mark is its own job's. A stale mark is set only while its job's watch runs
==============================  ============================================================================

Decisions
---------

The models fix the following points, which the requirements leave open.

* A read stops using its key at its upstream R handshake, so the key load and the release wait for it.
  This is deadlock-free only because of the same-ID grant rule, under which a granted read can wait only
  for older same-ID reads, and those are granted already. The rule therefore serves progress as well as
  latency.
* The key store reads the key-use count no earlier than the second cycle in which hold (or closing)
  is high. The count is raised by the registered pick, so a pick made in the last cycle before the
  arbiter sees hold reaches the count one cycle after hold is seen.
* The refuse mark is taken in merge stage 0 from the closing bit and written in stage 1. In the
  pipeline it is needed for safety, because the registered live query can miss an entry that is still
  in the merge stages when the release frees the slot (case P6). In the message model, whose live query sees every entry at
  once, the mark only keeps a steady stream of new operations from holding the release off.
* An operation that merged while its slot was free, after a release had ended, carries no mark. It is
  refused when the slot is still free at its grant, and it is served under the binding in force at its
  grant otherwise. The hardware cannot tell such a request from one issued after the bind.
* The stale watch runs from the raw read's grant to the write-back's grant. It is set by the grant of a
  full write or another write-back to the line, by a partial write to the line whose old line verified,
  by a key load of the slot and by a release of the slot. A refused operation never sets it. A stale
  write-back is refused at its pick, nothing is written, and the job reports stale. Every write counted
  by the watch is ahead of the write-back in the line's hazard chain, so the flag is final before the
  write-back can be picked. A key load or release that starts between the pick and the grant of a
  normal write-back does not stop it, because its key use is already counted.
* The stale mark belongs to the job that set it. It refuses that job's write-back only, wherever the
  write-back waits, and it ends with that write-back. A write-back of a job that ended stale can still
  be in the op table after its slot was released and bound to another domain (merged with the refuse
  mark and parked behind a same-line operation of another slot), and a mark kept per slot would then
  refuse the new owner's write-back (case M8).
* A release must also wait for a raw read or write-back that the search has issued and that is still in
  the search's own request register. A release query that counted only the maintenance register of
  ``smie_maint`` would let such an operation merge without the refuse mark after the rebind. A
  write-back would still be refused, by its own job's stale mark, but a raw read would be granted under
  the new owner's binding and key (case M7). The query of the RTL therefore counts the request register
  of every client of ``smie_maint`` (``maint_optable_slot_pending``).
* An ID successor of the same list is released at its predecessor's append, because FIFO order in the
  list then keeps the ID order, and one of another list at its predecessor's pick. Merge stage 1 must
  look at the predecessor's state as well as at the events of its cycle, because a ready predecessor
  merged one cycle earlier has already been appended (case P8).
* Grant stage g0 reads the head of a list from the registered head table unless g1 pops the same list
  in its cycle, and then takes the popped entry's ``next`` (case P7). The arbiter count keeps g0 from
  needing an entry that is not yet linked.
* The two arrivals of one cycle come from different sources and lines, so neither links to the other
  and stage 0 compares each lane only with the table and with stage 1. Stage 1 appends them on their
  own lanes, which never reach the same list, behind lane W.
* Refusals take turns with normal picks. The arbiter of the models may idle in any cycle, also while a
  refusal waits, so the liveness check finds for every state a path on which the refusal is picked,
  and the bound on its wait rests on the argument in ``doc/design.rst``.
* A release makes a correction job of the slot stale. A job that is searching ends at once, and a
  write-back that merges later is refused.

Left out
--------

The models do not contain weights, caps, credits and the MAC meter (the arbiter may always idle),
read and write trackers, the AXI channels themselves, burst errors, downstream errors, fault queues,
the search itself (its result is chosen freely), the initializer and the scrubber, more than one key
load or release per run (except the release, rebind and key load sequences), and reset. Both take
arrivals in merge order. The choice of the merge between the source heads (timestamps, the next
arrival of a source, and the age of at least two cycles that lane 1 needs for the maintenance head)
is not modelled. The message model merges the two arrivals of a cycle in two steps, which it may run
back to back, because they have no link between them.

The message model leaves out the following, each to keep its runs within the five-minute limit.

* Timing. The wake stages, the arbiter stages and the grant stages are steps that can be delayed
  without bound, so a refusal can wait longer than it would in hardware. Every order the hardware
  can produce is explored, and some that it cannot.
* More than two picks in flight, and two in scenarios 2 to 4. Scenario 1 covers a list picked again
  before its first pick has popped.
* Partial writes in scenario 2. They are covered with a key load in scenarios 1 and 3.
* Bit flips. A line tagged before a key load fails its verify after it, which gives the failed
  partial write and the poisoned read that a flip would give.
* A release in scenario 3. Scenario 4 releases the slot of a correction job at any point of the job.
* A second request in scenario 4, which runs past five minutes with two.
* The other clients of the maintenance register. A search request waits there, or in the search's
  register, for any number of steps, which covers a register held by an init line or a scrub read of
  another slot. The search's register is kept apart from the maintenance register only in scenario 4,
  because only a rebind tells the two apart.
* More than one job per domain, jobs on slot 1 and the AMBIGUOUS result, which ends a job like NONE.

The fields of an operation are undefined once they are no longer read, and a job drops its raw data
when it ends, so that equal states are not told apart by stale values.

The pipeline model leaves out the following.

* The maintenance source, the write-back register and its stale bit, and the arbiter tree, whose top
  stage checks every candidate exactly against the counts and slot state that the model's arbiter
  reads directly.
* Sizes beyond two entries and three arrivals in scenarios 1 and 2, three entries in scenario 3 and
  partial writes in scenarios 2 and 3, because larger models run past five minutes. No entry is
  reused in scenario 3.
* More than two completions from the memory in one cycle. The case of four completions, a pick and
  two merges in one cycle rests on the argument in ``doc/design.rst`` and on the directed tests.
* The release points of the ID link that ``doc/design.rst`` gives. The model releases a same-list link
  at the predecessor's append on lane W, one cycle after the design's release in w1, and has no
  priority in w0 for the successor of the entry in w1. It releases a link to another list at the
  predecessor's pick in g0, one cycle before the design's release in g1, and stage 0 forwards that pick
  where the design's stage 1 reads the granted state instead.

Results
-------

rumur 2025.02.02, on the models of commit fa74d08. The rows with the defaults were measured with
``make model`` and the others with ``model/run_models.sh`` and the constants shown, all with two
threads and ``cc -O2 -mcx16``, at a lowered priority on a machine loaded by other builds to about twice
its core count, so the times are long for their state counts. The times are those of the verifier and include the liveness
check. A run that stops at a safety error reports the states explored until then, and with more than one
thread that number changes from run to run. A liveness violation is reported only after the full search.

.. list-table::
   :header-rows: 1
   :widths: 18 8 24 11 11 8 20

   * - Model
     - Scenario
     - Constants
     - States
     - Rules
     - Seconds
     - Result
   * - ``smie_messages``
     - 1
     - Defaults
     - 773,334
     - 2,473,730
     - 124
     - Pass
   * - ``smie_messages``
     - 2
     - Defaults
     - 306,448
     - 914,981
     - 40
     - Pass
   * - ``smie_messages``
     - 3
     - Defaults
     - 205,816
     - 574,760
     - 26
     - Pass
   * - ``smie_messages``
     - 4
     - Defaults
     - 51,620
     - 107,771
     - 3
     - Pass
   * - ``smie_messages``
     - 4
     - ``LIVE_SEARCH_REG=false``
     - 2,466
     - 4,507
     - 0
     - Fail, case M7
   * - ``smie_messages``
     - 4
     - ``STALE_PER_SLOT=true``
     - 4,785
     - 9,323
     - 0
     - Fail, case M8
   * - ``smie_messages``
     - 1
     - ``PICK_COUNT=false``
     - 5,440
     - 8,283
     - 0
     - Fail, case M9
   * - ``smie_messages``
     - 1
     - ``SAME_LIST_ID_WAIT=false``
     - 46,565
     - 104,696
     - 1
     - Fail, case M10
   * - ``smie_optable_pipe``
     - 1
     - Defaults
     - 966,486
     - 2,155,537
     - 181
     - Pass
   * - ``smie_optable_pipe``
     - 2
     - Defaults
     - 858,004
     - 1,749,079
     - 153
     - Pass
   * - ``smie_optable_pipe``
     - 3
     - Defaults
     - 540,552
     - 991,558
     - 171
     - Pass
   * - ``smie_optable_pipe``
     - 1
     - ``FWD_MERGE=false``
     - 65,655
     - 90,475
     - 3
     - Fail, case P1
   * - ``smie_optable_pipe``
     - 1
     - ``DRAIN_WAIT=0``
     - 46,155
     - 66,648
     - 3
     - Fail, case P4
   * - ``smie_optable_pipe``
     - 1
     - ``FWD_POP=false``
     - 42,847
     - 64,450
     - 2
     - Fail, case P7
   * - ``smie_optable_pipe``
     - 1
     - ``ID_QUEUED_CHECK=false``
     - 33,112
     - 43,677
     - 1
     - Fail, case P8
   * - ``smie_optable_pipe``
     - 1
     - ``FWD_CPL=false``
     - 1,014,090
     - 2,235,029
     - 205
     - Fail (liveness), case P2
   * - ``smie_optable_pipe``
     - 1
     - ``FWD_PICK=false``
     - 990,540
     - 2,199,107
     - 189
     - Fail (liveness), case P3
   * - ``smie_optable_pipe``
     - 1
     - ``ID_APPEND_RELEASE=false``
     - 967,116
     - 2,157,121
     - 153
     - Pass

Scenario 4 passes with the rules of the design. It failed with the release query of the earlier RTL,
which left out the search's request register (case M7), and with the earlier per-slot stale bit (case
M8). Both were fixed in the RTL and are kept as rule-removal runs. Every rule-removal run fails except
``ID_APPEND_RELEASE=false``, which keeps the ID order by holding a same-list successor until its
predecessor's pick. The first assertion that a failing run hits can differ from run to run (the
``FWD_MERGE`` run stops at either the same-line or the same-ID grant check). About half of the time of
each pipeline scenario is the liveness check.

Counterexamples and directed tests
----------------------------------

Both models pass with the rules of the design. Cases M7 and M8 were faults of the earlier RTL. Each
rule that the models depend on was then removed on its own, and the counterexample that the checker
produced became a directed test. Cases M1 to M6 come from the message model before the ready lists,
M7 to M10 from the ready-list message model, P1 to P6 from the pipeline model before the ready lists,
and P7 and P8 from the ready-list pipeline model (scenario 1). On the current models, the rule-removal
runs in the results give a counterexample of the same kind for M7 to M10, P1 to P4, P7 and P8. P5 and
P6 have no constant, because the arbiter count took the place of the head-ready bit and the refuse
mark is always modelled. The stimulus gives the order of events at the ports. The expected outcome is
that of the full design. The directed tests of M1 to M6 and P1
to P6 are the top-level tests ``top_model_m1`` to ``top_model_m6`` and ``top_model_p1`` to
``top_model_p6``, and those of P7 and P8 are the op table unit tests ``p7_consecutive`` and
``p8_same_id_burst``. The rows of M7 to M10 name their tests.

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
   * - M7
     - Release query counting the search's request register (message model, scenario 4, with
       ``LIVE_SEARCH_REG=false``). The earlier RTL counted the maintenance register of ``smie_maint``
       but not the search's request register
     - A read of port 0 on slot 1 is granted. Domain A's correction job on slot 0 issues its raw read,
       which stays in the search's request register. The release of slot 0 ends the job stale, drains,
       zeroizes and frees the slot. Slot 0 is bound to domain B and loaded with a key. The raw read then
       reaches the merge without the refuse mark and is granted under B's binding and key
     - ``top_model_m7``. Slot 24 of domain 5, slot 25 of domain 1 and slot 26 of domain 6, with the
       arguments of every command below written first. The four ports offer 32 reads and 16 writes
       each on slot 26 at once, with a downstream read latency of 3,000 cycles, which builds a merge
       backlog. 45 cycles later ``correct`` of domain 1 on slot 25 puts its raw read in the
       maintenance register behind the backlog, and ``correct`` of domain 5 on an intact line X of
       slot 24 follows. Then ``slot_release`` of slot 24, ``slot_bind`` to domain 7 and ``key_load``
       are issued. With the earlier RTL these took about 60 cycles. The release now waits for
       domain 5's raw read, so it ends only after the maintenance register is free
     - Domain 5's job ends STALE and line X has no downstream read. Domain 1's job ends FIXED
   * - M8
     - Per-job stale mark, replaced by the per-slot bit of the earlier RTL (message model, scenario 4,
       with ``STALE_PER_SLOT=true``)
     - Domain A's job on slot 0, line X, issues its write-back. The release of slot 0 starts before the
       write-back merges, so A's job is stale, and the write-back merges with the refuse mark. The
       release frees the slot while the write-back is still in the refusal list. Slot 0 is bound to
       domain B and loaded with a key, and B's job on slot 0, line Y, finds a fix. B's write-back is
       picked as a refusal because of A's mark, and B reports STALE
     - ``top_model_m8``. Slot 20 of domain 2 and slot 21 of domain 4 share keys. ``correct`` of domain
       2 on slot 20, intact line X, weight 0. After the raw read's R, a read of X on slot 21 with a
       downstream latency of 6,000 cycles, then ``slot_release`` of slot 20 at a delay swept from 0
       cycles upwards. At the first delay at which the release ends while A's result still reads
       RUNNING, slot 20 is bound to domain 3, loaded with a key, and ``correct`` of domain 3 runs on an
       intact line Y, weight 0
     - A's job ends STALE and X is not rewritten. B's job ends FIXED and Y is written back with a tag
       under B's key. The read of X on slot 21 returns OKAY. A release that ends while A's result
       still reads RUNNING fails the test, because the release waits for A's write-back
   * - M9
     - Arbiter count covering the picks in flight (message model, scenario 1)
     - A partial write of port 1 on slot 1 is alone in its list. The list is picked twice before the
       first pick pops its entry, and the second pop finds the list empty
     - ``top_model_p5``, the stimulus of case P5 (one request alone in its list, with an arbiter free
       of other work), and the test of case P7 for a list that holds several entries
     - As P5 and P7
   * - M10
     - Same-list ID wait (message model, scenario 1)
     - Port 1 reads line X of slot 0. Port 0 reads X of slot 0 with ID 0, which parks behind the first
       read, then line Y of slot 0 with the same ID. The second read of port 0 goes to the same Read
       list at once and is granted ahead of the first
     - ``top_model_m10``. Slots 6 and 7 share keys. A write of port 1 on slot 7 to line X, held by a
       downstream write latency of 600 cycles. Once it has reached the memory, port 0 reads X and then
       Y on slot 6, both with ID 5
     - The read of X goes downstream after the write's B, and the read of Y after the read of X. Both
       reads return OKAY, in order
