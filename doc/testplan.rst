Test plan
=========

The top-level testbench (``dv/tb``) drives the four upstream ports, the APB
port and a memory model with a bit-error injector behind the downstream port.
A transaction-level reference model predicts every response, fault record and
command result, and a scoreboard compares them. Tests are chosen with
``+TEST=<name>`` on one Verilator build per configuration and run from random
initial state with assertions on. ``mk/dv.mk`` lists every test with its seed.
A test ends with a PASS or FAIL line. It is stopped at 50 errors, when the
register interface hangs, or at its cycle watchdog, and with
``+stop_at_failure`` at its first error. The waits of a test for a request to
be taken, for an answer and for the reads in flight to return have cycle bounds
of their own, and a wait that passes its bound is an error.

Data path tests
---------------

``model_vectors`` runs first and drives no design. It checks the AES model of
the testbench against the 1,036 AES vectors, and its tweak and tag construction
against the 3,000 tag vectors, of ``dv/tests/cases``, which
``scripts/gen_vectors.py`` writes with Python's cryptography package
(``make crypto-vectors``). Every other test relies on that model.

Each test below ends by waiting until every request is answered and then
compares the memory contents and the fault records of all eight domains with
the model. The tests marked so also run on the minimal build.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and checks
   * - ``top_port0`` to ``top_port3``
     - 300 requests on one port alone, half of them writes and a tenth of the
       writes partial, over two slots, the second with caps of 4 reads and 2
       writes. The memory answers after 40 (reads) and 30 (writes) cycles with
       30 cycles of jitter, the master takes responses in 70% of the cycles
       and the memory is ready in 80%. ``top_port0`` also runs on the minimal
       build and is the gate-level test
   * - ``top_random_mixed``
     - 400 requests per port over eight slots of three domains with different
       weights and caps, 45% writes of which 15% are partial, on six IDs, with
       memory jitter and ready rates of 80% upstream and 85% downstream. Four
       lines carry a data or tag flip, and requests of an unbound slot are
       mixed in, none of which may reach the memory. Default and minimal builds
   * - ``top_random_init``
     - ``top_random_mixed`` with ready rates of 50% upstream and 60%
       downstream
   * - ``top_read_after_write``
     - On every port a write, a read of its line on the same port and one on
       the next port. Then eight write and read pairs of one line on one ID,
       rotating over the ports
   * - ``top_read_behind_write``
     - A write, two reads, a second write and a third read of each of four
       lines from different ports, with a write latency of 300 cycles, so that
       the reads wait behind the writes
   * - ``top_order_same_cycle``
     - A write of a fresh line on one port and a read of it on another, for
       every ordered pair of ports, with the AR offered 0, 1, -1 and then 2
       cycles after the AW until both arrive in one cycle. Then the same on
       one port, a write whose AW is taken before the read's AR and its W beat
       after it, and a write whose W beat is taken in the cycle of the read's
       AR, each on every port alone and on ports 0 and 3, 3 and 0, 1 and 2,
       and 2 and 1. Every attempt is checked against the arrival cycles seen
       at the ports, apart from the model. The read returns the written data
       when the write arrived in an earlier cycle, or in the same cycle on a
       lower port or on the same port, and the old data otherwise. A case whose
       timing is never reached fails. Default and minimal builds
   * - ``top_bit_flip``
     - Reads of lines with one data flip, one tag flip, two data flips, one
       data and two tag flips, and four data flips give five answers with
       SLVERR, poison and a READ record. Intact lines read OKAY. Default and
       minimal builds
   * - ``top_fault_overflow``
     - ``irq[2]`` rises with the first records and falls when the queue is
       popped empty. 21 more records leave 16 queued, OVERFLOW set and 5
       drops, while domain 6 holds its one record
   * - ``top_unbound_slot``
     - Reads, full writes and partial writes of an unbound slot and of a bound
       slot without a key, among requests of a usable slot, are answered with
       SLVERR and never reach the memory
   * - ``top_burst``
     - 24 read and write bursts of 2 to 8 beats between single requests with
       the same IDs on four ports. No line of a burst reaches the memory
   * - ``top_key_reload``
     - ``key_load`` of a slot while at least 16 of its 20 reads are in flight
       at a read latency of 250 cycles. Every read returns OKAY. Afterwards a
       line written under the new key passes and an older line fails. Default
       and minimal builds
   * - ``top_partial_write``
     - Two partial writes and a read of each of eight lines from different
       ports. Partial writes of a line with a data flip and of one with a tag
       flip are answered with SLVERR and file PWRITE records. Default and
       minimal builds
   * - ``top_w_dep_read``
     - On every port a write whose W data the master sends only after a later
       read has returned, once to another line and once to the same line with
       the same ID. The read is not held back by the write
   * - ``top_unbound_first_cycle``
     - Requests of a free slot right after reset are refused. Then requests of
       the free slot and of a usable slot alternate on one line, and the
       refusals keep the line's order
   * - ``top_bind_refused``
     - ``slot_bind`` with a weight, read cap or write cap of zero, from a page
       other than the host page, or to a second domain is refused, and a bind
       to the same domain updates the slot. ``port_weight`` with a weight of
       zero or port 5 is refused. ``SLOT_STATUS`` shows the binding only on the
       host and owner pages, and requests of the refused slots are answered
       with SLVERR
   * - ``top_release_rebind``
     - ``slot_release`` of a slot with caps of 1 while at least 8 of its
       requests are open, then a bind to another domain with a new key. The
       old lines fail under the new key, and a line written by the new owner
       reads OKAY
   * - ``top_release_rebind_now``
     - Four rounds in which a slot of domain 3 with a weight of 1 and caps of 1
       holds 16 reads and 8 writes, is released 10, 40, 120 or 300 cycles after
       they were issued, and is then bound to domain 5 and loaded, each command
       a single CMD write issued as soon as the one before completes. Domain 5
       at once writes the lines that domain 3 reads. Every request of domain 3
       is refused or performed under its own key, none of its lines is read or
       written in memory after the release completed, no line is tagged under
       domain 5's key, and at least one request is refused
   * - ``top_refused_between``
     - On each of eight lines, requests of an unbound slot and a partial write
       of a slot without a key between a write and a read of a usable slot.
       The refusals keep their place and the read returns the written data
   * - ``top_release_busy``
     - ``slot_release`` of a slot while its master keeps issuing requests. The
       release completes, and the later requests are refused
   * - ``top_refuse_mark``
     - ``slot_release`` kept in progress by a read that its master holds, with
       line x held at the memory by a write of another slot. Requests merged
       during the release are refused with zero data and poison 0, and the
       release completes without waiting for the read queued behind line x.
       A read granted while the slot is free is refused, and a read, a write
       and a read of line x that arrive while it is free wait behind line x.
       The slot is then bound to another domain with the keys of the other
       slot and line x let go: the read merged during the release is still
       refused, and the three later requests run under the new binding and
       return OKAY with the data of the line. No refused request reaches the
       memory. Default and minimal builds
   * - ``top_pwrite_progress``
     - Port 0 offers 150 partial writes while ports 1 to 3 offer 800 reads and
       full writes each at a memory latency of 120 cycles. At least 40 partial
       writes must be answered before the other ports finish
   * - ``top_keyload_rready_stall``
     - A master holds RREADY low on a verified read of one slot. A
       ``key_load`` of another slot completes once that slot's own reads are
       answered, while the ``key_load`` of the held slot waits until the read
       is taken 3,000 cycles later. The same for ``slot_release``
   * - ``top_reset_mid``
     - Reset in the middle of an APB ``key_load``, with requests open on every
       port and downstream. No port is ready and no valid output or ``irq`` is
       high during reset and zeroization. A read and a write on every port and
       an APB read offered then complete in the first ready cycle, and the
       requests are refused because every slot is free. The same keys and
       traffic follow. Default and minimal builds
   * - ``top_first_cycle``
     - No port and no PREADY is ready while ``rst_n`` is low, and no AR or AW
       is taken within 64 cycles after ``rst_n`` rises, while the key store
       zeroizes. The requests offered at the release are then refused, because
       their slots are free, and normal traffic follows. Default and minimal
       builds
   * - ``top_dn_error``
     - RRESP errors on three reads and BRESP errors on two writes among reads
       of another slot, with their DN_READ and DN_WRITE records
   * - ``top_keyload_queued``
     - ``key_load`` of a slot with a read cap of 1 while its master holds
       RREADY low on a verified read and three more reads wait at the cap. The
       load waits for the held read, which returns OKAY, and the three reads
       then run under the new key and fail with SLVERR, poison and a READ
       record. ``fault_pop`` and ``port_weight`` complete while the load
       waits. A read behind a same-line write whose downstream B the memory
       holds reaches the memory only after that B, and a ``key_load`` written
       while it waits makes it fail the same way. Default and minimal builds
   * - ``top_dn_resp_codes``
     - SLVERR, EXOKAY and DECERR in turn as the downstream response of reads
       of an intact line and of a line with two tag flips, of the read and of
       the write of partial writes, of a full write, of an init line and, in
       the builds that have them, of a scrub read and a raw read. Each is an
       error with the answer, poison and record of the error table, and the
       job of the raw read ends NONE. Two reads are answered with RLAST low,
       which the engine does not check. Default and minimal builds
   * - ``top_reset_state``
     - Reset in mid-traffic with the registers and queues away from their
       reset values (weights, interrupt enables, a full queue with drops, a
       popped record, a correction result, arguments, staged keys, the scrub
       interval and bound slots), once for 8 cycles and once as a 4 ns pulse
       between two clock edges. ``m_axi_rready`` and ``m_axi_bready`` are low
       while ``rst_n`` is low. An APB write and an AR and AW of every port
       offered in zeroization complete in the first ready cycle, and the
       requests are refused with zero data and poison 0. Every register of
       every page then reads its reset value, every slot is free, every queue
       is empty and ``irq`` is low, and a KEY_LOAD without staging loads zero
       keys. Default and minimal builds

``top_model_m1`` to ``top_model_m8``, ``top_model_m10`` and ``top_model_p1`` to
``top_model_p6`` are the directed tests of the model counterexamples of the
same names in ``doc/ordering.rst``. Cases M9, P7 and P8 are tested by
``top_model_p5`` and the op table unit tests ``p7_consecutive`` and
``p8_same_id_burst``.

Upstream protocol
~~~~~~~~~~~~~~~~~

The tests below run a port monitor beside the scoreboard. In every cycle it
checks on each upstream port that an offered R or B stays unchanged until its
handshake, that no AR is taken while 32 reads of the port are open and no AW
while 16 writes are open, and that no W beat is taken before its AW, an AW of
the same cycle counting first. A request is open from its address handshake to
the handshake of its last response beat. Downstream it checks that AR, AW and W
stay unchanged until they are taken and carry one beat of 64 bytes, INCR, every
strobe and WLAST. In ``top_axi_trackers`` the monitor also requires ARREADY and
AWREADY whenever the port has a free tracker, so a tracker freed by a response
must be taken in the next cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and checks
   * - ``top_axi_bursts``
     - Read bursts of 2 to 256 beats, with every AxSIZE and AxBURST and
       unaligned addresses, between single reads of their ID, and write bursts
       of 2 to 256 beats, with RREADY at 50%. Every burst is answered SLVERR, a
       read burst with AxLEN+1 beats of zero data and RUSER 0 and nothing else
       of the port between them, and no burst line reaches the memory. Bursts
       of an unbound slot are answered the same way. A read burst and a write
       burst behind slow requests of their ID are answered after them and
       before the next request of the ID. The W beats of one write burst wait
       400 cycles for its AW, and bursts between a write and a read of one line
       change nothing
   * - ``top_axi_fields``
     - Writes and reads with each of the eight AxSIZE and four AxBURST values
       and with unaligned addresses, on slots 0 and 63, on the first and last
       lines of the address space and on lines above 4 GB. Partial writes with
       each single-byte strobe, all strobes but one, none, alternating, halves
       and scattered patterns, some with a narrow size and an unaligned
       address, each followed by a read of its line. Every request is answered
       OKAY, a partial write reads and writes its line once and a full write
       only writes it
   * - ``top_axi_trackers``
     - A port with RREADY low takes exactly 32 of 36 reads, and each R taken
       lets exactly one more read in. The same for 16 of 20 writes with BREADY
       low, whose lines reach the memory meanwhile and read back from another
       port. 16 writes whose W is withheld for 1,500 cycles hold the write
       trackers without arriving, while reads of the port go on. Read bursts
       of 4 beats hold their trackers until their last beat, and write bursts
       take every W beat and a write tracker each
   * - ``top_axi_id_order``
     - On every port, reads of one ID with a read held 800 cycles at the
       memory, a refusal, a failing line and a passing line are answered in
       that order, and a read of another ID is answered first. The same for
       writes with a slow partial write, a refusal, a full write and a failing
       partial write, and for reads of IDs 0 and 255. A write overtakes a held
       read of its own ID. Then 120 requests per port on three IDs mix these
       outcomes with a memory jitter of 200 cycles, and each ID is answered in
       order
   * - ``top_axi_backpressure``
     - 250 requests per port, 45% of them writes with the AW or the W delayed,
       while the masters' RREADY and BREADY rates change between 0 and 100%
       every 150 to 350 cycles. Each port must see held R and B and W waiting
       for its AW. Then port 1 holds 32 reads and 16 writes with both ready
       signals low, and the other ports finish 100 requests each, among them a
       read of the line of a write whose B port 1 holds
   * - ``top_wready_wvalid``
     - Ports 1 and 3 each have an accepted AW and WVALID low, with the W-beat
       round robin in its reset state, which favours port 1. In the cycle after
       the AW handshakes both WREADY must be high. Port 3 then raises WVALID 2 ns
       after the edge and port 1 raises it 1 ns later, and neither WREADY may
       change in between. Both beats must be taken at the next edge. Then 16
       writes on port 1, and 12 on each port, have every AW taken before any W,
       and their W beats must be taken within 16 and 48 cycles. Default and
       minimal builds
   * - ``top_axi_comb_paths``
     - 150 requests per port, reads, full and partial writes and 5% bursts,
       with AW or W delayed and 70% ready on both sides. In every cycle each
       AXI output of the four upstream ports and the downstream port is taken
       before and after the masters, the memory and the APB driver change
       their inputs 1 ns after the edge. After the falling edge every AXI
       input is changed and restored, all together and then one at a time.
       No output may change between two edges. Default and minimal builds

Targets
-------

