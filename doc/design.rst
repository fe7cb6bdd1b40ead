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
       ``smie_ingress_order``, ``smie_ingress_rr``
     - AXI4 slave. Trackers, arrival queue with timestamps, burst answers, per-ID
       response order, R and B output buffers
   * - Op table
     - ``smie_optable``, ``smie_optable_merge``, ``smie_optable_queues``
     - Merge of five sources, 256 entries, hazard and ID links, queues per
       source, slot and channel, grant stage, refusal output, completions
   * - Arbiter
     - ``smie_arb``, ``smie_arb_source``
     - Two-level deficit round robin, refusal picks, caps, credits, MAC-slot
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
     - ``smie_rverify``
     - Read response buffer, release pick with bypass, poison, fault filing
   * - Downstream port
     - ``smie_dnport``
     - AXI4 master. AR queue, read and write limits, R slice, AW and W issue, B
       handling, write error records
   * - Fault queues
     - ``smie_faultq``
     - Per-domain record queues, two filing ports, overflow and drop counters
   * - Registers
     - ``smie_regs``, ``smie_regs_pkg``
     - APB slave, eight pages, command sequencing, interrupts
   * - Initializer, scrubber, correction search
     - ``smie_init``, ``smie_scrub``, ``smie_search``
     - Maintenance jobs sharing the maintenance source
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
an arrival never waits for room. The merge compares the timestamps of the five
source heads with a wrap-safe subtraction, takes the oldest, and breaks ties by
lower source. Within one port a write arriving in the same cycle as a read is
presented first. The wrap-safe compare gives the limit on waiting arrivals
stated in ``doc/interface.rst``.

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

The merge takes two stages. Stage 0 allocates the entry and compares against the
registered table, and stage 1 writes the entry, its links, its refused mark and
its place in the queue. Stage 0 therefore forwards three events of its own
cycle: an arrival in stage 1 with the same line or ID group is a predecessor, an
entry completing in this cycle is no hazard predecessor, and an entry popped by
the grant stage in this cycle is no ID predecessor. Stage 1 drops a link whose
predecessor completes (hazard) or is popped (ID) in its cycle, and a pop of a
queue's last entry together with an append leaves the new entry as head and
tail. The refused mark is needed for safety as well as progress, because the
registered live query can miss an entry still in the merge stages when a
release frees its slot. The models behind these rules are described in
``doc/ordering.rst``.

Entries wait in FIFO queues threaded through the table, one per source, slot
and channel, 640 queues in all. The read channel holds OP_READ, OP_SCRUB and
OP_RAW and the write channel holds the kinds that need a write-queue entry. The
split keeps a write that waits for a write-queue credit from blocking the reads
of its slot. It changes no ordering rule, because same-line order is kept by the
hazard links and the AXI read and write channels are not ordered against each
other. A queue's head is ready when it has no unfinished hazard predecessor and
no ungranted ID predecessor. A hazard successor is woken when
its predecessor completes, and an ID successor when its predecessor is picked.

=============================  ================================================
Completion event               Operations completed
=============================  ================================================
Downstream R accepted by MAC   READ, SCRUB, RAW (``dnport_optable_cpl_rd``)
Downstream B                   WRITE, PWRITE, INIT, WBACK (``cpl_wr``)
Partial write fails its read   PWRITE (``wpath_optable_cpl``)
Refusal output                 Every refused operation
=============================  ================================================

Up to four completions are taken per cycle. The op table answers the key store's
release query with ``optable_keystore_slot_live``, which is set while a valid
entry of the queried slot without the refused mark exists.

Arbiter
~~~~~~~

The arbiter picks one queue head per cycle in three registered stages. The
first registers the eligibility of every queue. The second (``smie_arb_source``,
one per source) chooses a slot and channel of its source, and the read and write
heads of a slot take turns and share the slot's deficit. The third chooses the
source and checks caps, credits, meter, hold and usable exactly against the
picks still in flight. A queue picked in either of the two previous cycles is
masked, because its new head is not yet known, so one queue is picked at most
every third cycle.

A head whose slot is not usable (unbound, without a key, or closing) or that
carries the refused mark is picked as a refusal, ahead of normal picks and in
round-robin order, without weight, cap, credit or meter. It still needs a ready
head, so it waits for its hazard and ID predecessors like any operation. A
normal pick needs all of these:

- a ready head of a usable slot without a key-load hold,
- room under the slot's cap (``max_rd`` for OP_READ, ``max_wr`` for OP_WRITE and
  OP_PWRITE, maintenance not capped),
- the credits of the operation kind (see `Credits and reservations`_),
- at least one token in the MAC-slot meter,
- ``keystore_arb_tweak_block`` low.

Among normal candidates the first level picks a source by deficit round robin
over the port and maintenance weights, and the second level picks a slot of that
source by deficit round robin over the slot weights. Both levels charge the
MAC-slot cost of the picked kind (``op_mac_cost``: 2 for OP_PWRITE, 0 for
OP_RAW, 1 otherwise). A positive balance is kept up to one quantum when a source
or slot runs dry.

