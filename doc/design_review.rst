Design review
=============

The plan was reviewed twice before design work, each time by working concrete
cases through it. Rows 1 to 8 come from the first review of the whole plan and
rows 9 to 13 from the second review of the revised ordering, key-load and
arbitration rules. Rows 14 to 22 come from the review of the ready lists and the
arbiter tree that replaced the per-queue FIFOs. Rows 23 and 24 were found in the
RTL, and rows 25 to 29 come from the review of their fix. Rows 30 and 31 come
from the review of an arbiter change that would give a pick without credit to
the requester with the highest deficit. The change was not taken, because row
30 showed it starving a port that had built a debt. Rows 32 and 33 were found
with a cycle model of the arbiter (``make arb-share``), and their fix, a refill
tier and the charge of a pick made alone, was reviewed before its RTL. Rows 34
to 41 come from that review. It found the fix sound in every case it targets,
and rows 34 to 37 are faults of the arbiter that the fix leaves as they were.
Rows 42 to 53 come from the review of the two merge lanes, the 32 AR and
write-tag credits, the shared turns of refusals and normal work and the late
tier for capped slots, which was made on the design text before its RTL. With 32
AR credits a top-level test then showed write tags held out of the MAC input
by returned lines for over 3,000 cycles. Rows 54 to 67 come from four reviews
of its fix, made on the design text before the RTL of each. Write tags ahead of
returned lines (rows 54 to 57), a meter that also charges key writes and raw
reads (rows 58 to 60) and write tags and returned lines in turn (rows 61 to 63)
were not taken, and the rule of rows 64 to 67 was built. Rows 68 to 71 come
from the review of serving returned lines and write tags in grant order, which
was not taken. The turn rule that row 68 proposes replaced the rule of row 64, and rows 72 to
76 come from the review of the turn rule on the design text, which ended after
its RTL was written. Rows 77 to 84 come from the review of the per-port release
of the read verifier, made on the design text before its RTL was finalized.
Rows 85 to 95 come from the review of the arbiter's cap return (the answers of
the cycle in the cap check, the refill of capped sources and late candidates
first), made on the design text after its first RTL. Rows 96 to 100 come from
the review of one response buffer shared by the four ports of the read
verifier, made on the design text. Its fix, a buffer in two banks, one per port
pair, was built. Rows 101 to 107 come from the review of the answer registers
of the arbiter, made on the design text before their RTL.
The fixes are part of ``doc/interface.rst`` and ``doc/design.rst``.