Unless a test says otherwise, the target tests run the memory model at 120
cycles for reads and writes, without jitter, answering in order and never
stalling, and the upstream masters always take their responses. Every request is still checked against the
reference model. Each test prints one line with its figure and the target, and
fails when the figure misses it.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - Figure
     - Target
   * - ``top_throughput``
     - Lines per cycle over 20,000 full-line reads and writes at random
       addresses, four ports
     - At least 0.95
   * - ``top_throughput_pool``
     - The same figure with addresses from 1,024-line pools
     - None, reported beside ``top_throughput``
   * - ``top_latency``
     - Cycles from the first downstream RVALID of a read to its first upstream
       RVALID, unloaded and at 90% load, and the load the ports accept
     - At most 26 and 40 cycles, at least 0.88 lines per cycle accepted
   * - ``top_latency_mixed``
     - The same at 90% load with reads and full-line writes offered in turn
       every 100 cycles
     - At most 40 cycles, at least 0.88 lines per cycle accepted
   * - ``top_latency_reorder``
     - The same on 16 IDs, four runs with a memory that returns due lines in a
       random order and one with a memory that returns them in order
     - At most 40 cycles in every run, an accepted load at most 0.02 below the
       offered load
   * - ``top_refusal_flood_release``
     - The same while port 0 floods reads of an unbound slot beside reads of
       its own slot, with a memory that returns due lines in a random order,
       and the cycles of a ``slot_release`` of port 0's slot
     - At most 40 cycles, the release completed within a watchdog of 5,000
       cycles
   * - ``top_latency_held``
     - The latency at 90% load with reads alone on four IDs per port, in
       periods of 128 cycles that start together on all ports. The memory
       answers the first read of each ID in a period 80 cycles late and every
       other read after 10 cycles, due lines in a random order, so that most
       reads wait verified for their predecessor. A read counts as held when
       its predecessor is answered more than 24 cycles after its own line was
       offered. The worst and the 99th percentile are printed per port, for all
       reads and for the held ones, with the most held reads of all ports valid
       in any 40 cycles
     - At most 40 cycles, an accepted load at most 0.02 below the offered
       load, at least half of the reads of every port held
   * - ``top_latency_held_burst``
     - The same with the first reads of a period on all four ports held until
       40 cycles after the period ends, so that they leave the memory back to
       back and the held reads of all ports are released together
     - As for ``top_latency_held``
   * - ``top_latency_held_pairs``
     - The latency of 20 rounds in which every port keeps 14 pairs of reads
       in flight on the slots and the 10-cycle memory of
       ``top_latency_held``, the two reads of a pair on one of IDs 0 to 13. The reads of a round arrive at 0.9 lines per
       cycle over the four ports, the first read of each pair before its
       second. The memory answers every second read once due and then the
       first reads in a set order, nine lines in every ten cycles. They start
       with the 14 of a lead port and continue with the other ports in turn,
       and the lead port changes with each round. A round starts once the
       previous one is answered, because its 28 reads per port leave too few
       of the 32 trackers for the next, so the load over the run stays well
       below 0.9. The worst is printed per port and per place in the order, for
       first and second reads apart
     - At most 40 cycles, the reads of every round accepted at least at 0.88
       lines per cycle, every second read counted from the R handshake of its
       first
   * - ``top_release_backpressure``
     - The latency per port in the measured phases of three rounds, on all
       four ports and then on one port of each bank beside a stressed port,
       and the cycles each port takes to drain after a stall of every port
     - At most 40 cycles, every measured port accepting its placed load less
       0.005 lines per cycle, every port drained within its bound
   * - ``top_release_bursts``
     - The same with more and longer read bursts and with RREADY stretches on
       ports 1 and 3 alone
     - As for ``top_release_backpressure``
   * - ``top_fairness``
     - Lowest ratio of received to owed MAC slots of ports 1 to 3 over every
       window of 10,000 cycles while port 0 floods
     - At least 0.90
   * - ``top_fairness_debt``
     - Lowest ratio of received to owed MAC slots of port 1 (weight 1) over
       every window of 10,000 cycles after the other sources join, following
       20,000 cycles of partial writes alone
     - At least 0.90
   * - ``top_hot_line``
     - Rate of the other lines of a port with a hot line, over their rate
       without it
     - At least 0.80
   * - ``top_rate_one_class``
     - Downstream lines per cycle over 5,000 cycles with reads alone, and again
       with full writes alone, four ports
     - At least 0.98 for each class
   * - ``top_rate_weights``
     - Lowest ratio of received to owed MAC slots of every port over every
       window of 10,000 cycles, reads alone, port weights 1, 1, 1, 4 and then
       drawn from 1 to 4
     - At least 0.90
   * - ``top_refusal_flood``
     - Fewest lines of port 2 (weight 2) in a window of 10,000 cycles while
       every read of port 0 is refused, and the lowest ratio of ports 1 and 3
     - At least 3,600 (0.36 per cycle), and at least 0.90
   * - ``top_maint_weight``
     - Init lines per cycle of an ``init_range`` of 1,500 lines at maintenance
       weight 4 while the four ports are busy
     - At least 0.45
   * - ``top_refusal_share``
     - Ratio of the MAC slots received by the writes of a port to the share
       that its refusals leave them, over 3,000 cycles
     - At least 0.90
   * - ``top_cap_return``
     - Lowest ratio of received to owed MAC slots of every port over every
       window of 10,000 cycles, with one port under a read cap of 4
     - At least 0.90
   * - ``top_cap_partial_share``
     - Lowest ratio of received to owed MAC slots of every port over every
       window of 10,000 cycles, with one port under a small write cap and then
       a small read cap
     - At least 0.90
   * - ``top_refusal_debt``
     - Lowest ratio of received to owed MAC slots of port 1 (weight 1) over
       every window of 10,000 cycles, through 20,000 cycles of refused reads
       and the 20,000 cycles of served reads after them
     - At least 0.90
   * - ``top_refusal_closing``
     - Lowest ratio of received to owed MAC slots of ports 1 to 3 over every
       window of 10,000 cycles while port 0 releases and binds one slot again
       and again and floods another
     - At least 0.90
   * - ``top_cap_slots``
     - Lowest ratio of received to owed MAC slots of every port over every
       window of 10,000 cycles while port 1 (weight 4) reads through slots at a
       read cap of 1, with two slots and with eight
     - At least 0.90
   * - ``top_cap_slots_return``
     - Lowest ratio of received to owed MAC slots of every port over a run of
       14,000 cycles while port 1 (weight 4) reads through eight slots at a
       read cap of 1
     - At least 0.90
   * - ``top_cap_random``
     - Lowest ratio of received to owed MAC slots of every port over every
       window of 10,000 cycles in each of three phases of random traffic through
       slots with caps of 1 to 3, with random port weights
     - At least 0.90
   * - ``top_cap_random_change``
     - As ``top_cap_random``, with the caps of a random slot set again by
       command every 150 to 450 cycles
     - At least 0.90
   * - ``top_write_share``
     - Lowest ratio of received to owed MAC slots of port 2 (weight 2, full
       writes alone) over every window of 10,000 cycles while the other ports
       keep the MAC input busy with returned lines, with a steady memory and
       with one that pauses its reads
     - At least 0.90

Throughput
~~~~~~~~~~

Each port offers 5,000 requests over two slots of its own, half reads and half
full-line writes, on 32 IDs and without gaps. Every address is drawn uniformly
from a range of 2^24 lines of the request's slot, so a request almost never
meets a line still in flight. A line that has never been written reads from the
memory model as a pattern made from its address with a valid tag, which the
reference model computes under the slot's keys at the first access, so its read
passes. The
figure is 20,000 lines over the cycles from the first arrival to the last
answer.

``top_throughput_pool`` draws the addresses from pools of 1,024 preloaded lines
per slot instead, which puts about 2% of the requests on a line in flight. It
shows the cost of same-line serialization and fails only on a wrong answer.

Latency
~~~~~~~