The meter gains one token per cycle up to a cap of 2. Any head is eligible
while the meter holds at least one token, and the full cost is subtracted at the
pick, so the count can reach -1. A partial write therefore competes on equal
terms with single-cost operations and is not starved by them, and over any
interval the MAC pipeline is offered no more lines than it can take plus the
cap.

Grant path
~~~~~~~~~~

==========  =================================  =================================
Stage       Register                           Work
==========  =================================  =================================
a0          ``queue_*_a1_q`` (arbiter)         Per-queue eligibility from heads,
                                               slot state, caps and credits
a1          ``pick_q`` (``arb_optable_pick``)  Meter, refusal first, two-level
                                               DRR pick
g0          ``grant_op_g1_q`` (op table)       Head entry of the picked queue,
                                               ID wake-up
g1          ``optable_tweak_grant`` or         Context with the slot's domain
            ``optable_refuse``                 and generation of this cycle
t0          ``key_ctx_s1_q`` (tweak)           Key RAM read of the slot
t1 to t10   ``round_state_q[1..10]``           Whitening with round 1, rounds 2
                                               to 10, key step beside each
t10 out     tweak RAM write, FIFO push         {T, context} at the op index,
                                               AR queue or write-tag queue
==========  =================================  =================================

A grant reaches the AR queue or the write-tag queue 13 cycles after its pick
cycle. A refusal leaves at g1 to the read verifier (reads) or the write path
(writes), and the entry completes in the same cycle.

MAC pipeline
~~~~~~~~~~~~

The MAC input takes one line per cycle, merges first, then returned lines, then
write tags, and takes none while ``keystore_mac_block`` is high. The line data,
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

The added latency of a read is counted from the cycle of the downstream R
handshake to the first cycle in which the response is valid on the upstream R
channel. The registers on that path are listed below.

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

An unloaded read is released 24 cycles after its downstream R handshake, within
the budget of 26. The release pick of the read verifier looks at the fresh MAC
output in the cycle it appears and sends it straight to the release register
when its port has room and its tracker is first in ID order, so the response
buffer adds no cycle. Under load a returned line can wait in the R slice while a
partial-write merge takes the MAC input, and a verified line can wait for the
release pick, which serves one response per cycle over all ports. Returned lines
outrank write tags at the MAC input, and the meter keeps the offered load at or
below one line per cycle, so these waits stay short. The budget at 90% load is
40 cycles, and the latency run measures it.

Write path
~~~~~~~~~~

W beats of the four ports share one write port into the write data buffer,
round robin, one beat per cycle. The buffer is indexed by {port, write tracker},
and a beat does not wait for room. The write-tag queue holds granted OP_WRITE,
OP_INIT and OP_WBACK contexts. Its head reads the buffer (an init line uses zero
data without a read) and is offered to the MAC as a write tag.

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

An OP_READ line at the MAC output writes its response entry, indexed by
{port, read tracker}, and a refused read marks its entry ready with SLVERR and
zero data. The release pick serves one response per cycle among ready entries
whose tracker is first in ID order and whose port's R output buffer can take
two more responses. The response is OKAY with poison 0 when the tag is equal,
the generation current and there was no downstream error, and SLVERR otherwise,
with poison set when the tag or the generation failed. Faults of all MAC
output kinds are filed from here (READ, PWRITE, SCRUB, DN_READ), and the
downstream port files DN_WRITE.

Downstream port
~~~~~~~~~~~~~~~

The AR queue (16 entries) issues reads while fewer than 128 are outstanding. The
R register slice feeds the MAC input and back-pressures the memory only when the
MAC input is given to a merge or blocked for a key write. The slot of each read
is kept by op index from AR issue. Tagged lines from the write queue are split
into independent AW and W queues and issued while fewer than 64 writes are
outstanding from AW to B. Slot, domain and line of each write are kept by op
index from AW issue, so a BRESP error can be filed to the right domain.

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
further grant.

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
                        valid, waits until the op table reports no live
                        unrefused entry of the slot, clears bound and closing
Zeroization             After reset, writes zeros into all 64 rows of each
                        copy, then raises ``keystore_top_ready``
======================  ========================================================

Each page can have one key store command in progress, so up to eight run at
once. The register block hands a command over as soon as its page issues it, one
per cycle, round robin over the pages issuing in the same cycle, and the key
store checks it against the slot table in that order. Each slot drains on its
own counter, so a master that stops taking R delays only the commands of the
slots it reads. Slots that have drained queue for the key RAM write in the order
they finished (lower page first in one cycle), and the key store writes the
copies for one slot at a time with the block protocol above. A release then
waits for the op table's live report of its slot, and the query visits the
releasing slots in turn. The key store reports at most one completion per cycle,
naming the page.

Maintenance source
------------------