.. list-table::
   :header-rows: 1
   :widths: 4 38 9 31 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A read of slot 12 is granted and ``key_load(12)`` starts. The read's entry
       is freed at its downstream R, the drain ends, and the key changes while
       the line is still on its way into the MAC, so an intact line is poisoned
       or released clean under the old generation. Scrub reads and
       ``slot_release`` share the window
     - Critical
     - The drain waits until every granted operation of the slot has passed its
       last key use, and the tag compare checks the generation
     - ``top_key_reload``, ``top_keyload_rready_stall``, ``top_keyload_scrub``
   * - 2
     - Slot 12 of domain 3 is released with requests queued, rebound to domain 5
       and loaded. The queued write is tagged under domain 5's key, a queued
       read returns domain 5's line to domain 3, and domain 3's jobs run on
     - Critical
     - Release closes the slot, refuses its queued and later operations, cancels
       its jobs, answers a key load of the slot with BUSY while it runs,
       zeroizes the key after the last key use, and frees the slot only when
       none of its operations remains
     - ``top_release_rebind``, ``top_release_rebind_now``, ``top_cmd_busy``,
       ``top_search_stale_release``
   * - 3
     - A master sends AW for line X, then AR for line Y on the same slot, and
       sends W only after the read returns. The write without data heads the
       queue and the read is not granted
     - Critical
     - A write arrives only when its AW and last W beat have both been accepted
     - ``top_w_dep_read``
   * - 4
     - After reset a read names unbound slot 5. Its weight and caps are zero, so
       it is not picked and the same-ID and same-line requests behind it hang.
       A slot bound with weight or cap zero hangs the same way
     - Critical
     - A head whose slot is unbound, keyless or closing is picked at once as a
       refusal and answered with SLVERR. ``slot_bind`` refuses a weight or cap of
       zero
     - ``top_unbound_first_cycle``, ``top_refused_between``,
       ``top_bind_refused``
   * - 5
     - Downstream write credits taken at grant are held about 155 cycles, so a
       50/50 mix needs 74 of 64 and reaches about 0.82 lines per cycle, and
       partial writes of port 0 take credits from the other ports
     - Major
     - The limit of 64 writes counts from AW to B. The grant reserves only an
       entry of the 64-line write queue
     - ``top_throughput``, ``top_fairness``
   * - 6
     - Slot caps held to downstream completion limit a slot with ``max_wr=12`` to
       about 0.077 writes per cycle, and four ports of one slot each to about
       0.62 lines per cycle
     - Major
     - Caps count from grant to the upstream answer
     - ``top_write_cap_b``
   * - 7
     - Port 1 reads with one ID on slot 8 (weight 1) and slot 9 (weight 7). The
       slot-9 read is granted first and its verified line waits about 36 cycles
       for the slot-8 read, missing the loaded latency target
     - Major
     - A request is granted only after every older request with the same port,
       channel and ID
     - ``top_latency``
   * - 8
     - The unloaded latency count left out the response buffer write, the
       release pick and the R output register, which leaves no margin
     - Minor
     - Release pick beside the last MAC stage and a buffer bypass, with each
       register counted (24 of 26)
     - ``top_latency``
   * - 9
     - A read of an unbound slot is refused at once although it follows a
       same-line write, so the later read is answered before the earlier write
       is performed
     - Major
     - A refused operation still waits for its hazard and ID predecessors and
       skips only weight, cap, credit and MAC-slot conditions
     - ``top_refused_between``, op table unit tests ``refuse_chain`` and
       ``refuse_id``
   * - 10
     - A read verified under the old key waits for same-ID order, the key load
       completes, and the line is then released clean after the load
     - Critical
     - The key-load and release drains count a read until its upstream R
       handshake, and each slot drains on its own
     - ``top_keyload_rready_stall``
   * - 11
     - The meter admits a head only when it holds the head's full cost, so a
       partial write (cost 2) loses every cycle to single-cost heads and starves
     - Major
     - Any head is eligible while the meter holds a token, and the full cost is
       subtracted at the pick, so the meter may reach -1
     - ``top_pwrite_progress``, op table unit test ``pwrite_meter``,
       ``top_fairness``
   * - 12
     - A master keeps sending requests on a slot being released. Each new
       operation of the slot counts as live, and the release does not complete
     - Major
     - Operations merged after the release began are marked refused, stay
       refused after a rebind, and are not counted by the release
     - ``top_release_busy``, op table unit test ``release_live``
   * - 13
     - A partial write that fails its check, or a refused write, marks a running
       search stale although the line never changed, and a partial write's
       grant marks it stale before it is known to write
     - Minor
     - A partial write makes a search stale only once its old line has passed,
       a refusal does not, and a full write does so at its grant
     - ``top_search_stale``, ``top_model_m6``, ``top_search_not_stale``
   * - 14
     - A release closes slot 12 while an unmarked read of port 1 waits in its
       Read list. Port 0 keeps reading slot 12, its refused reads fill the
       refusal list, and refusals outrank every other candidate, so the port 1
       read is never picked and the release never completes. A master reading
       an unbound slot likewise takes every pick from the other ports
     - Critical
     - Refusals and normal picks share the six-way deficit round robin of a2
       (five sources and the refusal list), and a refusal is charged one slot
     - Op table unit tests ``refusal_flood`` and ``refuse_rotation``,
       ``top_release_busy``
   * - 15
     - The fairness example owed port 2 0.40 MAC slots per cycle with all five
       sources backlogged, which the maintenance weight makes 2/6
     - Major
     - Example given for both cases, 3,000 and 3,600 in a window
     - ``top_fairness``, op table unit test ``drr_shares`` with the
       maintenance source backlogged
   * - 16
     - A same-ID chain of one list behind a hazard passed w0, w1 and w2 for each
       entry, one entry per three cycles, and grew while arrivals came faster
     - Minor
     - The wait on an append is released by the predecessor in w1, and w0 takes
       that successor next, one entry per cycle
     - Op table unit tests ``p8_same_id_burst`` and ``list_back_to_back``
   * - 17
     - SLOT_BIND lowers ``max_rd`` from 24 to 4 with 20 reads outstanding, and a2
       still grants from the cap room a0 saw
     - Minor
     - a2 compares the current cap with the outstanding count and a capped pick
       in flight
     - Op table unit test ``cap_lowered``
   * - 18
     - A write-back is picked normal, a key-load hold rises one cycle later, and
       the search reports STALE although the line is written
     - Major
     - The search takes FIXED or STALE only from the grant or refusal output of
       its write-back
     - ``top_search_wback_keyload``
   * - 19
     - A stale write-back of a usable slot was dropped at a2 as a refusal whose
       slot had become usable, and the job hung
     - Major
     - a2 rechecks the condition a0 used: slot not usable, or stale write-back
     - Op table unit test ``stale_wback``
   * - 20
     - Reset named no stage valid bits, so an unreset a2 candidate could pick an
       empty list and read the unreset head table
     - Major
     - Every stage valid bit, count, pointer, deficit, credit and history
       register is reset, and the head, next and field tables are read only
       behind a valid or nonempty bit
     - Op table unit test ``release_reset``, ``top_reset_mid``
   * - 21
     - Two write-backs of different slots append in one cycle on the two lanes,
       and both lanes append to a list whose only entry g1 pops
     - Minor
     - Write-backs use one list per slot, and the lane-W entry becomes the head
       ahead of the lane-M entry
     - Op table unit tests ``four_cpl_merge`` and ``wake_at_pick``
   * - 22
     - An init line or write-back of a releasing slot waits unmerged while the
       op table is full, the release completes, and the line merges unmarked
       after a rebind
     - Major
     - The release query also reports the maintenance arrival of the slot
       until it merges, which it does with the refused mark
     - Op table unit test ``release_maint_wait``
   * - 23
     - Domain A's write-back of slot 12 parks behind a held same-line read while
       slot 12 is released, rebound to domain B and loaded. A's stale level,
       kept per slot, stays set until A's write-back is answered, so B's
       write-back of slot 12 is refused and B reads STALE on a line it could fix
     - Major
     - The search drives one stale level per job. Merge stage 1 records the job
       of each unmarked write-back by slot, and the arbiter reads the level of
       the recorded job
     - ``top_search_wback_isolation``, ``top_model_m8``, op table and search
       unit tests ``stale_wback``, ``search_wback_refuse_own_a``
   * - 24
     - An init line of slot 12 waits in the initializer's request register while
       the maintenance source holds a request of another slot behind an arrival
       backlog. The release of slot 12 finds no entry and completes, and after a
       rebind and key load the line merges unmarked and writes a zero line with
       a valid tag under the new owner's key. A raw or scrub read reads under it
     - Critical
     - The release query also counts maintenance entries with the refused mark,
       maintenance arrivals in merge stages 0 and 1, and the requests in the
       maintenance source and its clients' request registers
     - ``top_model_m7``, ``top_release_maint_pending`` (both builds), op table
       unit tests ``release_maint_wait`` and ``release_maint_marked``,
       ``a_release_nothing_left``
   * - 25
     - With a 1-bit job epoch, a release from the host page leaves job 1's raw
       read parked behind another domain's held same-line write. Job 2 runs on
       another slot, and job 3 takes job 1's epoch again and waits for that raw
       read for as long as the other domain holds its write
     - Major
     - A 2-bit epoch, and each job takes the lowest epoch without a raw read in
       flight. Raw reads are tracked by domain and epoch until their MAC output
       or refusal, and at most three epochs of a domain are busy
     - ``top_search_release_wait``, search unit test ``epoch``,
       ``search_epoch_free_a``, ``search_ended_raw_a``
   * - 26
     - The budget of 192 upstream, 40 init, 8 scrub and 16 search entries
       ignored granted write-backs, which keep their entries until the
       downstream B. With slow B responses and back-to-back FIXED jobs the
       maintenance entries exceed 64 on legal traffic, and cutting the
       initializer from 48 to 40 lines would cost about a sixth of its rate
       without giving the guarantee
     - Major
     - The initializer keeps 48 lines. The design states the real bound, in
       which granted write-backs are limited only by the write path and a full
       table makes arrivals wait, and the search's limit of 17 counts raw reads
       and ungranted write-backs only
     - ``search_ops_max_a``, ``top_init_rate``, ``top_search_wback_b_held``
   * - 27
     - A job's write-back is granted and its B is held, and the next job of the
       domain on the same slot merges its write-back while the first is still
       valid, so a rule of one unmarked write-back per slot fails on legal
       traffic
     - Minor
     - The rule and its assertion count only ungranted write-backs
     - ``top_search_wback_b_held``, and ``a_wback_one_per_slot`` in every
       top-level test with correction jobs
   * - 28
     - The correction search text said that a raw read waits for nothing of the
       previous job, which contradicts the same-line order behind the previous
       write-back and the wait for the corrected line, and gave no bound for
       that wait
     - Minor
     - Only the wait for the corrected line remains, stated with its bound of
       206 cycles after the write-back's grant plus the MAC input cycles taken
       by later reads and key writes. Same-line order is left to the ordering
       rules
     - ``top_search_release_wait`` for the raw read that waits for no earlier
       job, ``top_search_fixed_wait_load`` for the bound of the wait after
       FIXED
   * - 29
     - After the release began to wait for maintenance operations, the
       ``slot_release`` row of the ordering cases, the progress table and the
       release paragraph still said that a release waits only for operations
       merged before it, and the new completion rule could not be checked at
       the ports
     - Minor
     - The command, the ordering row, the progress table and the release
       paragraph name the init lines, scrub reads, raw reads and write-backs
       issued before the release took effect, state that same-line requests of
       other slots can lengthen it, and keep upstream requests merged after it
       out of the wait
     - ``top_release_maint_pending``, ``top_release_busy``
   * - 30
     - Weights {1, 1, 2, 1} and maintenance 1. Port 1 sends partial writes while
       it is the only source with work. Each pick charges two slots and each
       refill gives one, so its deficit falls one slot per pick. When the other
       sources return straight after, port 1 repays the debt and receives
       about 0.87 of its share in the next 10,000 cycles, with or without the
       change. With the change, port 0 capped for 40 cycles out of every 80
       leaves port 1 at 0.83, against 1.10 without it
     - Major
     - The arbiter change of rows 32 and 33 charges a pick made alone only
       down to zero. Port 1 then receives at least 0.999 of its share in every
       window once the other sources join (port weights 2, 1, 2 and 2, seed
       197)
     - ``top_fairness_debt``, ``pwrite_alone`` in ``make test-optarb``
   * - 31
     - The arbiter text said that a positive balance is kept up to one quantum
       when a source or slot runs dry, while the refill clears it
     - Minor
     - The text says that a source or slot that has run dry loses its positive
       balance at the next refill and keeps any debt less one quantum
     - Documentation only
   * - 32
     - Weights {1, 1, 2, 1} and maintenance 1. Port 1 sends partial writes
       alone for 20,000 cycles, and then every source is backlogged with port 0
       flooding partial writes. Each pick while alone charges two slots and
       each refill gives one, so port 1 carries a debt down to the floor of
       -256 and receives 0.87 of its share in the next window (the case of
       row 30)
     - Major
     - A pick made while no other requester has a candidate, or whose slot was
       the only normal candidate of its source, is charged only down to zero,
       and a deficit already negative keeps its value
     - ``pwrite_alone`` in ``make test-optarb`` (1.003 of its share in the
       next window), ``make arb-share`` case a
   * - 33
     - Two weight-1 sources, one sending partial writes and one reads, both
       backlogged. At each refill the round robin gives the pick to the
       partial writer in turn with the reader, so its debt falls to the floor,
       where its picks stop being charged. It receives 1.33 of its share and
       the reader 0.67. All five sources with mixed traffic give 0.947, and a
       port that runs dry and returns 0.72
     - Major
     - At a refill the pick goes first to an eligible requester that the
       refill makes positive, and only then to any eligible one. The slot and
       group choices take the same tier
     - ``pwrite_vs_read`` in ``make test-optarb`` (5,000 and 5,000 MAC
       slots), ``make arb-share`` cases c, c2, d and e
   * - 34
     - Port 1 (weight 1) sends to an unbound slot for 20,000 cycles while
       ports 0 and 2 send partial writes. In the cycles when the meter is
       empty after a two-slot pick, only refusals are eligible, so the pick
       without a refill charges a requester at or below zero. Port 1's deficit
       falls to about -2,000 (the review's model has no floor), and it
       receives 1 of the 1,667 slots it is owed in the next window
     - Major
     - None yet. Listed in the README's known issues
     - No test yet
   * - 35
     - Port 0 keeps one of its slots closing and sends writes to it on four
       trackers while flooding full writes. The refusal list is a sixth
       requester of weight 1, so refusals take one pick in seven and the other
       ports receive 0.857 of their share, although the specification charges
       a refusal to its own port's share
     - Major
     - The refusal list is a candidate of its own source in a1, and a2
       charges a refusal to its source, so refusals take a share of their own
       port and never more (``doc/design.rst``, Arbiter)
     - ``top_refusal_closing``
   * - 36
     - Port 1 reads with ``max_rd`` 4 and 32 trackers, so it blinks on and off
       its cap. The specification counts its request as backlogged from the
       cycle its cap has room, while a0, a1 and a2 take three cycles to pick
       it, so it loses about three owed cycles at every return: 0.884 of its
       share beside all five sources and 0.723 beside port 0 alone (0.913 at
       ``max_rd`` 16). The same gap follows the end of a same-line
       predecessor
     - Major
     - The specification counts a request from its earliest grant, four
       cycles after the answer that returns its room and 11 or 12 cycles
       after the end of its same-line predecessor, and the late tier picks a
       capped slot in the cycle its room returns (row 86)
     - ``top_cap_return``
   * - 37
     - Port 2 (weight 2) has no candidate for one cycle in every 25, for
       example while a credit or a key-load hold is registered at a0. At a
       refill a requester without a candidate keeps only its debt, so it
       loses its balance, and it receives 0.875 of its share in the review's
       model, where the specification still counts it as backlogged
     - Major
     - None yet. Listed in the README's known issues. How often real traffic
       reaches it has not been measured
     - No test yet
   * - 38
     - The text said that the slot choice lags the charge by up to three picks,
       which stays within the one quantum a balance may carry. Several picks in
       a row can each refill, because the flag that no slot is positive is up
       to three picks old
     - Minor
     - A refill sets a positive deficit to its quantum and adds the quantum to
       one at or below zero, so no deficit rises above one quantum. The bound
       is asserted by ``a_deficit_high`` and its slot form
     - ``make test-optarb``, and the checkers in every top-level test
   * - 39
     - Whether "its source had a slot with a positive deficit" counts slots
       without a candidate was not stated. Counting them lets a dry slot's
       balance block refills, and slot shares fall to 0.82 to 0.87
     - Minor
     - The text defines it over the slots with a normal candidate, as the RTL
       computes it
     - Documentation only
   * - 40
     - The specification does not say whether a port that holds only refused
       requests is backlogged, and a port's refusals are offered ahead of its
       normal work, so a master that keeps sending to an unbound slot receives
       no normal grants while its refusals last
     - Minor
     - A source's refusals and its normal work take turns in its slot and
       group choices, and the specification counts a refusal as one MAC slot
       received by its port (row 45)
     - ``top_refusal_share``, ``refuse_share`` in ``make test-optarb``
   * - 41
     - The quantum and the deficit widths were not stated, and "keeps any debt
       less one quantum" could be read two ways
     - Minor
     - The text gives the quantum (the weight, at least one), the deficit
       width (the weight width plus two, with a floor of -256) and the refill
       of a requester without a candidate as the smaller of zero and its
       deficit plus its quantum
     - Documentation only
   * - 42
     - Reads alone from the four ports with a 120-cycle memory. A read holds its
       tracker about 165 cycles, so 128 trackers carry at most about 0.78 reads
       per cycle, and 64 outstanding downstream writes carry about 0.52 full
       writes per cycle. The new sentence that one class alone is granted one
       line per cycle cannot hold there
     - Major
     - The rate is stated for a memory that answers within 8 cycles, and the
       trackers and downstream writes are named as the bound at longer
       latencies
     - ``top_rate_one_class``
   * - 43
     - A write-back is granted with 31 write tags ahead of it while 32 merges
       and 160 reads wait for the MAC. The raw read wait of a correction job
       after FIXED can reach 12 + 34 + 32 + 160 = 238 cycles, above the 206
       stated
     - Major
     - The bound is 238 cycles in both documents and in the test
     - ``top_search_fixed_wait_load``
   * - 44
     - Port 1 (weight 4) reads through two slots of one group at ``max_rd`` 1
       while port 0 is backlogged. Both slots are late candidates and the a1
       register holds one of them, so a return of the other waits a cycle or
       for the normal path. Port 1 receives about 83% of its share, and about
       40% with eight capped slots
     - Major
     - The late tier mends the case of one capped slot per source, and the
       answer registers (rows 101 to 103) offer the returned place of any
       other slot one cycle after the answer (row 91)
     - ``top_cap_return``, ``top_cap_slots``, ``top_cap_slots_return``
   * - 45
     - Port 1 sends full writes to slot T and keeps writing to a released slot
       S. Half of its picks are refusals, charged to its share and counted as
       nothing received, so it receives half of its share
     - Major
     - The specification counts a refusal as one MAC slot received by its port,
       as the rule that a refusal takes one slot of its port's share says
     - ``top_refusal_share``
   * - 46
     - Port 0's head was stamped at c-3 and its next at c-1, which the port
       does not yet show. The maintenance head, stamped when it is taken, was
       also stamped at c-1. Lane 0 takes port 0's head and lane 1 the
       maintenance head, ahead of port 0's request of the same cycle
     - Minor
     - Lane 1 takes the maintenance head only when it was stamped before the
       previous cycle
     - Op table unit test of the tie
   * - 47
     - Register 0 holds entry 5, register 1 is empty and entry 9 becomes the
       only other free entry. The text loads register 0 with it, so register
       1 never fills while two entries are free and lane 1 stays off
     - Minor
     - Only the registers that need loading are loaded, and a single free entry
       goes to register 0 only when register 0 is loading
     - Op table unit test with two free entries
   * - 48
     - A same-ID successor of another slot merges one cycle after its
       predecessor's pick, drops its ID link and is picked five cycles after
       the predecessor, against the stated eight
     - Minor
     - The eight-cycle bound is stated for a successor that merged before its
       predecessor's pick
     - Documentation only
   * - 49
     - 128 reads are picked one per cycle, then writes. The returned lines go
       ahead of the write tags at the MAC input, so the write tags wait about
       128 cycles and the write-tag credits run out, which the text said could
       not happen
     - Minor
     - The text says so, and that no line rate is lost, because the MAC is busy
       with the returned lines
     - Documentation only
   * - 50
     - Four completions per cycle for ten cycles make 40 entries pending
       against 10 picks, which breaks the stated argument for one wake per
       cycle
     - Minor
     - The argument is stated over long intervals, with the burst bound of 256
       pending entries that drain one per cycle
     - Documentation only
   * - 51
     - A late candidate that fails only on the meter or the tweak block counted
       as no candidate, while a normal candidate failing the same check
       counts, so only the late source lost its balance at a refill
     - Minor
     - Only a cap or credit failure makes a late candidate count as none
     - Arbiter unit test of a late candidate with an empty meter
   * - 52
     - A released slot of quantum 1 with 48 queued requests beside a slot of
       quantum 255 of the same port is refused about once in 256 of the port's
       picks, so its release takes about 61,000 cycles where refusals first
       took about 240
     - Minor
     - The bound follows the slot quanta and is stated in the design's Progress
       section. Listed in the README's known issues
     - No test
   * - 53
     - Stale text: a2 still six-way in the stage table, a pick alone defined
       over normal candidates only, refused-mark entries charged to a slot, the
       Progress row of a refusal pick, and the Murphi pipeline model of one
       merge lane
     - Minor
     - Text corrected. The pipeline model was given the second merge lane (see
       ``doc/ordering.rst``)
     - ``make model``
   * - 54
     - Write tags ahead of returned lines. Port 3 has 32 reads granted, then the
       four ports grant full writes at one per cycle with an 8-cycle memory.
       Write tags reach the MAC input in every cycle, and the returned lines of
       port 3 never enter while the writes go on, so its reads, a key load of
       its slot and any raw read of a search stall
     - Critical
     - Not taken. Returned lines stay ahead of write tags, with the age limit
       of row 64
     - ``top_search_fixed_wait_load``
   * - 55
     - Write tags ahead of returned lines at 90% load with a 120-cycle memory:
       126 reads then 128 full writes. Read 8's line waits 128 cycles in the R
       slice, 152 cycles added against the 40 allowed
     - Major
     - Not taken
     - ``top_latency``
   * - 56
     - Text that still assumed returned lines ahead of write tags (read
       latency, downstream port, credits)
     - Minor
     - Rewritten for the rule taken
     - Documentation only
   * - 57
     - The RREADY text named only a write's tag, while init lines and
       write-backs hold RREADY low the same way
     - Minor
     - The interface names the tag of a full write, init line or write-back
     - Documentation only
   * - 58
     - A meter that gains no token while a key write blocks the MAC input and
       charges a raw read one token. A 40-cycle memory pause beside reads that
       use every token leaves about 30 returned lines waiting, which never
       drain, so a port's write tags are held out and its 16 write trackers
       fill
     - Major
     - Not taken
     - ``top_search_fixed_wait_load``
   * - 59
     - The key-write term of that meter changes no grant, because the tweak
       block already stops every pick in the cycles of a key write
     - Major
     - Not taken
     - Documentation only
   * - 60
     - The raw read wait bound after FIXED (238 cycles) left out 32 merges of
       partial writes whose reads were outstanding at the grant, and key
       writes block the MAC input for up to 5 cycles, not 3
     - Major
     - The bound is derived again for the rule taken (row 67)
     - ``top_search_fixed_wait_load``
   * - 61
     - Write tags and returned lines in turn at 90% load: reads granted in
       cycles 0 to 99, full writes in 100 to 199, repeated with a 120-cycle
       memory. Returned lines get one input cycle in two while both wait and
       wait up to 63 cycles at the memory with RVALID high, about 88 cycles
       from the returned line to its release
     - Major
     - Not taken. The read latency is counted from the R handshake, where this
       wait is not seen
     - ``top_latency``
   * - 62
     - The turn rule did not say when the turn changes, and a turn that changes
       in merge cycles hands every free cycle to returned lines
     - Minor
     - Not taken
     - Documentation only
   * - 63
     - The meter text said that over any interval the MAC input is offered no
       more lines than it can take plus the cap, which holds for intervals of
       grants only. The delay from a grant to the MAC input was stated with an
       upper limit that only a 120-cycle memory gives
     - Minor
     - The meter text speaks of the operations granted in an interval, and the
       delays are given for their memory latency
     - Documentation only
   * - 64
     - Write tags that wait 16 cycles ahead of returned lines. Ports 0, 1 and 3
       ask for about 1.1 MAC slots per cycle of reads and partial writes with
       a 120-cycle memory, and port 2 (weight 2) sends only full writes. While
       returned lines are offered in every cycle the write tags enter one in
       17 cycles, the write-tag credits hold all write picks to that rate, and
       port 2 falls below 90% of its share once such a stretch lasts about
       1,200 cycles of a window
     - Major
     - The turn rule of row 68 replaced the age rule
     - ``top_write_share``
   * - 65
     - The read latency is counted from the downstream R handshake, so a line
       that the memory offers while RREADY is low is not counted. In a run of
       128 returned lines beside waiting write tags the last one waits about 7
       cycles at the memory
     - Minor
     - The latency is counted from the first RVALID cycle (``doc/design.rst``,
       Read latency), and row 76 gives what that count still leaves out
     - ``top_latency``
   * - 66
     - The raw read wait bound of 682 cycles summed 32 write tags and 63
       merges, which cannot all be ahead at once, and charged two cycles for
       each later merge, which left no finite figure under a flood of partial
       writes
     - Minor
     - The bound is 620 cycles plus one cycle for each merge that enters the
       MAC ahead of the write tag and the key-write cycles
     - ``top_search_fixed_wait_load``
   * - 67
     - The text did not say which cycles the age of a write tag counts, the
       downstream port text left out the age, and the meter text left out raw
       reads
     - Minor
     - The age counts every cycle in which the head tag is not taken. Both
       texts are corrected
     - Documentation only
   * - 68
     - Grant order does not mend row 64. A returned line is older than every
       write tag granted during its read trip (at least 122 cycles with a
       120-cycle memory), so a write tag loses to every offered returned line
       for about that long. With ports 0, 1 and 3 reading and writing
       partially and port 2 (weight 2) sending full writes, one 200-cycle
       memory pause leaves port 2 at about 840 MAC slots per window in the
       review's cycle model
     - Major
     - Grant order not taken. Returned lines and write tags offered together
       take turns. The model then gives port 2 about 3,000 per window with or
       without the pause, write-tag waits of 3 cycles on average and 13 at
       most, and reads at most 36 cycles from RVALID at 90% load
     - No top-level test yet
   * - 69
     - Under grant order a returned line waits for every older write tag, up
       to 32 and the merges, after a memory pause (41 cycles from RVALID in
       the model at 90% load)
     - Major
     - Removed with row 68
     - ``top_latency`` (steady memory only)
   * - 70
     - Under grant order a 16-bit grant stamp wraps for a read the memory
       holds past 32,767 cycles, and its line then loses to every write tag
     - Minor
     - Removed with row 68, which keeps no stamp
     - Documentation only
   * - 71
     - Port 2's 16 write trackers turn over in about 50 cycles even when its
       write tags never wait, which caps it at 0.32 writes per cycle, below
       the 0.36 that weight 2 of 5 asks. A test of row 68 must offer traffic
       its trackers can carry at its share
     - Minor
     - The test of row 68 is sized by the specification's rule on trackers
     - No test yet
   * - 72
     - Ports 0, 1 and 3 keep reads and partial writes at about 1.07 MAC slots
       per cycle with a 120-cycle memory and port 2 (weight 2) sends full
       writes at 0.1 to 0.4 per cycle. Port 2 receives 0.83 to 0.88 of its
       share in the worst window of the review's model, under the turn and
       under every other input rule, because at a refill a requester without a
       candidate keeps only its debt (row 37) and its next request waits for
       the following refill
     - Major
     - None in the arbiter. The specification counts a request as backlogged
       only from its earliest grant and divides the MAC slot among the sources
       with work (row 73). ``top_write_share`` runs this traffic with a steady
       memory and then with the pauses of row 73, and port 2 receives 1.962
       of its share in its lowest window (seed 315)
     - ``top_write_share``
   * - 73
     - The same traffic with a 200-cycle memory pause every 2,000 cycles. The
       64 downstream writes wait for B, the write-queue credits are empty for
       about 200 cycles, and port 2 counts as backlogged while no write can be
       picked, so it receives 0.69 to 0.79 of its share under any input rule
       (0.42 to 0.46 under the rule of row 64)
     - Major
     - The specification counts a request as backlogged only from its
       earliest grant and divides the MAC slot among the sources with work,
       so a port whose full writes are granted at their earliest grant is
       owed little while it waits. Port 2 receives 1.962 of its share in its
       lowest window (seed 315)
     - ``top_write_share``
   * - 74
     - Reads granted in cycles 0 to 99 and full writes in cycles 100 to 199 of
       every 200 at 0.9 per cycle. In the overlap the turn gives write tags one
       cycle in two, the 32 write-tag credits run out and 12% of the write
       grants miss their phase. Read latency from the first RVALID stays at 27
     - Major
     - None yet. Two of three contended cycles to write tags while fewer than
       16 write-tag credits are free carried every grant in the model, with
       reads at most 32 to 39 cycles. Listed in the README's known issues
     - No test yet
   * - 75
     - The bound after FIXED charged one cycle for each later merge, while a
       later partial write can cost the write tag its merge cycle and its
       buffer read
     - Minor
     - The bound charges two cycles for each, 140 cycles plus two per later
       partial write and up to 5 per key write (the review derived 139)
     - ``top_search_fixed_wait_load``
   * - 76
     - A count from the first RVALID leaves out time that a line spends in the
       memory controller before RVALID. In the phased load of row 74 the last
       lines of a read phase wait about 53 cycles in the memory, and no input
       rule keeps them within 40 cycles from their due time
     - Minor
     - The latency is counted as ``doc/design.rst`` states it. Listed in the
       README's known issues
     - Documentation only
   * - 77
     - A refused tracker comes back to the read verifier 14 cycles after its
       release. With refusals in the rank of lines held for their predecessor,
       lowest tracker first, refusals on low trackers of one port arriving in
       every cycle hold back a verified line on tracker 31 and a refusal on
       tracker 30 for as long as they arrive, so a master that keeps naming a
       released slot stalls its release
     - Major
     - Refusals take a fourth rank below every verified line and are served in
       turn from the tracker after the last refusal picked. While its port has
       room, a verified entry is picked within 31 cycles and a refusal within
       124 cycles of becoming eligible
     - ``read_refusal_flood`` in ``make test-wrv``, ``a_eligible_wait_bound``,
       ``top_refusal_flood_release``
   * - 78
     - The text named ``ingress_rverify_room`` without the depth of the R output
       buffer or what room counts, so that neither one response per cycle with
       RREADY high nor freedom from deadlock behind a burst answer could be
       checked
     - Minor
     - The text gives the four-beat buffer, room as a registered count of at
       most two with no burst answer active, the push of the release register
       without a ready, and that a burst lowers room only once it is first in
       its ID order
     - ``top_burst``, ``top_axi_backpressure``
   * - 79
     - The text did not say where a refusal's zero data comes from. Taken
       literally, a refusal and a buffered fresh line of one port need two
       writes to a 1R1W buffer in one cycle, or a refusal releases the stale
       line of its tracker
     - Minor
     - A refusal writes only the flags and slot of its entry, and its release
       carries zero data
     - ``read_random_release`` and ``refused_reads`` in ``make test-wrv``
   * - 80
     - A burst answer of up to 256 beats admits no other response of its port,
       and the 40-cycle budget did not say how lines behind it are counted
     - Minor
     - The budgets apply while the master keeps RREADY high and no burst answer
       of the port is active, and a line behind a same-ID burst is counted from
       the handshake of the burst's last beat
     - Documentation only
   * - 81
     - "Counted from the predecessor's release" left open which cycle of the
       predecessor starts the count
     - Documentation
     - The count rule is stated once, above the latency table: the later of
       the first RVALID and the cycle after the upstream R handshake of the
       previous read of the port and ID
     - ``top_latency_reorder``
   * - 82
     - "Up to four buffered responses and the fresh line" read as five
       responses in one cycle
     - Documentation
     - At most four, one per port, one of which can be the fresh line
     - ``read_parallel_release`` in ``make test-wrv``
   * - 83
     - The Progress table, the key-store drain paragraph, the Units row, the
       RAMs paragraph and the rank-1 wording did not describe the per-port
       release
     - Documentation
     - Rewritten. The ``RREADY``-low row of ``doc/interface.rst`` holds again
       with row 77 and is unchanged
     - Documentation only
   * - 84
     - The text did not say which verifier state reset clears
     - Documentation
     - Reset clears the ready flags, first marks, entry flags, release
       registers, refusal turns and fault output. The buffers and the bypass
       data register are read only under a ready flag or a valid release
     - ``top_soak_reset``
   * - 85
     - Every port weight 1, ports 0, 2 and 3 reading, port 1 sending partial
       writes at a write cap whose B responses return about every 10 cycles.
       Topped up at every refill while capped, port 1 is positive at each
       return and picked at once, receives about 2.7 times the share owed to
       it over the cycles with room, and the other ports receive about 0.87
       of theirs
     - Major
     - A capped source is refilled by the cost of its candidate, a read or
       full write as backlogged and a partial write keeping its deficit.
       Lowest share of the other ports in the unit test
       ``cap_partial_share`` and in ``top_cap_partial_share``, and
       ``top_cap_return``, per rule: every capped source topped up 0.870,
       0.921 and 0.968, partial writes refilled as idle 0.920, 0.958 and
       0.968, every capped source kept 1.000, 0.985 and 0.764, the rule
       taken 1.000, 0.987 and 0.968. A capped source of partial writes of
       weight 2 or more, answered in step with the refills, still leaves the
       others about 0.81 to 0.87 under every rule tried (unit testbench)
     - ``top_cap_partial_share``, ``top_cap_return``, unit tests
       ``capped_refill``, ``cap_partial_share`` and ``cap_read_share``
   * - 86
     - ``top_cap_slots``: port 1 at weight 4 of 7 reads through slots at a
       read cap of 1. Every return leaves it backlogged for at least three
       cycles before the earliest grant, so it can receive at most 0.58 of
       its share, and 0.875 even with the handshake seen in its own cycle
     - Major
     - The specification counts a returned request from its earliest grant,
       four cycles after the handshake. The late path grants it in T+4 and
       the answer registers (rows 101 to 103) in T+5, so a port picked at its
       first chance is backlogged for at most one cycle per return. Port 1
       receives 2.831 of its share with two slots and 1.873 with eight, and
       1.907 in ``top_cap_slots_return``
     - ``top_cap_slots``, ``top_cap_slots_return``
   * - 87
     - The answer inputs passed through the per-slot next count, the compare
       with the cap and the slot select before the five-way deficit round
       robin, a long path from a unit input with 500 ps of input delay
     - Minor
     - a2 forms from registers the number of answers that each candidate's
       slot needs for room and compares the answers of the cycle with it
       last. The level table names the path from the answer inputs (24
       levels, a hand estimate, not synthesized)
     - ``cap_room_pick``, ``cap_answers_pick``, ``a_cap_rd``, ``a_cap_wr``
   * - 88
     - After a late pick a0 offers the slot as normal from the room
       registered before the pick. That candidate fails the exact cap check
       but counted as a candidate, so a topped-up port held back the refill
     - Minor
     - A normal or late candidate counts as a candidate only with cap and
       credit room by the exact checks, and one without cap room is refilled
       by the rule of row 85
     - ``a_capped_none``, ``a_eligible_counted``, ``capped_refill``
   * - 89
     - Two answers of one slot return its place while one read is queued.
       After that read is picked, a2 still holds the late candidate with an
       empty list, which counted as a candidate and could hold back the
       refill for up to three cycles
     - Minor
     - A late candidate counts as a candidate only while its list count is
       above the picks in flight
     - No directed test
   * - 90
     - A source whose late candidate has cap room but no credit room was
       refilled as having no candidate, although the specification owes a
       source that waits for credits its share, and whether a port was topped
       up or emptied depended on which of its late slots sat in a1
     - Minor
     - Such a source is refilled as backlogged and still does not hold back
       the refill
     - ``top_write_share``, ``top_fairness_debt``
   * - 91
     - With several capped slots of one source, a slot whose room returns
       through a0 has no late-first preference
     - Minor
     - The place of such a slot is offered from an answer register one cycle
       after the late path (rows 101 to 103) rather than through a0. In
       ``top_cap_slots`` a read waiting when its slot's room returns is
       granted 4.6 cycles after the R handshake with two slots and 4.9 with
       eight, against 5.0 and 7.3 through a0
     - ``top_cap_slots``, ``top_cap_slots_return``, unit test
       ``answer_slots``
   * - 92
     - The text did not say how many answers come in a cycle, which
       operations are answered, or whether a release or bind clears the cap
       count. A refused answer that lowered the count would leave the slot
       without room for good
     - Documentation
     - ``doc/design.rst`` gives one read and one write answer per port and
       cycle, up to four per count, answers only for operations counted at a
       normal pick, counts kept across a release and a bind, and the
       register and signal names. ``smie_arb_chk`` asserts that the answers
       never take a count below zero
     - ``cap_answers_pick``, ``a_cap_rd_floor``, ``a_cap_wr_floor``
   * - 93
     - The refill of a slot whose lists are late on their cap was not defined
     - Documentation
     - A slot with an entry in any list is refilled as backlogged. This
       differs from the requester rule for partial writes, and the text says
       that it only moves grants between the slots of one source
     - Documentation only
   * - 94
     - The text did not say how the a2 pointer moves at a late-first pick,
       whether late in a2 is the a1 flag, or whether a refill comes without a
       pick, and it claimed a positive balance at every return
     - Documentation
     - The pointer moves past the picked requester at every pick, late is the
       a1 flag, a refill comes only with a pick, and the balance is positive
       once a refill has come while capped from a deficit above minus the
       quantum
     - ``a_pick_in_tier``, ``a_late_first``
   * - 95
     - The a2 row of the stage table left out the answers, the grant path
       table said six-way, the refill text said a requester with credit, and
       the level table did not say which path its a2 figure counted
     - Documentation
     - Corrected in ``doc/design.rst``
     - Documentation only
   * - 96
     - With one buffer read per cycle for the four ports, a line that waited
       for its predecessor waits for the buffered reads of every port. Every
       port has 14 read pairs of one ID each, the memory returns the second
       line of every pair first, and the first lines reach the MAC output at
       0.9 lines per cycle, those of port 0 first. The last second line of
       port 0 is then counted 43 cycles, against the budget of 40 at 90% load,
       and 49 with 16 pairs
     - Major
     - The buffer has two banks of 64 x 512, one per port pair (16
       ``fakeregfile_64x64``), and each bank grants one read per cycle to its
       two ports in turn. The case measures 17 cycles. A line that waited for
       its predecessor is picked at most 187 cycles after it becomes eligible,
       above the budget, so the budget at 90% load rests on the latency runs
     - ``read_pair_latency`` in ``make test-wrv``, ``top_latency``,
       ``top_latency_mixed``, ``top_latency_reorder``
   * - 97
     - A port that held an entry with the first mark read such an entry at
       every grant, and a line of the port that arrived in a grant cycle was
       written with the mark. With a line of the granted port at the MAC output
       in every cycle, no port ever ran out of marks, so an eligible entry
       without the mark, its successors and a key-load drain of its slot
       waited for as long as the pattern lasted
     - Major
     - One turn per port over the verified entries, with and without the mark,
       chooses the entry read at a grant, and the mark decides only whether the
       port reads the buffer ahead of its fresh line. A marked entry is picked
       within 63 cycles of becoming eligible and an unmarked one within 187
     - ``read_marked_turn`` in ``make test-wrv``, ``a_verified_in_turn``,
       ``a_eligible_wait_bound``
   * - 98
     - The text said that no line of a port with room is written with the
       first mark. A line that is first in ID order and arrives in a grant
       cycle of its port is written with it, so the marks of a port fall only
       at grants without a line of the port
     - Minor
     - The text says so, and a line that is first in ID order is picked at
       most 63 cycles after room returns when it arrived during an
       ``RREADY``-low stretch or a burst answer, and at most 64 cycles after it
       leaves the MAC when it arrives later
     - ``read_release_classes`` in ``make test-wrv``, ``a_eligible_wait_bound``
   * - 99
     - The held-line bound W <= 127 + 31 x ceil(W / 46) gives 406 cycles to
       the pick and 408 to the R channel, not 437 and 439
     - Documentation
     - Derived again for two banks as W <= 31 x ceil(W / 46) + 32, which gives
       187 and 189
     - ``a_eligible_wait_bound``
   * - 100
     - "Pick" named both the choice of a port and the choice after the grant,
       although only the second may clear an entry and move a turn, and
       ``README.md`` still described four per-port buffers
     - Documentation
     - The text names the own pick and the final pick once and says that only
       the final pick clears an entry, moves a turn and enters the release
       register. ``README.md`` describes the two banks
     - ``a_read_at_grant``, ``a_verified_in_turn``, ``a_refusal_in_turn``
   * - 101
     - Weights 1, 255, 1 and 1, maintenance idle. Port 1 keeps 7 reads waiting
       over slots 40 to 47 at a read cap of 1, and ports 0, 2 and 3 each keep
       3 partial writes waiting. The R handshake of slot 41 comes in T while
       a2 holds slot 43 late. A partial write is picked at one token in T+1,
       the meter is empty in T+2 while the register holds slot 41, and slot
       41 is picked in T+3 and granted in T+6. With the meter empty about
       every other cycle, about half the answered picks slipped a cycle, and
       a cycle model gave port 1 0.76 of its share in its worst window at
       weight 255 and 0.89 at weight 16
     - Major
     - In a cycle in which an answer can load an entry, normal candidates of
       cost 2 other than a late one held in a2 are not eligible, at one token
       or two, because a pick of cost 2 leaves no token for the next cycle at
       either level. The condition is formed from registers per slot and
       selected by the answer slots (26 levels from the answer inputs), and
       it is skipped in the cycle after one, so answers in every cycle cannot
       hold partial writes off
     - Unit test ``answer_meter``, ``a_meter_reserve``
   * - 102
     - Port 1 R handshakes for slots 41 in T and 42 in T+1, both with reads
       waiting, and the meter empty in T+2. The answer of 42 replaced 41 at
       the end of T+2, 42 was granted in T+6, and 41 went back to a0, picked
       in T+4 and granted in T+7. Two answers of one class in one cycle lost
       a place in the same way, so the text that every returned place comes
       one cycle after the answer and is granted at most one cycle after its
       earliest grant was wrong
     - Minor
     - The read and the write register hold two entries each, a load takes the
       entry that is not in its first cycle, and the entry in its second cycle
       is offered first, so answers in consecutive cycles keep their places.
       The second of two answers of one class in one cycle goes through a0,
       and the text gives its grant in T+7
     - Unit test ``answer_consecutive``, ``a_answer_one_new``,
       ``a_answer_second``
   * - 103
     - Slot 40 at a read cap of 2 with both reads outstanding. After the
       handshake in T0 the late pick of slot 40 in T0+1 set the registered
       room bit without counting that pick, so the answer of the handshake in
       T0+1 did not load a register in T0+2 while a2 held slot 41, and slot 40
       was picked by a0 and granted in T0+7. A slot whose cap was lowered
       below its count, a list whose only entry was appended in the last
       cycle and an unusable slot loaded a register that could never pass
     - Minor
     - An answer loads an entry when, before the answers of the cycle, the
       count plus a counted pick in ``pick_q`` is at or above the cap, the
       next count is below the cap, the slot is usable, and the list has an
       entry to offer after the appends of the last cycle
     - Unit test ``answer_stale_room``, ``a_answer_load``
   * - 104
     - Slot 20 at a write cap of 1 with one write out. Port 1 sends full writes
       and port 2 partial writes on the slot. A B answer loads both write
       registers, port 2 is picked from its register, and port 1's register
       counted only a pick of its own list class, so its Write list passed the
       cap check and the count reached 2
     - Note
     - The room of an entry counts a pick of its slot under the same cap in
       ``pick_q``, from the count register of the slot, which Write and
       Partial share
     - ``a_cap_wr``, ``a_answer_room``
   * - 105
     - The text said that an answered candidate adds no level to the longest
       path of a2, while the late flag of a source depended on whether its
       held candidate passed its checks
     - Minor
     - A source offers its answer entries ahead of its held candidate, so its
       late flag is the held candidate's late bit or a passing entry and
       waits for no check of the held candidate. The level table gives the
       paths from the answer registers and through the reserve
     - ``a_late_first``, ``a_offer_order``
   * - 106
     - The offer order of a source did not say that an answered candidate is
       offered only when it passes its checks, so a failing entry could hide
       a held late candidate whose room returns in the cycle
     - Note
     - An entry is offered only when it passes, and the held candidate
       otherwise
     - ``a_offer_order``
   * - 107
     - The text gave the other ports about 0.81 to 0.87 of their share beside a
       capped source of partial writes, and at least 0.91 beside a capped
       reading port, from the share definition that counted only backlogged
       sources and placed no earliest grant after an answer
     - Documentation
     - The bounds are derived again under the present definition, in which a
       returned request has work from T+1 and is backlogged from T+4: at least
       0.908 beside reads or full writes and about 0.79 beside partial writes
       of weight fraction near 0.42, below the 0.90 of the specification
     - Documentation only