The latency of a read counts from the first cycle in which the memory model
offers its line (``m_axi_rvalid`` high with the read's ID) to the first cycle in
which the response is valid on the upstream R channel, so a wait while
``m_axi_rready`` is low is counted. The memory model offers one line at a time
and keeps it until its handshake. Responses of one port and ID leave in AR
order, and a line that returns before the line of an earlier read of the same
port and ID waits for that read's response. That wait is not counted. The count
of every read therefore starts at the later of its first RVALID and the cycle
after the upstream R handshake of the previous read of its port and ID.

Each figure is printed with its worst and mean over the reads measured. The
tests also print the figure counted from the downstream R handshake, the number
of reads whose line was offered while ``m_axi_rready`` was low, the number of
reads whose count started at their predecessor's handshake, and the worst figure
counted from the first RVALID alone. For the worst read they print its port and
ID and the cycles of its first RVALID, its downstream R handshake, its
predecessor's upstream R handshake and its first upstream RVALID.

The unloaded figure is taken over 40 reads issued one at a time. For the loaded
figure every port offers 2,000 requests, half reads and half full-line writes at
random addresses over three slots of weights 1, 3 and 7. Each port places one
request at a random cycle within every interval of 40/9 cycles, which offers
exactly 0.9 lines per cycle over the four ports. The accepted load is the number
of arrivals over the cycles from the first to the last arrival. The latency at
load counts only when the accepted load is at least 0.88, and the test fails
otherwise.

``top_latency_mixed`` uses one slot per port with caps of 32 reads and 16
writes. Each port again places one request at a random cycle within every
interval of 40/9 cycles, 2,000 in all, but the request is a read when that cycle
falls in cycles 0 to 99 of a period of 200 and a full-line write otherwise. The
reads of one half period return from the memory while the write tags of the
next half period reach the MAC input. Every read must be released within 40
cycles, and the accepted load must again be at least 0.88.

``top_latency_reorder`` binds slots 9, 18, 27 and 36 to domains 0 to 3 with
keys, a weight of 1 and caps of 255 reads and 255 writes, and ports 0 to 3 use
them in that order. All port weights are 1 and no maintenance command runs. For
6,000 cycles each port places a request in every cycle with probability 0.225,
which offers 0.9 lines per cycle over the four ports. The request is a read
when the cycle falls in cycles 0 to 99 of a period of 200 and a full-line write
otherwise, at a random line of the slot's range of 2^24 lines and with an ID
drawn from 16. The load runs five times, each with new draws. In the first
four runs the memory model answers the reads and writes whose 120 cycles have
passed in a random order, which AXI allows because the downstream requests
carry different IDs. In the fifth it answers them in address handshake order. In each run every read must be
released within 40 cycles, and the accepted load must be at least the load
placed over the 6,000 cycles less 0.02.

``top_refusal_flood_release`` uses the slots, weights and caps of
``top_latency_reorder`` and its memory that answers due lines in a random
order, and leaves slot 60 unbound. For 3,000 cycles ports 1 to 3 each place a
read of their own slot in every cycle with probability 0.225, with an ID drawn
from 0 to 15, and port 0 reads slot 9 with probability 0.1, with an ID drawn
from 16 to 31. This offers 0.775 lines per cycle, below the 90% load at which
the budget of 40 cycles is given. Port 0 also keeps two reads of slot 60 waiting
at its AR channel, each to a new line and with IDs 0 to 15 in turn, so its
trackers fill with refusals wherever its reads of slot 9 leave room. The host
page writes the ``slot_release`` of slot 9 300 cycles before the end of the
load, and port 0 goes on reading slot 9 and flooding until both the release
and the 3,000 cycles are over.

Every read of a bound slot must be released within 40 cycles, counted as in
``top_latency_reorder``. Every request must be answered, and every read of slot
60 with SLVERR and without a memory access. The scoreboard pairs the responses
of one ID with its reads in AR order, so a response out of order shows as wrong
data. A read of slot 9 that arrives 3 cycles before the CMD write or later must
be answered with SLVERR, and one answered with OKAY must have its R handshake
no later than the cycle of the ``CMD_STATUS`` read that sees BUSY clear. The
specification gives no cycle bound for a release, which waits for the
operations of its slot however long they take. The test therefore checks
completion within a watchdog of 5,000 cycles from the CMD write and prints the
cycles taken. With seed 316 (``make test``) the worst read is released 28
cycles after its line, and the release completes in 180 cycles.

Release under backpressure
~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_release_backpressure`` binds slots 9, 18, 27 and 36 to domains 0 to 3 as
in ``top_latency_reorder``, slot 45 to domain 4 and slot 50 to domain 5, all
with weight 1 and caps of 255, and leaves slot 60 unbound. The memory model
answers reads after 10 to 40 cycles, due lines in a random order. Every request
is a read of a line not read before, with an ID drawn from 16 and, for a
quarter of the requests, from IDs 0 and 1 alone, so that same-ID chains form on
every ID. Of the single reads 5% name slot 60, 8% slot 50, 20% slot 45 and the
rest the slot of the port, and 3% of the lines read have one tag bit or two data
bits flipped.

A round starts with a stress phase of 4,000 cycles in which each port places a
request in every cycle with probability 0.225, and 5% of the requests are read
bursts of 2 to 8 beats. Random subsets of the ports hold RREADY low, or high in
20% of the cycles, for 20 to 400 cycles, between stretches of 20 to 300 cycles
in which every port keeps RREADY high. Halfway through the phase the host page
releases slot 50, so that its reads are served, refused while it closes or
refused while it is free. At the end every port holds RREADY low until its 32
read trackers are taken or nothing waits at its AR channel, and for 300 cycles
more, and then all ports take responses again. Each port must answer all its
reads within a bound of 189 cycles for each read open or waiting at its AR
channel, which is the bound of a verified line behind its same-ID predecessor
given in ``doc/design.rst``, plus one cycle for each burst beat still to come,
the memory latency and 200 cycles. Slot 50 is then bound again with new keys.

Two measured phases of 3,000 cycles follow, in which refusals, reads of slot 50
and damaged lines are mixed in as before. In the first every port places a
request with probability 0.225 in every cycle, without bursts and with RREADY
high. In the second one port of each bank (ports 0 and 3, or ports 1 and 2 in
alternate rounds) does the same, while the other places requests with
probability 0.15, with bursts and with the RREADY stretches of the stress phase.
Every read of a measured port must be released within 40 cycles, counted as in
``top_latency_reorder``, and each measured port must accept its reads at the
placed rate less 0.005 per cycle. The worst figure is printed per port for every
phase, also for the reads counted from the release of their predecessor.

A port monitor checks that an offered R stays unchanged until its handshake, and
that every beat of a read burst carries SLVERR, zero data and RUSER 0 with no
other response of its port between the beats. Every burst, every read of slot 60
and every refused read of slot 50 must be answered with zero data and poison 0,
and none of their lines may reach the memory. The scoreboard checks every answer
against the reference model and pairs the responses of one ID with its reads in
AR order, and the fault records of all domains are compared at the end.

``top_release_bursts`` runs the same rounds with 12% read bursts of 2 to 16
beats and one burst of 64 to 256 beats per port at a random cycle in every 700,
with 3% reads of slot 60 and 4% of slot 50, and with RREADY stretches of at
most 150 cycles on ports 1 and 3 alone.

Fairness
~~~~~~~~

The port weights are 1, 1, 2 and 1, and every port uses two slots of weight 4.
Port 0 offers reads of lines with four flipped data bits (40%) and partial
writes of intact lines (30%) and of damaged lines (30%). The firmware of its
domain starts a ``correct`` of a damaged line with weight limit 1 whenever
``CORRECT_RESULT`` does not read RUNNING, and the test prints the calls made
and the jobs completed. The limit of 1 lets jobs end within the window, while
one job of limit 2 would outlast it. The correction engine is busy only in a
build that contains the search. While ``correct`` completes with UNSUPPORTED
the calls add APB traffic and nothing else, and the test does not fail on that
status.

Every port is offered more than it can be granted. A feeder keeps eight
requests of each port waiting at its address channels, so every port has demand
for the whole run, and the mix that a port is granted follows the mix it is
offered. After 1,000 cycles the test records 20,000 cycles and compares each of
the 10,001 windows of 10,000 cycles in them with the weighted share defined in
the interface specification. Ports 1 to 3 must each receive at least 0.90 of the
MAC slots they are owed in every window.

Ports 1 to 3 offer reads and full-line writes at random addresses in mixes that
their own trackers can carry at their shares, so the figure measures the
arbiter. By Little's law a port needs rate times residency trackers, with the
residencies measured by ``top_latency`` at 90% load (165 cycles from AR to R
handshake for a read and 50 cycles from AW to B handshake for a write).

=====  =====  =====  ==============  ==============  ===============  ===============
Port   Share  Reads  Reads / cycle   Read trackers   Writes / cycle   Write trackers
=====  =====  =====  ==============  ==============  ===============  ===============
1, 3   0.20   50%    0.100           16.5 of 32      0.100            5.0 of 16
2      0.40   38%    0.152           25.1 of 32      0.248            12.4 of 16
=====  =====  =====  ==============  ==============  ===============  ===============

At an even mix port 2 would need 33 read trackers, so its own 32 would hold it
near 97% of its share before any loss in the arbiter.

With seed 54 (``make test``) the lowest share of ports 1 to 3 is 1.020, that
of port 3. Fifteen requests are granted sooner than eight cycles after the
grant of a same-ID predecessor of another slot or class.

Share measure
^^^^^^^^^^^^^

Every share test works out the definition of the interface specification for
each request, from the arrival and upstream answer of every request, every
downstream transfer, the caps of the reference model and the weights it
programmed. A request is counted as having work from the cycle after the last
event that blocked it (its arrival, the end of its same-line predecessor, the
grant of its same-ID predecessor, and the answer that returned room under its
slot's cap), and as backlogged from its earliest grant, up to the cycle before
its grant. A source has work or is backlogged while one of its requests has
work or is backlogged. Where a run is shorter than 10,000 cycles it is taken as
one window.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Quantity
     - Measure
   * - Arrival
     - The AR handshake of a read, and for a write the later of its AW and
       last W handshakes
   * - First handshake
     - The downstream AR of a read or partial write and the downstream AW of a
       full write, matched by line. Each request takes the next transfer of its
       line that starts at least 22 cycles (AR) or 49 cycles (AW) after its
       arrival, and a partial write answered OKAY also the next AW after its
       AR. The upstream R or B of a refusal. A request answered with SLVERR
       without any memory transfer counts as refused
   * - Grant
     - With the grant monitor recorded, two cycles after the pick of the
       request's ready list. The picks of a list are paired with the requests
       of that list in the order of their first handshakes, and the refusal
       picks of a port with its refused requests in answer order. Otherwise
       the first handshake less 12 cycles (AR), 39 (AW) or 3 (refusal), the
       delays of an idle engine, so that a grant is never placed early
   * - Outstanding under the cap
     - A read from the cycle after its grant to its R handshake, a full or
       partial write to its B handshake. Room returned by a handshake in cycle
       T holds from T + 1, and the earliest grant after it is T + 4. A cap set
       by ``slot_bind`` holds after the read that sees BUSY clear, and the
       larger of the old and new cap from the CMD write up to that read
   * - Same-line predecessor
     - The latest request of the same line that arrived earlier, in the
       arrival order of the specification. It ends at the downstream R of a
       read or of a partial write that failed its check, at the downstream B
       of a full or passed partial write, and a refusal at its grant
   * - Same-ID predecessor
     - The latest earlier request of the same port, channel and ID. The
       earliest grant is eight cycles after its grant when it is of another
       slot or class, and otherwise the next cycle
   * - Maintenance source
     - Not seen at the ports. With the grant monitor it has work and is
       backlogged while one of its lists holds an entry that could be picked,
       from the cycle after the append, and otherwise it is idle
   * - Received
     - The MAC use of each normal grant in its grant cycle (one for a read or
       full write, two for a partial write) and one MAC slot for each refusal

``top_fairness``, ``top_fairness_debt``, ``top_write_share``,
``top_refusal_debt``, ``top_refusal_closing``, ``top_cap_slots``,
``top_cap_slots_return``, ``top_cap_random`` and ``top_cap_random_change``
record the grant monitor and decide on grants from the picks.
``top_write_share``, ``top_refusal_debt``, ``top_refusal_closing``,
``top_cap_slots`` and ``top_cap_slots_return`` also print the figures with
grants placed from the handshakes. The tests of `Line rate and shares at the
ports`_ place the grants from the handshakes alone.

A request granted before its earliest grant fails the test. With grants from
the picks, the arrival, the room and the same-line events are checked. With
grants from the handshakes, which can only be late, the arrival and the
same-line events are checked. The arbitration section of the specification
makes the eight cycles after a same-ID predecessor's grant binding only for a
request merged before that grant, which the ports do not show, so the tests
print the number of grants sooner than that and do not fail on them. A request
whose first handshake follows its grant from the picks by fewer cycles than
on an idle engine fails the test, because it shows a wrong pairing.

``smie_tb_grant_mon`` is a testbench module bound to ``smie_arb`` that reads
only the arbiter's ports. It logs every pick with its list
(``arb_optable_pick_valid`` and ``arb_optable_pick_list``) and whether it was
a refusal, and keeps the entry count of every ready list from the appends and
picks and the granted and unanswered reads and writes of every slot from the
normal picks and ``ingress_arb_rdone_*`` and ``ingress_arb_bdone_*``. The test
fails when the monitor sees a pick of a list that it holds empty or an answer
of a slot with nothing outstanding, and when a normal pick falls on a list with
no room under its cap or an unusable slot. In the cycle in which a new cap
reaches the arbiter a pick may still meet the cap before it, because the
command completes later.

In ``top_fairness`` the raw read of a correction job can fall on a line that
port 0 also reads. The test gives the meter the line of every job in job order.
The k-th pick of the maintenance source's raw-read list then owns the first AR
of the k-th job's line from 14 cycles after the pick, and no request takes that
transfer.

Carried debt
~~~~~~~~~~~~

``top_fairness_debt`` checks whether a weight-1 port that is granted partial
writes while it is the only source with work carries a debt into the time when
the other sources return. Each such pick costs two MAC slots and a refill of
weight 1 gives one. The port weights are 2, 1, 2 and 2 and the maintenance
weight stays at 1, so port 1 is owed 1/8 of a MAC slot per cycle when all five
sources are backlogged. Every port uses one slot with caps of 32 reads and 16
writes, so only the trackers hold a port back.

Port 1 first sends partial writes of intact lines alone for 20,000 cycles. The
memory answers after 16 cycles in that phase, so that the port's 16 write
trackers turn over quickly and it is picked about once every six cycles. Then
ports 0, 2 and 3 start reads and full-line writes (half each) at random
addresses, and the maintenance source writes init lines of ranges of 2,048
lines of its own slot, one range after another. From then on the memory answers
reads after 120 cycles and writes after 60, so that the 64 downstream writes in
flight do not hold back the write credits. Port 1 keeps sending partial writes,
which its 16 write trackers carried at 0.074 per cycle in the run below,
against the 0.0625 that its share needs.

The windows start in the first cycle in which ports 0, 2 and 3 and the
maintenance source are all backlogged, and the test measures the 10,001 windows
of 10,000 cycles in the next 20,000 cycles with the share measure of
`Fairness`_, grants from the picks. Port 1 must
receive at least 0.90 of its share in every window. The test prints the share of
every source after the others join and in the first window, and the lowest share
of every port.

With seed 197 (``make test``) port 1 received 7,112 MAC slots while alone,
3,556 partial writes, and was backlogged in 29 of the 20,000 cycles, because
nearly every partial write was granted at its earliest grant. The other
sources were all backlogged 49 cycles after they started. After that port 1
received 0.999 of its share in its lowest window and 1.002 over the 20,000
cycles, ports 0, 2 and 3 at least 0.999 in every window, and the maintenance
source 1.002.
Before the arbiter charged a pick made alone only down to zero, the same case
(then with seed 190) left port 1 at the deficit floor of -256, where its picks
were no longer charged, and it received 1.682 of its share in its lowest
window while ports 0, 2 and 3 received 0.912 to 0.926 and the maintenance
source 0.838 (``doc/design_review.rst``, rows 32 and 33).

Write tags beside returned lines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_write_share`` checks that full-line writes keep their share while the MAC
input is offered returned lines in most cycles. The port weights are 1, 1, 2
and 1 and the maintenance source is idle. Slots 30 to 33 are bound to domains 1
to 4 with weight 1 and caps of 255 and are used by ports 0 to 3. Ports 0, 1
and 3 each keep three reads and three partial writes of fresh lines waiting at
their address channels, and port 2 keeps four full-line writes of fresh lines
waiting, with IDs rotating over eight. The memory answers reads after 120
cycles and writes after 60, in order, so that the 64 downstream writes in
flight stay below the write rate of the run. By Little's law the trackers of
ports 0, 1 and 3 carry 32 reads over the read residency and 16 partial writes
of two MAC slots over the partial write residency. At the residencies of a lone
request they ask for about 1.1 MAC slots per cycle together, more than the MAC
pipeline gives. Port 2 is owed 0.40 of a MAC slot per cycle while all four ports
are backlogged. Its 16 write trackers carry 16 writes per residency from
arrival to B, and the writes waiting at its AW channel take a tracker as soon
as one is freed. The test prints the residencies and the rates they allow.

After 1,000 cycles of warm-up the test records 30,000 cycles. In the first
15,000 the memory answers steadily. From then on it offers no R for 200 cycles
in every 2,000 and afterwards answers the reads that fell due back to back,
while the same traffic continues. The share is measured as in `Fairness`_,
with grants from the picks, over the 20,001 windows of 10,000 cycles, and
port 2 must receive at least 0.90 of its share in every one. The test also
prints the lowest share of every port in each half and with grants placed from
the handshakes.

With seed 315 (``make test``) port 2 receives 1.962 of its share in its lowest
window, 2.331 in the half with the pausing memory, and ports 0, 1 and 3 at
least 1.167. Most full writes of port 2 are granted at their earliest grant, so
port 2 is backlogged in 5,386 of the 15,000 cycles of the steady half while it
has work in 14,784. With grants placed from the downstream AW, which lags the
grant by more than 39 cycles under this load, port 2 receives 0.882.

Hot line
~~~~~~~~

Port 0 streams reads and full-line writes, half each, to random lines of one
slot on 32 IDs, with caps of 32 reads and 16 writes. The rate of these lines is
measured over 4,000 cycles, and again over 4,000 cycles after a hot line has
been written for 1,000 cycles. The hot line gets two full writes outstanding on
ID 255, which no other request uses, and a new one whenever one is answered.
The other lines must keep at least 0.80 of their rate without the hot line.
Requests to different lines are performed in any order and the hot writes
share no ID with them, so the waiting hot writes may hold only two of the port's
16 write trackers and none of its read trackers. The other lines thus keep
14/16 of the write trackers, and 0.80 leaves room below that 0.875.

Line rate and shares at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of this section measure at the ports only, with the share measure of
`Fairness`_ and grants placed from the handshakes. Each port uses one slot of
its own, bound with a key, and keeps a set number of requests waiting at its
address channels, each on a line that no other request uses, with IDs rotating
over eight unless stated. Slot caps are 255 unless stated, so that only the
trackers and the arbiter hold a port back. The memory answers each transfer
after a latency drawn uniformly from the range given for the test, in any
order, with AR, AW and W always ready, and the upstream masters always take
their responses. The maintenance source is idle. Each test starts by sending one
request of every kind that it uses alone on the idle engine and checks that its
first handshake comes no earlier than ten cycles after arrival, the
specification's earliest grant, plus its delay from grant to that handshake.

``top_rate_one_class`` binds slots 1 to 4 to domains 0 to 3 with weight 1 and
uses them on ports 0 to 3 at weight 1, with a memory latency of 4 to 8 cycles.
Each port keeps three reads waiting, and after 500 cycles the downstream ARs of
the next 5,000 cycles are counted. The run is repeated with three full writes
waiting on each port, counting the downstream AWs. Each class must reach 0.98
lines per cycle.

``top_rate_weights`` uses the same slots and latency with reads alone. It runs
20,000 cycles after 1,000 cycles of warm-up with the port weights 1, 1, 1 and 4,
and again with weights drawn from 1 to 4 by the seed. Every port must receive
at least 0.90 of its share in each of the 10,001 windows of both runs. With
seed 303 (``make test``) the lowest share of any port is 1.000 with either set
of weights. With the weights 1, 1, 1 and 4, port 3 is held by its 32 read
trackers and most of its reads are granted at their earliest grant, so it is
backlogged in only part of the cycles in which it has work.

``top_refusal_flood`` sets the port weights to 1, 1, 2 and 1 and leaves the
maintenance source idle at weight 1. Slots 6, 7 and 8 are bound to domains 1 to
3 and used by ports 1 to 3, and port 0 reads slot 60, which is unbound, so that
all its reads are refused. Each port keeps three reads waiting, the memory
latency is 8 to 16 cycles, and 24,000 cycles are recorded after 1,000 cycles of
warm-up. All four ports are backlogged, so port 2 is owed 0.40 of a MAC slot
per cycle, as in the example of the specification, and it must receive at
least 3,600 lines in every window. Ports 1 and 3 must receive at least 0.90 of
their shares.

``top_maint_weight`` binds slots 50 to 53 to domains 1 to 4 with weight 1 and
the testbench's default caps (24 reads, 12 writes) and uses them on ports 0 to
3, binds slot 54 to domain 5 with a key, and sets the maintenance weight to 4.
The memory latency is 8 to 16 cycles. Port 0 keeps three partial writes
waiting, and ports 1 to 3 three reads each. After 1,000 cycles domain 5 runs an
``init_range`` of 1,500 lines on slot 54. The four ports at weight 1 leave the
maintenance source 4/8 of a MAC slot per cycle, and the job must reach 0.45
lines per cycle from its CMD write to the read that sees BUSY clear. Every
init line is checked as in the other initializer tests.

``top_refusal_share`` binds slot 12 to domain 1 with weight 4 and leaves slot 61
unbound. Port 0 keeps three reads of slot 61 on ID 1 and two full writes of
slot 12 on ID 2 waiting, and ports 1 to 3 three reads each of slots 13 to 15
(domains 2 to 4, weight 1). The memory latency is 8 to 16 cycles, and the
3,000 cycles from the first request are one window. The four ports have weight
1 and are backlogged, so port 0 is owed a quarter of a MAC slot per cycle.
The specification gives an unbound slot no weight, and the test counts the
refusals as a slot of weight 1, the lowest weight of a bound slot, beside slot
12. The writes are therefore owed 4/5 of port 0's share, 0.20 of a MAC slot per
cycle, while both are backlogged, and all of it while only the writes are.
They must receive at least 0.90 of that.

``top_cap_return`` binds slots 20 to 23 to domains 1 to 4 and uses them on
ports 0 to 3 at weight 1, with a read cap of 4 on slot 21. Port 0 keeps three
partial writes waiting and ports 1 to 3 three reads each, with a memory
latency of 8 to 16 cycles, and 20,000 cycles are recorded after 1,000 cycles of
warm-up. Port 1 always has reads waiting, so it has work while it has room
under its cap and is backlogged from four cycles after each return of room.
Every port must receive at least 0.90 of its share in every window. The cap
counts from the grant, which the ports do not show, so the figure rests on the
placement of the grants from the handshakes. With seed 306 (``make test``)
port 1 receives 2.597 of its share in its lowest window.

``top_cap_partial_share`` runs twice on the slots and memory latency of
``top_cap_return`` and records each run as that test does. Slot 21 has caps of
2 reads and 9 writes, and ports 0, 2 and 3 keep three reads each waiting. In
the first run every port
weight is 1 and port 1 keeps three partial writes waiting, so that its B
responses return about every 10 cycles. In the second run the port weights are
2, 1, 2 and 1 and port 1 keeps three reads waiting. Every port must receive at
least 0.90 of its share in every window of both runs. With seed 317
(``make test``) the lowest share of any port is 0.987, and port 1 receives
1.141 with partial writes and 4.548 with reads.

Refusals and capped slots
~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of this section drive the ports as in the section above. They record
the grant monitor and decide on grants from the picks, and print the figures
with grants placed from the handshakes beside them. A port that reads through
several slots gives each slot an ID of its own.

``top_refusal_debt`` binds slots 24 to 26 to domains 1 to 3 with weight 1 and
caps of 255 and leaves slot 62 unbound. The port weights stay at 1, the memory
latency is 8 to 16 cycles and port 3 is idle. Ports 0 and 2 keep three partial
writes of slots 24 and 26 waiting. Port 1 keeps three reads of slot 62 waiting
for 20,000 cycles after 1,000 cycles of warm-up, so that every one is refused,
and then three reads of slot 25 for 20,000 cycles more. Port 1 was served
throughout, so nothing excuses a lower share after the switch. Port 1 must
receive at least 0.90 of its share in each of the 30,001 windows of the 40,000
cycles, and the test prints the window that starts at the switch.

``top_refusal_closing`` binds slots 27 and 28 to domain 1 and slots 29 to 31 to
domains 2 to 4, all with weight 1, and slot 27 with a write cap of 1 so that
its writes wait on their trackers. Ports 1 to 3 keep three reads each of slots
29 to 31 waiting, and port 0 keeps three full writes of slot 28 waiting on IDs
1 to 8. Port 0 also keeps up to eight writes of slot 27 open on ID 0. Once at
least five of them have been accepted and are unanswered, so that at least four
are not yet granted, the host releases slot 27. Port 0 goes on writing slot 27
during the release and for 300 cycles after it, so that these writes are
refused. When every write of the slot has been answered, the slot is bound
again with a new key and the next round starts. The memory latency is 8 to 16
cycles, and 30,000 cycles are recorded after 1,000 cycles of warm-up. Port 0
floods the engine, and ports 1 to 3 must each receive at least 0.90 of their
shares in every window.

``top_cap_slots`` sets the port weights to 1, 4, 1 and 1. Port 0 keeps three
partial writes of slot 32 waiting, and ports 2 and 3 three reads each of slots
41 and 42. Port 1 keeps three reads waiting, rotating over slots 33 and 34
(domain 2, weight 1, read cap 1). The memory latency is 8 to 16 cycles, and
20,000 cycles are recorded after 1,000 cycles of warm-up. The run is repeated
with port 1 rotating over slots 33 to 40. Port 1 has work while one of its
slots has room and a waiting read, and is backlogged from that read's earliest
grant, four cycles after the R handshake that returned the room. Every port
must receive at least 0.90 of its share in every window of both runs.

``top_cap_slots_return`` binds slots 5 to 8 to domains 0 to 3 with weight 1 and
caps of 255 for ports 0 to 3, and slots 40 to 47 to domain 1 with weight 1, a
read cap of 1 and a write cap of 255 for port 1, all with keys. The port
weights are 1, 4, 1 and 1 and the maintenance source is idle. The memory
answers reads 8 to 16 cycles after their AR and writes 10 to 40 cycles after
their AW, returning due lines in any order. Port 0 keeps three partial writes
of slot 5 waiting, ports 2 and 3 three reads each of slots 7 and 8, and port 1
three reads that take slots 40 to 47 and IDs 0 to 7 in turn. Every line is read
once. After 500 cycles, 14,000 cycles are measured, and every port must receive
at least 0.90 of its share in its worst window. The test prints a histogram of
the cycles from the R handshake that returned a slot's room to the grant of the
read of port 1 that waited for it.

Both tests print the mean and least of those cycles. With the current arbiter,
seeds 307, 308, 309 and 318 (``make test``) give the lowest shares below. A read
of port 1 waiting when its slot's room returns is granted 4.6 cycles after the
R handshake on average with two slots, 4.9 with eight and 4.9 in
``top_cap_slots_return`` (5 cycles in 1,752 of its 1,919 reads), and 4 at the
least.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Test
     - Grants from the picks
     - Grants from the handshakes
   * - ``top_refusal_debt``
     - 1.042 (port 1), and 1.047 in the window after the switch
     - 1.042
   * - ``top_refusal_closing``
     - 0.985 (port 2)
     - 0.985
   * - ``top_cap_slots``, 2 slots
     - 1.038 (ports 2 and 3), port 1 2.831
     - the same
   * - ``top_cap_slots``, 8 slots
     - 1.164 (ports 0, 2 and 3), port 1 1.873
     - the same
   * - ``top_cap_slots_return``
     - 1.163 (ports 0, 2 and 3), port 1 1.907
     - the same

Random caps
~~~~~~~~~~~

``top_cap_random`` binds 36 random slots to random domains with slot weights of
1 to 4, each with a key. Each port uses eight slots of its own and two that it
shares with a neighbouring port, because a cap counts the operations of its
slot from every port. Four slots in five get read and write caps of 1 to 3, and
the others caps of 8 to 32 reads and 4 to 16 writes. The test runs three phases
of about 12,000 cycles after 500 cycles of warm-up, and traffic continues
across the phase boundaries. At the start of each phase the port weights are
drawn from 1 to 4 and set by command, and each port draws its traffic. It keeps
1 to 4 reads and 0 to 3 writes waiting at its address channels, each on a fresh
line of a random slot of the port, with 0 to 60% of the writes partial and a
random ID out of the first 2 to 16, so that one ID runs through several slots
and classes. The memory answers reads after a latency of 4 to 16 cycles plus a
jitter of 4 to 32, and writes 10 to 30 cycles plus a jitter of 10 to 50 after
their AW, in any order. In the second phase the masters take R and B responses
in a random 50 to 85% of the cycles, and in the others in every cycle.

Besides the checks of every data path test, the test checks the caps as the
ports show them. A request whose downstream AR or AW has been seen was
granted, and it stays outstanding until its upstream R or B handshake, so the
number of such requests of a slot is a lower bound of its outstanding count
and must never exceed its cap. After a cap is lowered the bound falls by one
with each answer of the slot until it reaches the new cap. The meter then
places the grants from the picks and fails on a grant before its earliest
grant, and every port must receive at least 0.90 of its share in every window
of each phase. The test prints the lowest share of every port in each phase,
the MAC slots received per cycle, and, for each port, the cycles from the
answer that returned a slot's room to the grant of a request that waited last
for that room.

``top_cap_random_change`` runs the same test and, every 150 to 450 cycles, sets
new read and write caps of 1 to 3 on a random slot of small caps by
``slot_bind`` while traffic runs, each different from the cap before, so that
caps are raised and lowered, also below the outstanding count. The meter and
the cap check take the new cap from the read that sees BUSY clear, and the
larger of the two caps from the CMD write up to that read.

With seed 319 (``make test``) ``top_cap_random`` sends 24,644 requests and
the ports receive 0.914, 0.614 and 0.662 MAC slots per cycle in the three
phases. A slot holds exactly its cap at the ports in 270,252 slot cycles. The
lowest share of any port is 1.182. A request that waited last for room is
granted 5.3 to 6.8 cycles after the answer on average, depending on the port,
and 4 cycles after it at the least. With seed 320 ``top_cap_random_change``
sends 29,620 requests, raises 110 read or write caps and lowers 112, and the
ports receive 0.751, 0.966 and 0.925 MAC slots per cycle. A slot holds more requests
than a lowered cap at the ports in 107 slot cycles, one pick meets only the cap
before a change in the cycle in which the change reaches the arbiter, and the
lowest share of any port is 1.149.

Correction search
-----------------

The reference model predicts a ``correct`` job from the raw line in memory, the
keys of the job's slot and the weight limit, with the tag construction of the
testbench's own AES model. It applies the acceptance rule of the specification
to every mask of data weight 0 and 1 and, among the heavier masks, only to the
injected one. Any other heavy mask that the design accepts is a false
acceptance, and its chance is bounded by the collision analysis. The masks of
data weight 2 that the model leaves out contribute 7.1 x 10^-15 per job of
limit 2, and those of weights 2 and 3 contribute 1.7 x 10^-12 per job of limit
3. The tests rely on this bound and treat any other result as a failure of the
design. Each test that injects flips also checks that the model predicts FIXED
when the data flips j and the tag flips d satisfy j + d <= w, and NONE
otherwise, which guards the model itself.

Every job is checked in the same way. Right after the command completes with
OK, ``CORRECT_RESULT`` must read RUNNING and the flip registers zero. When the
job ends, CODE, DATA_WEIGHT and ``CORRECT_FLIP_0`` to ``CORRECT_FLIP_2`` must
read exactly as the specification gives them for the predicted result. The
memory model must have seen exactly one raw read of the line. A FIXED job must
put exactly one write of the line on the downstream port, holding the corrected
data and the tag of that data under the slot's keys, and any other result must
write nothing. Later reads of fixed lines return OKAY with the clean data, and
at the end the memory contents and the fault records are compared with the
model.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and checks
   * - ``top_search_fix``
     - Jobs one after another on an intact line (limit 0), on single flips of
       data bits 0, 127, 128 and 511 and of tag bit 63 (limit 1), and on lines
       that must give NONE: tag bit 5 at limit 0, data bit 300 with tag bit 7
       at limit 1, data bit 42 at limit 0, data bits 17 and 400 at limit 1
   * - ``top_search_dn_error``
     - The raw read is answered with SLVERR. The job ends NONE with a DN_READ
       record, and a second job fixes the line
   * - ``top_search_w1_time``
     - One flip at limit 1, cycles reported
   * - ``top_search_w2_time``
     - Data bits 127 and 128, in two blocks, at limit 2, against the target
   * - ``top_search_w2_none``
     - Four flipped data bits at limit 2 give NONE
   * - ``top_search_two_domains``
     - Two jobs of limit 2 at once, data bits 0 and 127 in one block on domain
       1, data bit 200 with tag bit 9 on domain 2, both FIXED, with the finishing
       times below
   * - ``top_search_eight_domains``
     - Eight short jobs at once, one per domain, with FIXED and NONE results.
       Then one job per domain in turn, after each of which the other seven
       pages must read the same result and flips as before
   * - ``top_search_cmd_status``
     - NOT_OWNER for a slot of another domain, for an unbound slot and for a
       domain 2 slot named on the host page, BAD_ARG for a slot without a key,
       and BUSY for a second ``correct`` while the job runs. The running job
       ends with its own result, and refused commands leave the result and
       flips of the page as they were
   * - ``top_search_ambiguous``
     - A second acceptance is forced (see below). The job ends AMBIGUOUS with
       nothing written, and a second job fixes the line
   * - ``top_model_m5``
     - A full write during a job of limit 1 gives STALE, no write-back, and the
       line holds the written data
   * - ``top_model_m6``
     - A partial write that passes its check gives STALE and the merged line.
       A partial write of a damaged line is answered SLVERR with a PWRITE
       record, and the job ends FIXED
   * - ``top_model_m7``
     - A flood of port traffic holds the maintenance register with another
       domain's raw read while domain A's raw read waits in the search's
       register, and slot 24 is released, bound to domain B and loaded. A's
       raw read must not reach the memory under B's binding, and A's job ends
       STALE (case M7 of ``doc/ordering.rst``)
   * - ``top_model_m8``
     - A release swept over the end of a limit 0 search, with A's write-back
       behind a slow same-line read of another slot. The release must not end
       while A's write-back is in flight, and a job of domain B on the rebound
       slot must end FIXED (case M8)
   * - ``top_search_stale``
     - A full write 2,000 cycles into a search of limit 2 gives STALE. A second
       job on the rewritten, intact line gives FIXED with data weight 0
   * - ``top_search_stale_key``
     - A ``key_load`` of the job's slot during the search gives STALE, and the
       line then fails under the new key
   * - ``top_search_wback_keyload``
     - A ``key_load`` of the job's slot, its keys staged, written in every cycle
       from 100 cycles before to 10 cycles after the write-back's AW of an
       undisturbed job of limit 1. The job may end FIXED only with its
       corrected line written under the keys before the load, and STALE only
       with the line left as it was, and both outcomes must occur
   * - ``top_search_wback_b_held``
     - Three jobs of limit 1 of one domain on one slot end FIXED in turn while
       the memory holds the B of every earlier write-back, so that each
       write-back joins the op table beside the granted ones of its slot
   * - ``top_search_stale_release``
     - A ``slot_release`` 500 cycles into a search of limit 3 gives STALE by
       the time the release completes. A write of the released slot is refused
       and ``correct`` answers NOT_OWNER. After a new bind and the same keys, a
       second job fixes the line
   * - ``top_search_not_stale``
     - A failing partial write and full writes of an unbound and a released
       slot during the search are answered SLVERR, and the job ends FIXED. A
       write that arrives before the CMD write leaves an intact line, which
       gives FIXED with data weight 0
   * - ``top_search_reset``
     - Reset 300 cycles into a search of limit 3. An APB read of
       ``CORRECT_RESULT`` and a request on every port offered in zeroization
       complete in the first ready cycle, every page reads IDLE, nothing is
       written, and after the same keys are loaded again a job fixes the line
   * - ``top_search_unsupported``
     - Minimal build: ``CONFIG.HAS_SEARCH`` is 0, and a ``correct`` completes
       with UNSUPPORTED and reads no memory. Its page then reads UNSUPPORTED,
       and the other pages keep the reset value (IDLE)
   * - ``top_search_wback_isolation``
     - Release of a slot while its job's write-back waits behind a backlog of
       port arrivals, then a job of the slot's new owner (see below)
   * - ``top_search_release_wait``
     - A ``slot_release`` ends a job of domain 1 while its raw read is held in
       memory, and the job reads STALE within 200 cycles while the release is
       still in progress. A job of the domain on another slot then starts while
       domain 3 writes the held line and three ports read other lines. Its raw
       read must reach the memory within ``raw_read_bound`` (400) cycles of its
       CMD write, because the domain has no earlier job that ended before its
       raw read was answered, and the job ends FIXED
   * - ``top_search_fixed_wait_load``
     - A job of limit 1 ends FIXED, and the domain writes its next ``correct``,
       whose arguments are already in place, in the access after the FIXED
       read. Four rounds at each of ten loads: no traffic, key loads on pages 5
       to 7 one after another or three at once after that CMD, and reads of
       other slots from every port at mean gaps of 7 and 3 cycles or back to
       back, at memory latencies of 10, 40 and 120 cycles. The first
       write-back's grant is taken as the FIXED read or its AW, whichever comes
       first. The second raw read must reach the memory within 140 cycles of
       it, or of its own CMD when later, plus 5 cycles per key (two for each key load running then) and the 400
       cycles of ``raw_read_bound``. Both jobs end FIXED, and the first
       write-back holds the corrected line
   * - ``top_search_stale_sources``
     - An init line of the job's line granted during a search of limit 1 gives
       STALE with no write-back, and the line then reads zero. Two domains
       correct one line through slots with the same keys, and the write-back
       of the first job, granted while the second searches, makes the second
       STALE. ``correct`` during a release of its slot is BAD_ARG and leaves the
       page's result as it was, and NOT_OWNER after the release
   * - ``top_search_lanes``
     - Jobs of limit 1 on one flip of data bit 7, 8, 63, 64, 255, 256, 383 or
       384 or of tag bit 0, 7, 8, 31, 32 or 56 end FIXED. More flips than the
       limit end NONE: data bits 127 and 128, tag bits 0 and 63, three data
       bits, three tag bits, a data bit with two tag bits and two data bits
       with a tag bit at limit 1, and two tag bits, one data bit or one tag bit
       at limit 0. Jobs on line 0, the last line of the address space and two
       lines above 4 GB. A result of limit 1 comes no earlier than 513 cycles
       after the raw line returned, because every mask is tested and the
       engine tests at most one per cycle. Fixed lines then read clean and
       take a partial write, and the others still fail with READ records

The stale tests make the outcome certain rather than leaving it to the rule
that a write during RUNNING may fall on either side of the write-back. The write
arrives after the memory model has seen the raw read, so after its grant, and
long before the search can end, so ahead of the write-back in the line's order.
``top_model_m5``, ``top_model_m6``, ``top_search_stale_key`` and
``top_search_not_stale`` set a read latency of 200 cycles, so the write or the
key load comes before the raw line has even returned, with the 513 candidates of
limit 1 still ahead. The keys of ``top_search_stale_key`` are staged before the
job, so that the load takes a single CMD write.

Write-back of a released job
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A result must not depend on another domain's job, and a job ended by a release
must leave nothing on the page of the slot's next owner.
``top_search_wback_isolation`` checks this at eleven release times. At each
point slot S of domain 1 gets a job of limit 0 on an intact line LA, which
accepts the weight-0 candidate at once and requests its write-back. A read of LA
by a slot of domain 3 arrives after the raw read's downstream AR, so it is
ordered between the raw read and the write-back, and the memory model holds its
R for 20,000 cycles or until the test lets it go. Sixty cycles after the raw
read's R every port issues 32 reads to other lines, which the op table merges
at one arrival per cycle, so the write-back waits behind them. The host writes
``slot_release`` of S at 0 to 200 cycles after the raw read's R, in steps of 20.
S is then bound to domain 2 with a new key, port 2 writes a line LB of S, the
memory model flips one data bit of it as it lands, and domain 2 runs ``correct``
of LB at limit 1.

At every point the job of domain 2 must end FIXED with the flipped bit and
rewrite LB with its tag under the new key, and LB then reads OKAY with the
written data. Once the held read is answered, the job of domain 1 must end
STALE with no write of LA, each page must read its own result, and the fault
queues must hold only the READ record of the domain 3 read. The test prints for
each point the release's CMD and completion cycles after the raw read's R,
whether the release had to wait for the held read, and both results. A release
written before the write-back is requested ends the job at once, and one written
after the write-back has merged waits for the held read. The points between
those cover a write-back that merges while S is closing or free.

Forced acceptance
~~~~~~~~~~~~~~~~~

Two acceptances need a wrong candidate whose tag lies within the tolerance of
the stored tag, an AES near-collision that no chosen data can produce (3.1 x
10^-17 per job of limit 1). ``top_search_ambiguous`` therefore forces the
search's internal acceptance signal, which is high in a cycle a candidate is
accepted and from which every acceptance is counted. The testbench top drives
``smie_tb_top.u_dut.g_search.u_search.cand_accept`` to 1 for one cycle, 200
cycles after the raw line returns, which falls inside the 513 candidates of the
job while the injected flip of data bit 3 has already been accepted. The signal
is then forced to 0 for one cycle and released, because a released variable
keeps its forced value until its driver runs again. This is the only test that
drives a signal inside the design, and ``top_optable_full`` the only one that
reads one (see `Full op table`_).

Sharing and timing
~~~~~~~~~~~~~~~~~~

A job of limit 2 tests 131,329 candidates, which is 32 turns of 4,096 and a last
turn of 257. With two such jobs queued, the turns alternate, so the first job
ends after 64 full turns and its own last turn, about 262,400 cycles after it
started, and the second ends about 257 cycles later. ``top_search_two_domains``
requires each job to take 255,000 to 270,000 cycles and the two ends to lie 200
to 5,096 cycles apart. A job that ran alone would end after about 131,300
cycles, and a finer share would end the two within a few cycles of each other.
The eight jobs of ``top_search_eight_domains`` have 513 candidates or fewer, so
each fits in one turn.

``top_search_w2_time`` counts the cycles from the completion of the CMD write to
the first read of ``CORRECT_RESULT`` that no longer reads RUNNING, with the
result polled without pause and a memory latency of 120 cycles. It prints
``top_search_w2_time: <cycles> cycles, target 135000`` and fails above the
target. ``top_search_w1_time`` prints the same figure for limit 1. A job of
limit 3 (22,370,049 candidates) is too long for CI. ``make search-w3-top`` runs
``top_search_w3_time``, one full fix of three data flips in three blocks, and
prints its cycle count. On the current RTL it passes with 22,372,074 cycles from
the CMD write to the result, in about two processor hours. Within CI, jobs of
limit 3 are only started and then ended by a release of their slot or by reset.

Initializer and scrubber
------------------------

The reference model writes an init line as zero data tagged under the slot's
current key, with the testbench's own AES model. The memory model records every
downstream read and write with its handshake cycles and the line it returned or
received, so the tests check the order and spacing of the maintenance
operations at the downstream port. An init line is told from upstream writes by
its zero data, because upstream data is random. A scrub read is a downstream
read of a line in a scrub region, because no upstream request reads those
lines while the scrubber runs, except in ``top_scrub_race``, whose lines stay
intact so that no record may be filed at all. Each scrub read is checked
against the line the memory model returned, under the key of the region's slot,
and a failing one adds a SCRUB record (a DN_READ record for an injected RRESP
error) to the model's queue of the owning domain. The fault queues of all eight
domains are then popped and compared with the model.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and checks
   * - ``top_init_range``
     - A 64-line range over intact lines, lines with flipped data and tag
       bits, a line tagged under another slot and never-written lines. Every
       line then reads OKAY with zero data, and a partial write merges into a
       zero line. A downstream BRESP error on an init line leaves the line as
       it was, files DN_WRITE with syndrome 0 and the status stays OK. Ranges
       of one line, of the last one, two and four lines of the 40-bit address
       space, and a range on the host page for a domain 0 slot.
       BAD_ARG for a range one line past the top, for 2^32 - 1 lines near the
       top, for zero lines and for a slot without a key, NOT_OWNER for another
       domain's page (also with zero lines or a range past the top), the host
       page and an unbound slot, none of which writes memory. Default and
       minimal builds
   * - ``top_init_race``
     - Reads and full writes on four ports aimed at the lines the initializer
       is about to reach, on a 128-line range (see below)
   * - ``top_init_two_pages``
     - Jobs of 256 and 64 lines from pages 1 and 2, the second written while
       the first runs. The second job's first line is written after every line
       of the first is in memory, and each page reads BUSY until its own lines
       are in memory
   * - ``top_init_release``
     - ``slot_release`` from the host page after 64 lines of a 4,096-line job.
       The job ends NOT_BOUND, no init line is written after the release
       completes, the lines written are a prefix of the range tagged under the
       old key, and a job of another slot of the domain then runs. A release of
       the slot of a job still waiting behind another page's job ends it with
       NOT_BOUND without a line written, and the job ahead completes with OK.
       While a release is kept in progress by a read whose master holds
       RREADY low, ``init_range`` of the slot completes with BAD_ARG and
       writes nothing
   * - ``top_init_keyload``
     - KEY_LOAD written on the owner page while its 512-line job runs. The
       staging words, ``ARG_SLOT`` and ``CMD`` are ignored, so CODE reads BUSY
       and every line is tagged under the slot's key. A key load after the
       job fails the lines, and a second job makes them read OKAY zero
   * - ``top_init_rate``
     - A 2,048-line job alone, then under full upstream load on four ports at
       the default maintenance weight, with a memory latency of 120 cycles.
       Prints both rates (see below)
   * - ``top_scrub_fault``
     - Regions of domains 3 and 4, with a flipped data bit, a flipped tag bit,
       a line with both, and RRESP errors on an intact and on a corrupted line
       in the region of domain 3, and a region of a slot without a key in
       domain 6, which is never read. Nothing is read while ``SCRUB_CTRL`` is
       clear. The SCRUB and DN_READ records (each with the popcount of the
       tag difference) reach domain 3 only, the other seven queues stay
       empty, and the scrubber writes no memory
   * - ``top_scrub_overflow``
     - Six corrupted lines scrubbed every 12 cycles until 40 reads. The queue
       holds 16 records with OVERFLOW set, ``FAULT_DROPS`` equals the records
       filed beyond 16, and ``irq[2]`` is raised
   * - ``top_scrub_order``
     - Regions of three domains, one of them wrapping at the top of the
       address space. The first read comes one to two intervals after ENABLE
       is written, and each region is first read at its first line. At
       intervals of 40 and 23 cycles, and of 40 cycles with a read latency of
       200 so that reads overlap, each gap between scrub reads is within 4
       cycles of the interval and the mean within half a cycle, the regions
       take turns in domain order and each region's lines ascend and wrap at
       its end. A region removed with zero lines drops out of the turn, a
       replaced region starts again at its first line, BAD_ARG leaves the
       region as it was, at an interval of 5 cycles no more than eight scrub
       reads are in flight, and nothing is read after ``SCRUB_CTRL`` is
       cleared
   * - ``top_keyload_scrub``
     - ``key_load`` of a slot whose 16-line region is scrubbed every 10 cycles
       with a read latency of 200 (see below)
   * - ``top_scrub_race``
     - A region of eight intact lines scrubbed every 6 cycles while four ports
       read, write and partially write the same lines, so that scrub reads
       wait behind upstream requests of their lines. No record is filed,
       every upstream answer matches the model, and the memory holds the
       model's lines
   * - ``top_scrub_release``
     - ``slot_release`` of one of two scrubbed slots. The release completes
       after its slot's scrub reads have returned, none of its lines is read
       after it, and the other region keeps the interval. A region of the
       released slot is NOT_OWNER, and after ``scrub_region`` with zero lines
       the remaining region is no longer read. A region set while a release
       of its slot is kept in progress by a held read is never read after the
       release completes
   * - ``top_scrub_regs``
     - Reset values and field widths of ``SCRUB_CTRL`` and
       ``SCRUB_INTERVAL``, which read zero from pages 1 to 7 and ignore writes
       there. NOT_OWNER, also for a range past the top, and BAD_ARG of
       ``scrub_region``, in both builds, because the checks follow the order
       of the status table. An interval of 0 still scrubs. In the minimal
       build the two registers read zero, ``CONFIG.HAS_SCRUB`` is 0,
       ``scrub_region`` of an owned slot and a valid range completes with
       UNSUPPORTED, and setting ENABLE reads no memory. Default and minimal
       builds
   * - ``top_maint_cmds``
     - ``init_range`` completes with OK in both builds, ``scrub_region`` with OK
       in the default build and UNSUPPORTED in the minimal build, and
       ``correct`` with UNSUPPORTED in the minimal build
   * - ``top_reset_maint``
     - Reset after 100 lines of a 4,096-line job with writes in flight, and
       again with 20 scrub reads issued and some in flight. After each reset a
       request on every port and an APB read offered in zeroization complete
       in the first ready cycle, ``CMD_STATUS`` and the scrub registers hold
       their reset values, no init line is written and no region is scrubbed,
       also after ENABLE is set again
   * - ``top_release_maint_pending``
     - ``slot_release`` of a slot of domain 1 while one of its maintenance
       requests waits behind a backlog of port arrivals, with the slot bound
       to domain 2 and given a new key at once (see below). Default and
       minimal builds

Every job that completes with OK is checked at the downstream port: exactly one
zero line is written to each line of the range, in ascending order, and every
one of them has its downstream B before the read of ``CMD_STATUS`` that first
shows BUSY clear.

Init lines beside upstream traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The order between an init line and an upstream request to the same line is
free, so ``top_init_race`` does not predict the data of a read of the range
while the job runs. For each line it afterwards looks for a place of the init
line among the line's requests, in arrival order, that explains every read's
data, the number of upstream writes that reached the memory before the zero
line, and the final contents. The place is bounded by the arrivals. A request
arriving before the CMD write is ahead of the init line, and one arriving in or
after the cycle of the init line's downstream AW is behind it. A line without
such a place fails the test. The test prints how many requests arrived inside
the free window and how many of them were ordered on each side of the init
line, and fails when no request raced.

Key load during a scrub
~~~~~~~~~~~~~~~~~~~~~~~

``top_keyload_scrub`` loads a new key while scrub reads of the slot are in
flight and then rewrites every other line of the region under the new key.
Scrub reads issued before the CMD write must return old-key lines before the
load completes and file nothing. Scrub reads issued after the load completes
are checked under the new key against the line the memory returned, so the
lines still under the old key add SCRUB records and the rewritten lines pass.
A scrub read issued between the CMD write and the completion may fall on
either side, and its record is optional.

Scrub timing
~~~~~~~~~~~~

The regions of the slow-memory phases of ``top_scrub_order`` are long enough
that no line is read again while its previous read is still in flight. A scrub
read waits behind its line like any read, and a short region would reorder the
reads at the downstream port.

Maintenance requests at a release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A release cancels the slot's init job, scrub region and correction job, and
nothing of the old owner may then be written, read or recorded under the
slot's next owner. ``top_release_maint_pending`` runs three kinds of point, the
last two only in the default build:

* an ``init_range`` of 64 lines, whose lines were first filled with data
  tagged under a slot of another domain,
* a scrub region of 16 lines of the slot at an interval of 8 cycles,
* a ``correct`` of limit 1 of one line of the slot with a flipped data bit.

At each point every port offers 160 reads and 64 full writes to other lines with
a memory latency of 10 cycles, which keeps a backlog of arrivals at the op table
so that each maintenance request of the slot waits there. The host writes
``slot_release`` at 60 to 240 cycles after the backlog starts, in steps of 20,
then ``slot_bind`` of the slot to domain 2 and domain 2 its ``key_load``, each
staged beforehand so that it takes one CMD write. Once everything has drained,
no line of the job may have been written or read after the cycle in which the
release was seen complete, no line may hold a zero line tagged under the new
key, ``init_range`` must have ended with NOT_BOUND or OK, the correction job
must read STALE, and the page of domain 2 must hold no record and, in the
default build, read IDLE in ``CORRECT_RESULT``. Every line of the job is then
read on the slot under the new key, and no read may return OKAY.

Initializer rate
~~~~~~~~~~~~~~~~

The rate is the number of init lines over the cycles from the first to the last
downstream AW of the job. The specification sets no target for it, so
``top_init_rate`` prints the figure alone and under load and fails only on a
wrong answer or a job that does not complete.

Soak and corner tests
---------------------

``top_soak`` runs everything the block does at once for about 27,000 cycles, on
the default and the minimal build. Four feeders keep six requests waiting at
each port: reads, full and partial writes (some with no strobe or a single one)
and bursts, on eight slots whose pools of 16 to 24 lines make same-line requests
common, with random IDs, AxSIZE, AxBURST and low address bits. A host process
releases and rebinds slots to new domains, changes slot caps, port weights, the
scrub interval, the masters' RREADY and BREADY rates and the memory's latency,
jitter and ready rates. One process per domain page loads keys, starts init
ranges, sets scrub regions, starts ``correct`` jobs and pops fault records.
Every answer, record and command status is checked against the reference model,
and the memory contents at the end.

Faults are placed so that the model can predict them exactly:

* A flip of 1 to 4 bits of a line or its tag is attached to a chosen full write
  and applied in the memory model as that write lands, so it falls in the
  line's order wherever the write does.
* An RRESP or BRESP error is injected on a line used once, by a read, a partial
  write or a full write followed by a read.
* A ``correct`` job works on a damaged line of its own. One job in ten gets an
  RRESP error on its raw read, and one in seven is raced by a full write after
  its raw read, which may give STALE or the predicted result.
* Scrub regions hold lines that nothing else touches, so every scrub read is
  checked against the line the memory returned.

An operation near a ``key_load`` of its slot may run under either key. No
partial write of the slot is in flight from just before the CMD write until the
slot has drained after completion. A read then returns the predicted data, with
OKAY or with SLVERR and poison and an optional READ record. A line written in
that window must afterwards hold its data tagged under the old or the new key,
after which the model follows the memory. A release fuzzes the slot's open
requests as in the other release tests, and its lines are resolved the same
way once the slot has drained.

``top_soak_reset`` runs the same traffic and asserts reset three times at random
points. Every write, init line and write-back then keeps each of its possible
outcomes, so that the line checks after each reset accept any state a reset can
leave. It also runs on both builds. A read of every port offered in zeroization
must be taken in the first ready cycle and refused. The slots are then bound
again with their keys, and the last run ends with the full checks. Both tests
also check at every cycle that no two downstream transfers in flight share an ID
or a line, that ``m_axi_bready`` stays high, that no W beat is accepted before
its AW and that no port is ready in reset.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and checks
   * - ``top_dn_exact``
     - RRESP errors on reads of an intact line (SLVERR, poison 0, data as read)
       and of a line with three tag flips (poison 1), and on the reads of
       partial writes to an intact and a damaged line, which are answered
       SLVERR and write nothing. A BRESP error on a merged line. Partial writes
       with no strobe write an intact line back unchanged and refuse a damaged
       one. The records, DN_READ with the exact syndrome, DN_WRITE and PWRITE,
       are compared one by one. Default and minimal builds
   * - ``top_burst_wire``
     - Read bursts between single reads of the same and other IDs on four
       ports with RREADY at 60%. The beats of each burst follow one another
       with nothing else of the port between them, with SLVERR, zero data,
       RUSER 0 and RLAST on the last. Requests with any AxSIZE, AxBURST and low
       address bits, and the first and last line of the address space.
       Default and minimal builds
   * - ``top_wlast_free``
     - ``top_burst_wire`` with WLAST driven on no beat or the wrong beat of
       bursts and single writes, which the engine must ignore
   * - ``top_cap_hold``
     - Reads held by RREADY low stop at the read cap, a rebind with a higher
       cap lets more through, and a cap lowered below the outstanding count
       grants nothing until every earlier read is answered. Writes held by
       BREADY low stop at a write cap of 1, while an init range of the slot
       completes
   * - ``top_write_cap_b``
     - 40 full writes of one port and slot under a write cap of 12, with every
       downstream B held. A write leaves the cap at its upstream B, so all 40
       are answered OKAY before the memory gives any B
   * - ``top_cmd_busy``
     - ``key_load`` and ``slot_release`` during a release from the host page,
       ``slot_bind`` and ``slot_release`` during a release from the owner page,
       and ``slot_release`` during a key load are BUSY. A ``slot_bind`` of the
       same domain during a key load completes at once and its read cap of 1
       then holds. A KEY_LOAD whose staging words went with a refused one
       loads zero keys, and one with only K1 staged loads K2 as zero
   * - ``top_fault_irq``
     - ``irq`` follows IRQ_ENABLE and the queue. After an overflow the queue is
       popped empty and OVERFLOW keeps the interrupt, a pop of the empty queue
       reads zero, and only a 1 in bit 8 on the domain's own page clears
       OVERFLOW and the drops
   * - ``top_time_wrap``
     - Two ports meet on one line in consecutive cycles for 400 cycles around
       the wrap of the 16-bit arrival counter, beside hot-line traffic of four
       ports
   * - ``top_order_hot_pool``
     - Reads, full writes and partial writes of four ports on 16 shared lines
       of two slots, at the full rate and in floods, with an ``init_range``
       over six of the lines in the middle (see below)
   * - ``top_id_spacing``
     - Reads of one ID alternating between two slots reach the memory at least
       eight cycles apart, and 16 reads of one ID and slot reach it in 16
       cycles
   * - ``top_drops_saturate``
     - 65,546 failing reads of never-written lines on four ports at the line
       rate, with a read latency of 4 cycles, leave ``FAULT_DROPS`` at 65,530
       and OVERFLOW set. Five more reach 65,535, and one more and then 2,000
       more leave it there. ``FAULT_DROPS`` is read every 1,500 cycles while
       the reads run and may never fall. A 1 in bit 8 on another page and
       0x0FF on the own page clear nothing, and a 1 in bit 8 on the own page
       clears OVERFLOW and the drops and keeps the 16 records. The next drop
       counts 1. Default and minimal builds
   * - ``top_fault_same_cycle``
     - A READ or DN_READ record and a DN_WRITE record of one domain filed in
       one cycle, and one cycle apart either way (see below). The same pair on
       a queue of 15 records keeps the READ record and drops the DN_WRITE.
       Default and minimal builds
   * - ``top_keyload_same_drain``
     - ``key_load`` of two slots from pages 1 and 2, each held by a read whose
       master keeps RREADY low, with eight more reads of the slots in flight.
       The two held reads are taken in the same cycle, and one cycle apart
       either way, in three rounds. Both loads complete with OK after their
       own handshake, a line written and read after each completion returns
       OKAY, and the five lines written before each load fail with SLVERR,
       poison and a READ record. Default and minimal builds
   * - ``top_optable_full``
     - The memory holds every response and the masters hold B while each port
       is offered 40 reads and 60 writes, so that its 32 read and 16 write
       trackers fill. A 512-line ``init_range``, and in the default build a
       scrub region read at an interval of 1, take the entries left, and the
       masters then take B so that more writes come in. The table must reach
       256 live entries (see below), and for 400 cycles no port takes a
       request while every port holds exactly 32 reads and 16 writes. At no
       time may a port have more reads or writes accepted and unanswered than
       it has trackers. Once the memory lets go, every request of every port
       arrives and is answered once, and the job completes with its lines
       checked. Default and minimal builds
   * - ``top_fault_rebind``
     - A read of a damaged line of slot 30 (domain 5) is kept at the memory
       while the slot is released. The release waits, and ``slot_bind`` to
       domain 6 meanwhile is refused. Once the read returns, the slot is bound
       to domain 6, whose own failing read is queued on its page. A full write
       of slot 31 (domain 5) has its downstream B, an error, held while the
       slot is released and, when the release completes first, bound to domain
       6 with a new key. The READ and DN_WRITE records reach domain 5, and
       domain 6 holds only its own record. Default and minimal builds
   * - ``top_reg_map``
     - Reset values of every register of every page, and the host registers
       reading zero from pages 1 to 7 without PSLVERR. The fields of the
       read-write registers, each page on its own, ``paddr[1:0]`` ignored,
       write-only registers reading zero and read-only registers ignoring
       writes. 18 unmapped offsets on two pages answer PSLVERR, read zero and
       change nothing. Opcodes 0 and 9 to 15 complete with BAD_ARG,
       ``port_weight`` off the host page is NOT_OWNER and port 4 sets
       ``MAINT_WEIGHT``. ``slot_release`` of a free slot is NOT_BOUND on the
       host page and NOT_OWNER on page 4, where ``key_load`` of it is
       NOT_OWNER. No access outside reset waits for PREADY. Default and
       minimal builds
   * - ``top_page_isolation``
     - The argument registers of each page hold its own values. A KEY_LOAD
       uses and clears the staging words of its own page only, which the
       landed tags of lines written after each load show. An INIT_RANGE runs
       on the arguments of its own page, and writes to them while it is BUSY
       are ignored. ``irq``, ``IRQ_STATUS`` and the registers of the last
       popped record follow each page's own queue and enable. Default and
       minimal builds
   * - ``top_key_staging``
     - Staged keys are cleared by a SLOT_BIND on the host page, by a SLOT_BIND
       refused on page 3 and by a SLOT_RELEASE refused and one completed on
       page 3, so that a KEY_LOAD without new staging loads zero keys.
       FAULT_POP, PORT_WEIGHT, opcode 0, INIT_RANGE and CORRECT on page 3 leave
       them staged. The landed tag of a line written after each load shows
       the keys
   * - ``top_back_to_back``
     - Register accesses on APB with no idle cycle between them, so each read
       is set up in the cycle after the access phase of the write before it.
       Slot 1 of domain 1 files 18 records into 16 places, and a W1C of
       OVERFLOW on page 1 is followed by reads of FAULT_STATUS (0x010) and
       FAULT_DROPS (0). The queue is then popped empty, each FAULT_POP seen as
       BUSY by the read just after CMD and its record and count read just after
       BUSY clears, and a W1C with the queue empty clears IRQ_STATUS at once.
       Every writable bit of pages 0 and 1 reads back just after its write, and
       SLOT_STATUS follows ARG_SLOT. PORT_WEIGHT, SLOT_BIND and SLOT_RELEASE
       show their effect in the read after the one that sees BUSY clear, and an
       INIT_RANGE written just after a KEY_LOAD completes finds the key.
       Default and minimal builds

Records filed in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~

The order of two records is seen only when they are popped, so
``top_fault_same_cycle`` first measures how long each kind takes to be filed.
Each kind is filed alone on an empty queue with ``IRQ_ENABLE`` set, and the
cycle in which ``irq`` rises is taken against the downstream R (READ, DN_READ)
or B (DN_WRITE), twice, and the two figures must agree. The memory model can
hold the responses of one line until a chosen cycle, and the test places the B
d cycles after the R, with d the difference of the two delays. Both records are
then filed in one cycle, and ``irq`` must rise in that cycle. The READ or
DN_READ record must be popped first for offsets d and d + 1, and the DN_WRITE
record first for d - 1.

Full op table
~~~~~~~~~~~~~

The testbench top copies the number of set bits of
``u_optable.entry_valid_q`` into the control interface in every cycle, and
``top_optable_full`` is the only test that reads it. The test prints the count
with the port trackers full, after the maintenance source has added its
operations and after the masters take B, and fails when the peak is below 256.
The netlist has no such name, so a gate-level build reads -1.

Hot pool
~~~~~~~~

``top_order_hot_pool`` brings requests of one line from different ports into
one cycle and into consecutive cycles, several per cycle, so that the op table
merges them back to back. Slots 10 (domain 1) and 11 (domain 2) have different
keys and share 16 preloaded lines. A line last written under the other slot
fails its tag check, so the answer of a read shows which write came last. Even
ports use slot 10 for three requests in four, odd ports slot 11. Of the writes
30% are partial and 15% have their W beat held 1 to 4 cycles after the AW, and
the IDs are drawn from 0 to 3. The memory answers after 4 to 8 cycles.

For the first 3,000 cycles every port offers a read and a write in every cycle
and every ready signal is high. The trackers then stay full on 16 lines and
arrivals follow the answers, so the test goes on with 80 rounds in which the
ports offer for 24 cycles, withdraw what they have not offered and wait 360
cycles. The drained trackers then take the next flood at several requests per
cycle. In the rounds the masters take R and B in 95% of the cycles and the
memory is ready in 90%.

After a third of the rounds an ``init_range`` of slot 10 covers six of the
lines. The requests of those lines that arrive from just before the CMD write
until 200 cycles after completion are not predicted at arrival. The ports
then leave the six lines until these requests are answered, and the test
places the init line among them as ``top_init_race`` does, replaying the tag
checks, answers, records and merges of reads, full writes and partial writes
for each place. The model takes the line from the first place that explains
it, and the lines rejoin the traffic.

At the end the test counts, from the arrival cycles at the ports, the pairs of
requests to one line from two ports that arrive in one cycle and in
consecutive cycles, and fails with fewer than 300 and 600. It prints how many
of them pair a write with a read, the write and read pairs of one port and
cycle, and the cycles with two and with three or more arrivals.

Unit testbenches
----------------

The hardest units also have testbenches of their own in ``dv/unit``, each run
by ``make test`` through its own target from random initial state with the
bound checkers of its units. Expected values come from a model in the
testbench or from the vectors. A testbench ends with one line of passed and
failed checks or tests, and ``+stop_at_failure`` ends it at the first failing
check.

Every wait of a unit testbench on the design has a cycle bound of its own, and
a wait that passes its bound fails with its name, the bound and the cycle it
began. A bound is set from the figures of ``doc/design.rst`` (such as the
22-cycle search pipeline, turns of 4,096 candidates, the 724 cycles of a limit
1 job and the zeroization of 64 key rows) or from the longest hold a test
makes, with a margin of at least two. A stalled job or handshake therefore
fails at its bound. The key store, register block and write path testbenches
have no cycle watchdog, so there the bounds are the only limit on a stall.

.. list-table::
   :header-rows: 1
   :widths: 18 26 56

   * - Target
     - Testbench and units
     - Stimulus and checks
   * - ``test-crypto``
     - ``smie_crypto_tb``: an AES round pipeline, ``smie_tweak`` and
       ``smie_mac``
     - The FIPS-197 example vectors of ``dv/tests/fixtures`` and the AES
       vectors through the round pipeline. The tag vectors through the tweak
       and MAC pipelines on all three MAC inputs, first directed, then with
       the key copies blocked at the start, then with random gaps and blocks,
       flipped stored tags and stale generations. Every MAC output is checked
       for its tag, context, compare, syndrome, input priority and a latency
       of 21 cycles. One run
   * - ``test-keystore``
     - ``smie_keystore_tb`` and ``smie_regs_tb``, each also built as the
       minimal build: ``smie_keystore`` and ``smie_regs``
     - A model of the slot table checks bind, key load and release with
       operations in flight, the drains, the completions and the key copies
       through every read port. The register testbench checks the map,
       unmapped offsets, the host registers from other pages, key staging,
       the command statuses, port weights and the hand-over of init, scrub and
       correct jobs in the order of their CMD writes
   * - ``test-ingress``
     - ``smie_ingress_tb`` with ``smie_dnport_utb``: ``smie_ingress`` and
       ``smie_dnport``
     - 25 tests: ``single_read``, ``read_errors``, ``writes``, ``read_order``,
       ``write_order``, ``bursts``, ``w_before_aw``, ``w_after_read``,
       ``backpressure``, ``enable``, ``tracker_limits``, ``arrival_order``,
       ``dnport_reads``, ``dnport_read_limit``, ``dnport_writes``,
       ``dnport_write_limit``, ``dnport_mac_stall``, ``dnport_write_error``,
       ``burst_mixed``, ``same_id_stream``, ``reset_mid_traffic``,
       ``random_traffic``, ``tracker_hold``, ``dnport_reset`` and ``w_rate``.
       ``w_rate`` holds WVALID high for eight line beats with the write path
       always ready and requires one beat per cycle. ``random_traffic``
       answers a write only after its beat has left the W register, as the
       write path does, and checks that beat against the request
   * - ``test-optarb``
     - ``smie_optarb_tb``: ``smie_optable`` and ``smie_arb``
     - See below
   * - ``test-wrv``
     - ``smie_wrv_tb``: ``smie_wpath``, ``smie_rverify`` and ``smie_faultq``
     - 22 tests: ``write_to_queue``, ``init_line``, ``merge_by_strobe``,
       ``merge_backpressure``, ``pwrite_refusal``, ``refused_writes``,
       ``write_random``, ``read_bypass_latency``, ``read_order_hold``,
       ``read_parallel_release``, ``read_release_classes``, ``read_verdicts``,
       ``refused_reads``, ``read_refusal_flood``, ``read_marked_turn``,
       ``read_pair_latency``, ``read_random_release``, ``fault_filing``,
       ``faultq_two_filings``, ``faultq_overflow``, ``faultq_random`` and
       ``faultq_drop_saturation``. The merge is checked against a byte merge of
       the testbench. ``read_pair_latency`` requires every line that waited for
       its predecessor to be counted at most 40 cycles
   * - ``test-search``
     - ``smie_search_tb``: ``smie_search``
     - 14 tests: ``prologue``, ``bits``, ``weight0``, ``ambiguous``,
       ``dn_err``, ``stale_search``, ``stale_raw``, ``stale_wback``,
       ``epoch``, ``reset``, ``budget``, ``turns``, ``w3_start`` and
       ``w3_resume``. The testbench enumerates the candidates itself and
       checks every compared candidate, and stands in for the key store, op
       table, maintenance source, MAC pipeline and write path. ``budget``
       prints the cycles of a weight-2 and a weight-1 job. ``make search-w3``
       runs one full weight-3 job outside CI

Op table and arbiter unit tests
-------------------------------

``make test-optarb`` builds ``smie_optable`` and ``smie_arb`` with their bound
checkers into one testbench (``dv/unit/optarb``) and runs every test below in
turn on seeds 1 and 2, with a reset before each test. A model in the testbench
drives the sources, completions, credits and slot state, and checks every grant
and refusal against the ordering rules of ``doc/design.rst``: same-line
requests after the older ones complete, same-ID requests and the ready requests
of one list in merge order, caps, credits, the MAC meter and the refusal rule.
``+test=<name>`` runs one test alone.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and checks
   * - ``random``
     - Mixed traffic of all sources with hazards, shared IDs, small caps, holds
       and a slot that closes and rebinds
   * - ``same_line``
     - A same-line chain across sources and kinds, merged in consecutive cycles
   * - ``same_id``
     - Same-ID reads and writes over slots of different weight
   * - ``refuse_chain``
     - A refusal between a write and a read of one line keeps its place
   * - ``refuse_id``
     - A refusal waits for its older same-ID read
   * - ``pwrite_meter``
     - Partial writes keep their share beside saturating cost-1 reads
   * - ``release_live``
     - Continuous traffic to a closing slot does not hold its release
   * - ``table_full``
     - The merge waits while the table is full, and nothing is lost
   * - ``drr_shares``
     - MAC slot shares follow the source and slot weights
   * - ``caps_credits``
     - Every source progresses under tight caps and slow credits
   * - ``latency``
     - Unloaded delays from merge to grant and from a completion to the
       successor's grant
   * - ``port_rate``
     - One slot per port fills at least 0.95 MAC slots per cycle
   * - ``channel_split``
     - Reads of a queue go on while the write ahead of them waits for a write
       queue credit
   * - ``release_reset``
     - An empty table after reset, and the live answer two cycles after the
       query slot changes
   * - ``refuse_rotation``
     - Refusals of all sources at once take turns
   * - ``read_cap_reach``
     - A read cap is filled exactly while other slots are picked in every cycle
   * - ``wtag_last``
     - The last write tag credit is used while reads are picked in every cycle
   * - ``id_channels``
     - The same ID on the other channel never waits, and on the same channel it
       keeps its order
   * - ``p7_consecutive``
     - Two pops of one list in consecutive cycles
   * - ``p8_same_id_burst``
     - Same-ID reads of one list merged back to back, with gaps and behind a
       hazard, drain in order at one entry per cycle
   * - ``four_cpl_merge``
     - Four completions, one on each input with the partial write on the
       write path's, a merge and a pop of one list in one cycle
   * - ``wake_at_pick``
     - A wake appends to a list in the cycle its only entry is popped
   * - ``wake_rotate``
     - Round-robin order of wake stage w0 (see below)
   * - ``list_back_to_back``
     - The initializer's single list is granted in consecutive cycles
   * - ``stale_wback``
     - A stale write-back is refused, and one made stale around its pick is
       never granted stale
   * - ``refusal_flood``
     - Refusal floods beside a release and beside normal traffic
   * - ``cap_lowered``
     - A cap lowered below the outstanding count holds the slot
   * - ``release_maint_wait``
     - A maintenance line waiting for a free entry holds the release of its
       slot
   * - ``release_maint_marked``
     - A maintenance line of a closing slot merges with the refused mark
       behind a same-line write of another slot, keeps the slot live until it
       is refused, and is never granted
   * - ``pwrite_alone``
     - A weight-1 port sends partial writes alone for 4,000 cycles, and its
       requester deficit and slot deficit never fall below zero. Three read
       ports of weight 1 then join, and over the next 10,000 cycles the port
       receives at least 0.9 of the MAC slots it is owed
   * - ``groups_alone``
     - A port alone with reads of slots 1, 17 and 41, in three groups, receives
       at least 0.9 MAC slots per cycle over 4,000 cycles (0.949 on seeds 1
       and 2, 0.987 with one slot)
   * - ``pwrite_vs_read``
     - A weight-1 port of partial writes and a weight-1 port of reads, both
       saturating, receive MAC slots within 5% of each other over 10,000 cycles
   * - ``refuse_share``
     - Ports 1 and 2 send reads without gaps, port 1 on an unbound slot and a
       bound one. Over 4,000 cycles port 1's refusals and grants together
       must be within 10% of port 2's grants, and its refusals within 15% of
       its grants. With port 2 off, the unbound slot is then marked closing,
       so its reads join the refusal list of port 1, and the bound slot is
       given weight 3. Its grants must then come to between 2.5 and 3.5 times
       the refusals
   * - ``cap_room_pick``
     - A port sends reads to one slot with a read cap of 1. The read
       completions of the slot are held for 30 cycles and then released, ten
       times. Every time, ``pick_q`` must show the slot exactly one cycle
       after the registered answer that returns its room, so the late
       candidate is picked as the room returns and not after it has passed
       through a0 and a1
   * - ``late_meter``
     - Port 0 sends reads to a slot with a read cap of 1 beside a port of
       partial writes, and the tweak block is raised in one cycle in ten. In
       each of 6,000 cycles in which port 0 offers a late candidate in a2,
       a candidate without cap or AR credit room must count as no candidate
       of its source. One with room that the meter or the tweak block holds
       must still count as a candidate and must not be eligible. At least 5
       cycles held by the meter and 100 cycles without room are required
   * - ``credit_alone``
     - One port of reads runs alone while every AR credit returns 24 cycles
       after its grant, which needs more than 16 of the 32 credits. The port
       must be picked in at least 0.95 of 4,000 cycles
   * - ``cap_answers_pick``
     - Ports 0 and 1 each fill one of the two places of a slot at a read cap
       of 2 and queue a second read. Their answers are held and then come in
       one cycle. ``pick_q`` must show the slot one and two cycles after that
       cycle, once for each port
   * - ``capped_refill``
     - Port 1 reads at a read cap of 1 and port 2 sends partial writes at a
       write cap of 1 beside two ports of reads, and the answers of both
       capped slots are held for 440 cycles. Neither capped port may count as
       a candidate. After three refills port 1's deficit must stay at its
       quantum, and port 2's deficit must not change, over at least 20
       refills
   * - ``cap_partial_share``
     - Ports 0, 2 and 3 read without caps, and port 1 sends partial writes at
       a write cap of 8, every answer coming 80 cycles after its grant. All
       weights are 1. A grant is placed two cycles after ``pick_q``, and port
       1 is owed its share only while it has room. Over 8,000 cycles ports 0,
       2 and 3 must each receive at least 0.90 of their shares
   * - ``cap_read_share``
     - As ``cap_partial_share`` with port weights 2, 1, 2 and 1 and port 1
       reading at a read cap of 8, every answer coming 52 cycles after its
       grant, so that port 1 is answered at about its share. Ports 0, 2 and 3
       must each receive at least 0.90 of their shares
   * - ``answer_slots``
     - Port 1 reads through slots 40 to 47 at a read cap of 1, alone, with the
       answers of every slot held. The answers are then released one at a
       time, in turn and every third time for the slot that a2 holds late.
       ``pick_q`` must show the slot one cycle after the registered answer
       when a2 held it and two cycles after it otherwise, for at least 8 and
       24 answers of a slot with a read waiting
   * - ``answer_meter``
     - As ``answer_slots`` with port 1 at weight 255 and 7 reads waiting, beside
       ports 0, 2 and 3 that each keep 3 partial writes waiting and leave the
       meter empty about every other cycle. Every answered slot that a2 did not
       hold must show in ``pick_q`` two cycles after its answer, for at least
       24 answers
   * - ``answer_consecutive``
     - As ``answer_slots``, with the answers of two slots that a2 does not hold
       released in consecutive cycles, 32 times. ``pick_q`` must show each slot
       two cycles after its answer, and three cycles after it when the tweak
       block stops every pick in the cycle after the first answer, so that
       both places wait in the two entries of the read register
   * - ``answer_stale_room``
     - Slot 40 at a read cap of 2 and slots 41 to 47 at a cap of 1, every place
       taken. The two answers of slot 40 come in consecutive cycles, starting
       when a2 holds slot 40 late. ``pick_q`` must show slot 40 one cycle after
       the first answer and two cycles after the second, whose answer must load
       an entry of the read register although the late pick has set the
       registered room of the slot, six times
   * - ``two_merges``
     - A read of port 0 and a write of port 1 to two lines, stamped in the
       same cycle, must merge in one cycle with the read on lane 0, the tie
       going to the lower source. All four ports then send at a rate of 90%
       for 3,000 cycles, and at least 100 cycles must merge two arrivals
   * - ``lane1_line``
     - A write of port 0, a read of port 1 to the same line and a read of port
       2 to another line arrive together. Lane 1 must idle beside the write
       rather than pass on to port 2's head, so both reads merge in the next
       cycle. The read must be granted after the write
   * - ``lane1_next``
     - Port 0 holds two arrivals and port 1 one, all stamped in the same
       cycle. Lane 1 must idle while port 0's next is as old as port 1's head,
       the tie going to the lower source, so port 1's read merges beside port
       0's second arrival
   * - ``three_appends``
     - Port 0 sends reads of three lines at a rate of 90%, so that they wait
       for one another and wake, and the other ports send mixed traffic at
       70%, with completions after 2 to 12 cycles. At least one cycle must
       append on lane W and both merge lanes, and at least one must append on
       lane W and a merge lane to the same list. The run takes 6,000 cycles,
       and goes on until the second event has been seen, up to 60,000, because
       it comes only a few times in 6,000 cycles
   * - ``maint_fresh``
     - A maintenance head stamped in the previous cycle is not taken by lane
       1 beside a port's arrival, and merges alone in the next cycle. Behind
       two arrivals of port 0, a maintenance head that is two cycles old must
       be taken by lane 1 beside the second of them
   * - ``alloc_two``
     - With completions off, reads fill all entries but two. Of three
       arrivals of different ports, the first two must merge in one cycle into
       the last two entries and the third must not merge into the full table
   * - ``alloc_one``
     - With all 256 entries live and two arrivals of different ports waiting,
       one completion lets exactly one of them merge, the older one
   * - ``refuse_wback``
     - Refusals of port 0 for a closing slot are granted as refusals while a
       write-back of slot 0 is held in its list, and the write-back is granted
       normally once the hold ends

``wake_rotate`` parks 24 reads of one list on a held slot behind reads and
writes of their own lines. Completions then release one of them alone, which
sets the pointer, and after that one entry below and one above it in each
cycle, so that up to 11 entries wait below the pointer while higher ones are
taken. The list is granted in append order once the hold ends, and that order
must equal the round robin over the entries pending in each cycle, which the
test computes from the completion cycles and the entries that the grants name.
At least one take must pass over a lower pending entry.

Formal proofs
-------------

``make formal`` runs one SymbiYosys proof per harness in ``dv/formal``, at most
three side by side, and prints one line per proof and the totals. Every proof
is unbounded. abc pdr finds its own invariant. smtbmc proves by k-induction,
and where the property alone is not inductive (lists and fault queues) the
harness also asserts the invariant that makes it so. A failed, undecided or
timed-out proof, a missing tool or a crash fails the target. A failing proof
listed in the ``[formal]`` section of ``dv/known_issues.txt`` is printed but
does not fail the target, and a listed proof that passes does.

Yosys reads the design through ``read_slang``, which takes immediate
assertions and single-expression clocked assertions but no implications or
sequences. Each harness therefore drives the unit from free inputs, keeps small
helper flops (a shadow count, a followed item, a count of offers that passed a
waiting requester) and asserts over them. The same property is written as
concurrent SVA in the bound checker of the unit, where it runs in every
Verilator simulation that includes the checker. A harness restricts its inputs
to what the surrounding design delivers, and the checker asserts those
restrictions too. Where the solver picks one item to follow, such as a record,
a slot or a queue entry, the proof holds for every choice. Reset is asserted in
the first cycle and may be asserted again in any later cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 17 34 11 9 15

   * - Proof
     - Unit and size
     - Property
     - Engine
     - Depth
     - Checker property
   * - ``smie_fifo``
     - ``smie_fifo``, depths 3 and 4, 2 bits wide
     - An item leaves after exactly the items pushed before it, with its own
       data. The count, ``pop_valid`` and ``push_ready`` follow the handshakes
     - abc pdr
     - Unbounded
     - ``smie_fifo_chk``: ``a_pop_order``, ``a_count_exact``
   * - ``smie_ingress_order``
     - ``smie_ingress_order``, 4 trackers, 4 IDs
     - A tracker is blocked exactly while an older live tracker with its ID
       exists
     - abc pdr
     - Unbounded
     - ``smie_ingress_chk``: ``a_rd_order_exact``, ``a_wr_order_exact``
   * - ``smie_optable_lists``
     - ``smie_optable_lists``, 4 lists, 4 entries
     - A pick returns the oldest entry appended to its list and not yet
       picked, lane W appending ahead of lane M
     - smtbmc bitwuzla
     - Unbounded
     - ``smie_optable_chk``: ``a_pick_in_list_order``
   * - ``smie_optable_wake``
     - ``smie_optable_wake``, 8 entries
     - A pending entry stays pending until w0 takes it, w1 holds only an entry
       that was pending or the same-list successor, and a pending entry is
       taken within as many round-robin takes as there are entries
     - abc pdr
     - Unbounded
     - ``smie_optable_chk``: ``a_pending_kept``, ``a_take_pending``,
       ``a_wake_bound``
   * - ``smie_keystore_keyuse``
     - ``smie_keystore_keyuse``, full size
     - The count of a slot equals the key uses of the slot begun and not
       ended, two cycles after the events, so a zero count leaves no use
       outstanding
     - smtbmc yices
     - Unbounded
     - ``smie_keystore_chk``: ``a_keyuse_exact``
   * - ``smie_faultq``
     - ``smie_faultq``, full size
     - A record filed to a queue with room is taken, and is the head once the
       records filed before it are popped. A record filed to a full queue is
       dropped, sets OVERFLOW and is counted in the drops until a clear
     - smtbmc yices
     - Unbounded
     - ``smie_faultq_chk``: ``a_head_in_order``, ``a_count_exact``,
       ``a_drops_exact``
   * - ``smie_arb_group``
     - ``smie_arb_group``, full size
     - A slot with a refusal in every cycle is offered within 8 cycles. A slot
       with a normal candidate and a positive deficit is offered within 8
       cycles in which its group offers no refusal
     - abc pdr
     - Unbounded
     - ``smie_arb_group_chk``: ``a_refuse_offered``, ``a_positive_offered``
   * - ``smie_arb_source``
     - ``smie_arb_source``, full size
     - A refusal or normal group candidate, or the refusal list, with a
       positive deficit in every cycle is offered within 9 cycles. The choice
       takes the first nonempty tier and a late candidate only when the source
       has no other. The refusal list deficit stays between one below the
       floor and its quantum of one, and a pick made alone leaves it no new
       debt
     - abc pdr
     - Unbounded
     - None. ``smie_arb_chk`` checks only the validity and tier of the source
       candidates
   * - ``smie_maint``
     - ``smie_maint``, full size
     - A request taken from a client reaches the op table once and unchanged,
       a waiting client is taken within three loads of the source, and the
       slot of every request not yet taken by the op table is reported pending
     - abc pdr
     - Unbounded
     - ``smie_maint_chk``: ``a_taken_forwarded``, ``a_forwarded_once``,
       ``a_round_robin``, ``a_slot_pending``
   * - ``smie_optable``
     - ``smie_optable`` with its merge, wake stages and lists, 4 entries,
       2 slots, one port and the maintenance source, 2 line bits (15 lists)
     - (a) An operation is answered only after every older operation of its
       line has completed. (b) An operation is answered only after every older
       operation of its port, channel and ID has been answered. (c) An arrival
       takes a free entry, and every answer names a live operation that has not
       been answered, with its own line, source, tracker, slot and kind and the
       domain and generation of its slot. (d) An operation in its ready list is
       answered within ``NUM_OPS`` + 2 cycles of its append while its list is
       picked in every cycle in which it holds an entry. A full table takes a
       waiting arrival two cycles after an entry frees in c1
     - smtbmc bitwuzla
     - Unbounded
     - ``smie_optable_chk``: ``a_line_order``, ``a_id_order``,
       ``a_answer_once``, ``a_take_free``, ``a_list_bound``,
       ``a_answer_after_pick``, ``a_full_merge``

The restrictions on the inputs are asserted in simulation by
``a_append_not_queued``, ``a_lanes_differ`` and ``a_pick_queued`` (lists),
``a_pending_parked`` and ``a_fast_parked`` (wake stages),
``a_rd_release_unblocked`` and ``a_wr_release_unblocked`` (ingress order),
``a_keyuse_ends_begun`` (key use), ``a_pick_nonempty`` (arbiter group) and
``a_client_stable`` (maintenance source).

The ready lists and wake stages are proved at reduced sizes through the
``LISTS`` and ``ENTRIES`` parameters of ``smie_optable_lists`` and
``smie_optable_wake``, whose defaults are the full sizes. The op table as a
whole is proved at the sizes set by the defines in its sby file (see the sizes
in ``doc/design.rst``). At 8 entries the induction step ran for more than ten
minutes without an answer, so the proof is sized at 4. Its harness keeps a
record of every operation from the cycle its arrival is taken: its fields, the
live operations merged before it, its list and place in the list, and whether it
has been answered. An operation is live until its completion input, or until its
refusal output. The inputs follow the rules of the units around the op table:

* A port sends OP_READ, OP_WRITE and OP_PWRITE, the maintenance source the
  other kinds, each with its own source number.
* The arbiter picks only a list with an entry appended and not yet picked
  (``a_pick_queued``), names a list the way the op table does, and picks the
  refusal list as a refusal.
* Each normal grant completes once, on one completion input, in a cycle after
  its grant output (``a_cpl_live``, ``a_cpl_distinct``).
* For (d) only, the list of the followed operation is picked in every cycle
  in which it holds an entry. In simulation the same bound is checked without
  this rule, as at most ``NUM_OPS`` - 1 picks of the list passing a queued
  entry (``a_list_bound``) and an answer two cycles after the pick
  (``a_answer_after_pick``).

Arrival times, slot state, the release query and the completion timing are
free. The stale write-back ports are tied off, because the op table only
passes them to the arbiter. The property alone is not inductive, so the harness
also asserts an invariant that ties the state of the op table to the record:
each live entry is parked, pending, waking, queued or granted, with its fields,
list and links as the record gives them, a hazard wait exactly while an older
operation of its line is in the table and an ID wait exactly while an older
operation of its key has not yet released it. This invariant is also the
argument that no operation is lost. An operation waits only behind an older
live one, so the oldest live operation is always pending, waking, queued or
granted. A pending entry is passed by at most ``NUM_OPS`` round-robin takes
(``smie_optable_wake``), and w0 takes a same-list ID successor ahead of the
round robin only while a chain of such successors lasts. A queued entry is
answered under (d), and a granted one is answered two cycles after its pick
and completes when its completion comes.

All ten proofs pass with SymbiYosys 0.68 and Yosys 0.69. In ``.ci/run`` on
commit c83f045 ``make formal`` took 1.4 processor minutes, with
``smie_optable`` the longest proof at 50 seconds. Each sby file stops its proof
after 300 seconds, ``smie_optable`` after 540, so a heavily loaded machine can
stop the op table proof before it closes.

Coverage
--------

``make coverage`` measures the design files ``rtl/*.sv`` over the runs of the
last ``make test``. Every test model is built once, with Verilator's line and
user coverage counters (``--coverage-line --coverage-user``), and every run of
``make test`` writes its counters to ``$(BUILD)/cov/dat/<run>.dat``. The target
runs no test. It merges the counters of all runs with ``verilator_coverage``
and reports every file and the totals. The testbenches and the checkers under
``rtl/chk`` are built without line counters and keep only their cover points.
Runs made for other purposes, such as the planted faults and ``search-w3``,
write their counters to ``/dev/null``, and the top-level model of a planted
fault is built without counters.

Verilator places a counter on each block of procedural statements and on each
arm of a decision. Counters at the same source position are added up over
instances, configurations and testbenches, and the two measures are taken from
them as follows:

* Lines. A source line is hit when a counter whose block holds the line has
  counted at least once. The total is over the lines that some counter holds,
  so continuous assignments and port connections, which carry no counter, are
  not part of it. Seven files have no counter at all (``smie_top``, the five
  packages and ``smie_aes_key_step``).
* Branches. Each arm of a decision is one branch, hit when its counter has
  counted at least once. These are the counters of Verilator's branch type
  (both arms of every ``if`` and every ``?:``) and the line counters that
  Verilator marks ``case``, ``if``, ``else`` or ``elsif``, which are the items
  of a ``case`` (``default`` included) and the arms of an ``if`` and
  ``else if`` chain. Plain blocks such as an ``always`` body are not branches.

The target fails when lines or branches are below 90% in total, when a run of
``make test`` left no coverage data, when a line of the merged data cannot be
read, when a waiver no longer applies, or when a cover point below is missing
from the data or never hit. A failing test fails ``make test``. It prints every
file's figures, the counters still missed and one summary line per measure.

``dv/coverage_waivers.txt`` lists each excluded range with the text its first
line must hold, the kinds of counter it excludes where not all of them, and
the reason. A waiver whose first line no longer holds its text, or whose range
holds no missed counter, fails the target. A range is waived for one of two
reasons. A guard that no register value can reach is defensive. A block that
ends in ``return`` is never counted, because Verilator 5.052 does not increment
the counter of such a block. The one waiver is of the second kind, the status
translation of the registers.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Measure
     - ``make coverage``
     - Target
   * - Lines
     - 100.0% (3,097 of 3,097) after the waiver
     - At least 90%
   * - Branches
     - 100.0% (1,144 of 1,144) after the waiver
     - At least 90%
   * - Cover points
     - 30 of 30 hit
     - Every one hit

The counters change no result of a top-level test or of the unit testbenches
other than the search. Verilator draws the random initial value of each
variable from a hash of its name, so the values do not depend on what else a
build holds, and the testbenches carry no counters. This was compared when the
suite had 97 top-level runs, and has not been repeated on the 171 runs of the
current suite. The logs of those 97 runs and of the crypto, key store, ingress,
op table and write path testbenches were the same with and without counters,
figures included. The search testbench draws its random numbers in another
order when the model has counters: its weight-2 job took 132,043 cycles instead
of 132,045, with the same 544 checks passing (the suite has 634 checks).
Its test model is therefore built without counters, and ``make coverage``
builds a second search model with them and runs the search suite once more.

The counters make the top-level model about 1.6 times slower, which the shared
build more than repays. Measured in ``make test`` on three cores of a loaded
machine, at 97 top-level runs, building every model with counters took 2,400
processor seconds and the runs 890, of which the top-level runs took 757 (461
without counters).
A second set of models and runs for coverage alone took about 35 processor
minutes to build and 10 to run at that size. ``make coverage`` took 1.6
processor minutes in ``.ci/run`` on commit c83f045, nearly all of it the search
model.

Cover points
~~~~~~~~~~~~

Each cover point is a ``cover property`` in a bound checker. The coverage
target fails when one of them is missing from the data or never hit.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Cover point
     - Checker
     - Hit when
   * - ``cov_up_read_okay``
     - ``smie_top_chk``
     - An upstream R beat is taken with OKAY
   * - ``cov_up_read_slverr``
     - ``smie_top_chk``
     - An upstream R beat is taken with SLVERR
   * - ``cov_up_write_okay``
     - ``smie_top_chk``
     - An upstream B is taken with OKAY
   * - ``cov_up_write_slverr``
     - ``smie_top_chk``
     - An upstream B is taken with SLVERR
   * - ``cov_dn_read_error``
     - ``smie_top_chk``
     - A downstream R is taken with an error response
   * - ``cov_dn_write_error``
     - ``smie_top_chk``
     - A downstream B is taken with an error response
   * - ``cov_up_ar_backpressure``
     - ``smie_top_chk``
     - ARVALID has waited without ARREADY on each of the four ports
   * - ``cov_up_aw_backpressure``
     - ``smie_top_chk``
     - AWVALID has waited without AWREADY on each port
   * - ``cov_up_w_backpressure``
     - ``smie_top_chk``
     - WVALID has waited without WREADY on each port
   * - ``cov_up_r_backpressure``
     - ``smie_top_chk``
     - RVALID has waited without RREADY on each port
   * - ``cov_up_b_backpressure``
     - ``smie_top_chk``
     - BVALID has waited without BREADY on each port
   * - ``cov_dn_ar_backpressure``
     - ``smie_top_chk``
     - The memory holds ARREADY low while ARVALID is high
   * - ``cov_dn_aw_backpressure``
     - ``smie_top_chk``
     - The memory holds AWREADY low while AWVALID is high
   * - ``cov_dn_w_backpressure``
     - ``smie_top_chk``
     - The memory holds WREADY low while WVALID is high
   * - ``cov_dn_r_backpressure``
     - ``smie_top_chk``
     - The engine holds RREADY low while RVALID is high
   * - ``cov_apb_wait``
     - ``smie_regs_chk``
     - An APB access waits for PREADY
   * - ``cov_read_behind_write``
     - ``smie_optable_chk``
     - A read waits behind a write or partial write of its line
   * - ``cov_init_behind_write``
     - ``smie_optable_chk``
     - An init line waits behind an upstream write of its line
   * - ``cov_write_behind_init``
     - ``smie_optable_chk``
     - An upstream write waits behind an init line of its line
   * - ``cov_scrub_behind_write``
     - ``smie_optable_chk``
     - A scrub read waits behind an upstream write of its line
   * - ``cov_keyload_in_flight``
     - ``smie_keystore_chk``
     - A key load drains while operations of its slot are in flight
   * - ``cov_release_in_flight``
     - ``smie_keystore_chk``
     - A slot release drains while operations of its slot are in flight
   * - ``cov_fault_overflow``
     - ``smie_faultq_chk``
     - A record is dropped because its domain's queue is full
   * - ``cov_scrub_fault``
     - ``smie_rverify_chk``
     - A scrub read fails its check and files a SCRUB record
   * - ``cov_pwrite_fail``
     - ``smie_wpath_chk``
     - A partial write meets a line that fails its check
   * - ``cov_correct_fixed``
     - ``smie_search_chk``
     - A ``correct`` job ends FIXED
   * - ``cov_correct_none``
     - ``smie_search_chk``
     - A ``correct`` job ends NONE
   * - ``cov_correct_ambiguous``
     - ``smie_search_chk``
     - A ``correct`` job ends AMBIGUOUS
   * - ``cov_correct_stale``
     - ``smie_search_chk``
     - A ``correct`` job ends STALE
   * - ``cov_correct_shared``
     - ``smie_search_chk``
     - Two or more ``correct`` jobs are running at once

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds the planted faults, one a row. A row names the
file and line, the old and the new text, the suite whose model the fault is
built into (``suite``), the one test of that suite that catches it (``test``)
and the seed of that test (``seed``). Rows are only ever added. A row leaves the
table only when its copy does not build or its line is gone.
Row M37 left the table when the raw read request line of the correction
search that it named was rewritten for job epochs.

``scripts/mutants.py draw --count <n>`` draws the lines of new rows with
``shuf``, from a random stream seeded by ``--seed``, and appends them with no
test and ``ci`` set to ``no``. Half of the rows are control lines (a condition,
a handshake, or a state, count, pointer or credit name) and half data lines.
The extra row of an odd count is a control row, and a class with too few
candidate lines passes the rest of its share to the other. ``--units`` limits
the draw to the files whose names begin with the given prefixes, and
``--since <revision>`` to the lines that changed since that revision. A line
already in the table is not drawn again. The table is committed with the new
rows before they are run.

``make mutants`` (``scripts/mutants.py run``) first builds the models of an
unchanged copy of the tree and runs every named test on them. It then copies
the tree once per row, puts the new text in place of the old in the copy and
builds the suite's model there. The row's test runs alone on that model with
its seed and ``+stop_at_failure``, so a unit testbench ends at its first
failing check and a top-level test at its first error, with its FAIL line. A
failed assertion of a bound checker stops either at once. Each row gets one
line with its verdict and processor time, and the target ends with the totals.

``scripts/mutants.py run --rows M41,M49`` runs the named rows only, after the
unchanged copy of their suites has been built and has passed the named tests. A
name that the table does not hold fails the run, and so does a row whose
``ci`` column is ``no`` unless ``--all`` is given.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Verdict
     - When
     - Result
   * - killed
     - The test failed a check, an assertion or its cycle watchdog
     - Passes
   * - survived
     - The test passed
     - Fails, unless the note waives the row
   * - no build
     - The copy did not build
     - Fails
   * - gone
     - The old text is no longer in the file
     - Fails
   * - no test
     - The row names no test, or the testbench does not know the name
     - Fails
   * - bad test
     - The named test fails on the unchanged copy, so the row is not run
     - Fails
   * - timed out
     - The build or the test took more than an hour of wall time
     - Fails
   * - no verdict
     - The test ended in error without a failing check, for example a crash
     - Fails

A row whose note begins with ``equivalent`` is not run, and the note names its
proof. A waived row names ``all`` as its test and runs the suite's full run on
each seed it lists. It must survive, and a waived row that is killed fails the
target until its note is removed. Its full run is not repeated on the unchanged
copy, because a failure there would kill the row and fail the target too.

Each suite selects one test as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 32 50

   * - Suite
     - Model
     - One test
   * - ``test-maint``
     - Top level, default build
     - ``+TEST`` and ``+SEED`` of ``mk/dv.mk``
   * - ``test-optarb``
     - Op table and arbiter
     - ``+test=<name>`` on seed 1 or 2
   * - ``test-search``
     - Correction search
     - ``+test=<name>``
   * - ``test-ingress``
     - Ingress and downstream port
     - ``+test=<name>``
   * - ``test-wrv``
     - Write path, read verifier and fault queue
     - ``+test=<name>``, named as its task without ``test_``
   * - ``test-keystore``
     - One of the four key store and register testbenches
     - The testbench, because its tests continue one another's state
   * - ``test-crypto``
     - Crypto datapath
     - The whole run, because its random phase checks what the directed
       phases left

The initializer, scrubber and maintenance source have no unit testbench, so
their faults are caught by top-level tests of the default build. Every other
unit's faults are caught in its own testbench, whose model builds and runs in
a fraction of the time of the top level.

``scripts/mutants.py discover`` finds the test of each row that names none. It
builds the row's copy once and runs every test of the suite on it, one at a
time in the order of the full run (``make -s <suite>-list``), and writes the
first test that kills the row, with its seed, into the table. A test run alone
starts from a fresh random sequence, so the named test is the one that kills
the fault when run alone. A row whose named test no longer kills it is a
survivor and needs a new test or an equivalence proof.

Rows start with the waived rows and then the top-level rows, on as many
workers as there are cores. Each row's build gets one compile job while more
rows wait than there are workers, and a share of the cores after that.

The top-level model of a planted fault is built with assertions on, without
coverage counters, which no planted-fault run reads, and at ``-O0``, because
its build is long and its one test short. The unit models are built with the
options of ``make test``. The unchanged copy is built with the same options as
the rows before any row starts, and ccache gives every row the objects of the
files that its fault leaves unchanged. Note that GCC writes a different
precompiled header each time it compiles the same header. A row that compiled
the header of its model anew would miss the cache for every object that
includes it, so the copy's header is in the cache before the rows start.

A row costs one partial rebuild of its model and one short test. Measured with
``scripts/mutants.py run --rows M41,M42,M49 --jobs 1 --make-jobs 2`` from an
empty ccache, the unchanged top-level copy took 269 processor seconds and each
row 51 to 54, nearly all of it verilation, or 45 to 46 once the rows' own
objects were cached. The top-level model of ``make test`` takes about 800
processor seconds to build from an empty cache
(``make build/dv/default/smie_tb``). With the unit models of
``make test`` in the cache, the unchanged unit copies of
``--rows M05,M07,M08,M09,M15,M32`` took 71 processor seconds and the rows 6 to
48 each. The two waived rows run the op table suite on seed 1 only, because
their faults write past the ends of arrays that nothing reads, so a second seed
adds no chance of a kill, and rebuild most of its model (``--rows M29``).

Gate-level tests
----------------

``make gate`` checks the netlist that ``make synth`` writes, or the one named
by ``GATE_NETLIST``. It reads the cell models from the flow directory in
``FLOW_HOME``, is run by hand after synthesis and is not part of CI. The three
checks below run to their end, and the target fails if any fails or cannot run.

``gate-test`` builds the top-level testbench against the netlist in place of
the RTL and runs ``top_port0`` with seed 11 from random initial state, with the
Verilator options of the RTL runs (``--x-initial unique``,
``+verilator+rand+reset+2``). The test sends 300 requests through port 0 with
back-pressure on both sides, and the scoreboard checks every answer against
the reference model. It reads nothing inside the design. With ``SMIE_GATE``
defined the testbench instantiates ``smie_top`` without parameters, because
the netlist keeps none and is synthesized with the search and the scrubber, and
it leaves out the forced acceptance of ``top_search_ambiguous``. The bound
checkers are not compiled, because they bind to RTL signals.

Verilator needs several times the memory of the largest unit to read the whole
netlist at once. The target therefore splits the netlist into its units,
verilates each unit alone into a library, and builds the testbench with the
glue module of ``smie_top`` and those libraries. The C++ is compiled without
optimization.

``gate-units`` builds the top-level testbench 18 times, each time with one
unit's synthesized netlist in place of its RTL and every other unit left as
RTL. ``dv/gate/unit_wrapper.py`` renames the netlist module and wraps it in a
module with the RTL name and parameters. The four ingress ports share one RTL
module, so the wrapper of a port picks the netlist for its own ``PORT`` and a
renamed RTL copy for the other three. Each build runs one short test with the
full scoreboard: ``top_maint_cmds`` (seed 49) for the maintenance source, the
initializer and the scrubber, ``top_search_w1_time`` (seed 86) for the
correction search and ``top_random_mixed`` (seed 21) for every other unit. The
bind files of checkers that bind into the substituted unit, or name its
internal signals, are left out of that build (``mk/gate_units.mk`` lists them
per unit). A netlist whose RTL stamp differs from the tree fails its unit.

``gate-reset`` checks every unit of ``smie_top`` and the glue of ``smie_top``,
each from its own netlist, in Icarus (``-g2012``). A unit uses its routed
netlist when ``make pnr`` has written one and its synthesized netlist
otherwise, and a missing netlist fails the target. ``make synth`` writes beside
every netlist a stamp of the RTL files, parameters and defines it was made from
(``syn/rtl_stamp.py``). Both checks fail on a netlist whose stamp is missing or
differs from the tree, and ``gate-reset`` also on a routed netlist older than
the synthesized one beside it. ``dv/gate/reset_tb.py``
writes the testbench of each netlist from its port list (the testbenches in
``dv/gate/`` are generated by it). Data inputs that come with their own valid
are driven X, inputs named ready are held high and every other input is held
low. ``rst_n`` is X for 4 cycles, low for 16 and then high. After release every
output must be known, except data that comes with a valid, which must be known
only while that valid is high, and read data of a RAM read enable that the
testbench holds low. The glue runs with every unit replaced by a stub built
from the glue synthesis. ``gate-reset-top`` runs the earlier check of the whole
stitched netlist (``dv/gate/smie_gate_reset_tb.v``), whose control outputs are
the VALID and READY outputs of every AXI channel, ``pready``, ``pslverr`` and
``irq``.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Cells
     - Icarus
     - Verilator
   * - Logic
     - Library models (AO, INVBUF, OA and SIMPLE, RVT, TT)
     - Library models
   * - Flops
     - Library models (SEQ), whose UDP tables give the X behaviour
     - ``dff.v`` of the flow and ``dv/gate/smie_gate_flops.v``
   * - Memory macros
     - ``dv/gate/smie_gate_macros.v``
     - ``dv/gate/smie_gate_macros.v``

Verilator turns the UDP tables of the flop library into several times the code
of a plain flop, so its build reads plain models of the two flops that
synthesis uses (``DFFHQx4`` and ``DFFASRHQNx1``).

The Verilog that the flow ships for the memory macros cannot be used.
``fakeram7_64x256`` is an empty black box, and the register file models have
the pins of a one-port RAM and merge a write into the old word with OR.
``dv/gate/smie_gate_macros.v`` models the three macros with the pins of their
Liberty views and the behaviour that ``smie_ram_1p`` and ``smie_ram_1r1w``
expect: one cycle of read latency, active-high enables, a write mask per bit on
the register files, and the old word from a read of the word written on the
same edge. The read output is unknown after a cycle without a read, so a
wrapper that failed to hold its last word would fail the test.