The initializer, the scrubber and the correction search present their
operations through one arbitrated request port, source 4 of the op table. The
initializer issues one OP_INIT per line of its job, in ascending order. The
scrubber issues one OP_SCRUB per ``SCRUB_INTERVAL`` cycles while enabled. The
search issues one OP_RAW for its line and, on a fixed result, one OP_WBACK with
the corrected data. The maintenance weight sets the share of the source.

Correction search
~~~~~~~~~~~~~~~~~

The search engine has two block pipelines under K1 and one final pipeline under
K2, ten round stages each, and a separate copy of the keys. After the raw read it
computes T and the four unflipped block outputs E_i in a short prologue. A
candidate that flips bits in some blocks needs new E_i only for those blocks.
Pipeline B computes, every cycle, the block that holds the innermost flipped
bit. Pipeline A runs ahead and computes the sums of the outer flipped bits'
blocks once per outer index set, and these wait in a small FIFO. The final
pipeline takes one lane sum per cycle, so one candidate is tested per cycle at
every weight, apart from a bounded bubble when the outer indices change. The
acceptance test and the result rules are given in ``doc/interface.rst``.

A job keeps a stale flag from its raw read's grant. The flag is set by a grant
of OP_WRITE, OP_INIT or OP_WBACK to the job's line, by a passing MAC output of
an OP_PWRITE (``merged`` clear) to the line, and by the hold or closing flag of
the job's slot. A refusal does not set it. The arbiter picks the write-back of
a stale job as a refusal, so nothing is written. A release of the slot ends a
searching job at once.

Jobs of different domains take turns of 4,096 candidates. The pipelines are
drained at a turn boundary only when another job is waiting. A weight-2 job
tests 1 + 512 + 130,816 = 131,329 candidates. With the raw read (about 140
cycles) and the prologue and drain (about 40 cycles) it takes about 131,500
cycles, within the target of 135,000.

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
     - 16
     - At pick of OP_READ, OP_PWRITE, OP_SCRUB, OP_RAW
     - When the AR leaves the queue
   * - Write-tag queue credit
     - 16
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
     - At AW issue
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

A partial write holds its write-queue credit through its read, and no
downstream write credit, so partial writes waiting on the memory do not block
other ports' writes. Full writes need about 58 of the 64 downstream write
credits at 0.475 writes per cycle with a 120-cycle memory.

RAMs
----

Arrays of 4,096 bits or fewer are flops. Larger arrays sit behind
``smie_ram_1p`` and ``smie_ram_1r1w``, which map to the ASAP7 macros below in
layout and carry behavioural models for simulation.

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
     - ``fakeregfile_32x46`` x 12
   * - Downstream write queue, line, tag and context
     - 64 x 646
     - 1R1W
     - ``fakeregfile_64x64`` x 11
   * - Downstream write context
     - 256 x 43
     - 1R1W
     - ``fakeregfile_128x64`` x 2
   * - Read response buffer
     - 128 x 512
     - 1R1W
     - ``fakeregfile_128x64`` x 8
   * - Fault queues, one bank per filing port
     - 2 x 128 x 50
     - 1R1W
     - ``fakeregfile_128x64`` x 2

Build options
-------------

``SMIE_HAS_SEARCH`` and ``SMIE_HAS_SCRUB`` are parameters of ``smie_top``.
Without the search there is no ``smie_search`` and no search key copy. Without
the scrubber there is no ``smie_scrub``. The effect at the registers is given in
``doc/interface.rst``. CI lints and tests the default build and the minimal
build with both set to 0.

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
   * - Queue order
     - Grant of the older entries of the same (source, slot, channel) queue
   * - Refusal pick
     - The two links above and nothing else
   * - Normal pick
     - Hold, cap, credits, meter and tweak block
   * - Granted operation
     - Downstream responses and the MAC, which does not stall
   * - Upstream response
     - Older same-ID responses of the port, and the master's READY
   * - Key load or release drain
     - Granted operations of the slot passing their last key use
   * - Release completion
     - Entries of the slot merged before the release

The link and queue waits point only to older entries. The resources of a normal
pick are held only by granted operations, and a granted operation needs no
further grant to finish. The MAC input serves merges, then returned lines, then
write tags, and since the meter limits grants to one MAC slot per cycle plus its
cap, none of them waits without bound. A granted read's response waits only for
older same-ID reads of its port, which the ID link has granted before it, so
the same-ID rule serves progress as well as latency. A hold
blocks only ungranted operations of its slot and ends when the granted ones have
passed their last key use. A release turns each ungranted operation of its slot
into a refusal, and operations merged after it carry the refused mark and are
not counted, so a master that keeps naming the slot cannot stall it.

The oldest live operation therefore waits for nothing but resources held by
granted operations, which finish without further grants, and it is granted or
refused and completes. By induction all operations complete. The read of a
partial write takes no entry, and the write cannot wait on itself. A write
arrives only with all its data, and a master that holds back W data behind a
read's response blocks only its later writes. The argument assumes that the memory answers all requests
and that the masters accept R and B responses eventually.
