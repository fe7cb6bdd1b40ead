Stade-MIE interface
===================

Stade-MIE is an inline memory integrity engine for one memory channel. It sits
between four upstream AXI4 slave ports and one downstream AXI4 master that leads
to the memory controller. Each 64-byte line in memory carries a 64-bit tag in
the channel's ECC lanes, which the downstream port carries on WUSER and RUSER.
The engine tags lines on their way down and checks them on their way up.
A line whose tag does not match is answered with SLVERR and a poison bit and is
recorded as a fault, and it is not repaired unless firmware asks for it.

Tags are computed under one of 64 key slots, named by the AxUSER field of each
request. Each slot belongs to one of eight domains. The engine does not check
which master names a slot, so AxUSER must be driven by logic that the domains
trust. Firmware drives the engine
through an APB slave with one 4 KB register page per domain. Nothing that
belongs to one domain (key, fault record, correction result, slot state) can be
read through the page of another.

The block has one clock, ``clk``, and one asynchronous active-low reset,
``rst_n``.

Ports
-----

The upstream signals are arrays indexed by port (``[NUM_PORTS-1:0]``, four
ports), so a width of 4 x 8 means eight bits for each port.

Clock, reset and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

============  =========  =====  ==============================================
Signal        Direction  Width  Description
============  =========  =====  ==============================================
``clk``       in         1      Clock, 400 MHz
``rst_n``     in         1      Asynchronous reset, active low
``irq``       out        8      Level interrupt of each domain (bit d for d)
============  =========  =====  ==============================================

Upstream AXI4 slave ports
~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  =========  ========  ====================================
Signal                 Direction  Width     Description
=====================  =========  ========  ====================================
``s_axi_awid``         in         4 x 8     Write ID
``s_axi_awaddr``       in         4 x 40    Byte address, bits [5:0] ignored
``s_axi_awlen``        in         4 x 8     Must be 0, see `Bursts`_
``s_axi_awsize``       in         4 x 3     Ignored
``s_axi_awburst``      in         4 x 2     Ignored
``s_axi_awuser``       in         4 x 6     Key slot of the write
``s_axi_awvalid``      in         4 x 1
``s_axi_awready``      out        4 x 1
``s_axi_wdata``        in         4 x 512   Line data, byte k on lane k
``s_axi_wstrb``        in         4 x 64    Byte strobes
``s_axi_wlast``        in         4 x 1     Ignored, see `Bursts`_
``s_axi_wvalid``       in         4 x 1
``s_axi_wready``       out        4 x 1
``s_axi_bid``          out        4 x 8     Write ID
``s_axi_bresp``        out        4 x 2     OKAY or SLVERR
``s_axi_bvalid``       out        4 x 1
``s_axi_bready``       in         4 x 1
``s_axi_arid``         in         4 x 8     Read ID
``s_axi_araddr``       in         4 x 40    Byte address, bits [5:0] ignored
``s_axi_arlen``        in         4 x 8     Must be 0, see `Bursts`_
``s_axi_arsize``       in         4 x 3     Ignored
``s_axi_arburst``      in         4 x 2     Ignored
``s_axi_aruser``       in         4 x 6     Key slot of the read
``s_axi_arvalid``      in         4 x 1
``s_axi_arready``      out        4 x 1
``s_axi_rid``          out        4 x 8     Read ID
``s_axi_rdata``        out        4 x 512   Line data
``s_axi_rresp``        out        4 x 2     OKAY or SLVERR
``s_axi_rlast``        out        4 x 1     High on the last beat of a response
``s_axi_ruser``        out        4 x 1     Poison, high when the tag failed
``s_axi_rvalid``       out        4 x 1
``s_axi_rready``       in         4 x 1
=====================  =========  ========  ====================================

The upstream ports have no AxLOCK, AxCACHE, AxPROT, AxQOS, AxREGION, WUSER or
BUSER signals. AxSIZE and AxBURST are accepted and ignored, because a request
always transfers one whole line. The six low address bits are ignored, so the
line is ``AxADDR[39:6]``.

Downstream AXI4 master
~~~~~~~~~~~~~~~~~~~~~~

=====================  =========  =====  =======================================
Signal                 Direction  Width  Description
=====================  =========  =====  =======================================
``m_axi_awid``         out        8      Op table index of the write
``m_axi_awaddr``       out        40     Line address, bits [5:0] zero
``m_axi_awlen``        out        8      Always 0
``m_axi_awsize``       out        3      Always 6 (64 bytes)
``m_axi_awburst``      out        2      Always INCR (1)
``m_axi_awvalid``      out        1
``m_axi_awready``      in         1
``m_axi_wdata``        out        512    Line data
``m_axi_wstrb``        out        64     Always all ones
``m_axi_wlast``        out        1      Always 1
``m_axi_wuser``        out        64     Tag of the line
``m_axi_wvalid``       out        1
``m_axi_wready``       in         1
``m_axi_bid``          in         8      Op table index
``m_axi_bresp``        in         2      Any value other than OKAY is an error
``m_axi_bvalid``       in         1
``m_axi_bready``       out        1
``m_axi_arid``         out        8      Op table index of the read
``m_axi_araddr``       out        40     Line address, bits [5:0] zero
``m_axi_arlen``        out        8      Always 0
``m_axi_arsize``       out        3      Always 6 (64 bytes)
``m_axi_arburst``      out        2      Always INCR (1)
``m_axi_arvalid``      out        1
``m_axi_arready``      in         1
``m_axi_rid``          in         8      Op table index
``m_axi_rdata``        in         512    Line data
``m_axi_rresp``        in         2      Any value other than OKAY is an error
``m_axi_rlast``        in         1      Not checked
``m_axi_ruser``        in         64     Stored tag of the line
``m_axi_rvalid``       in         1
``m_axi_rready``       out        1
=====================  =========  =====  =======================================

The downstream port has no AxLOCK, AxCACHE, AxPROT, AxQOS, AxREGION, AxUSER or
BUSER signals.

APB slave
~~~~~~~~~

=============  =========  =====  ===============================================
Signal         Direction  Width  Description
=============  =========  =====  ===============================================
``psel``       in         1
``penable``    in         1
``pwrite``     in         1
``paddr``      in         15     ``paddr[14:12]`` is the page, which is the domain
``pwdata``     in         32
``prdata``     out        32
``pready``     out        1      Low while the block is in reset or zeroization
``pslverr``    out        1      High for an access to an unmapped offset
=============  =========  =====  ===============================================

Tag construction
----------------

The tag of a line depends on the line's data, its address and the two 128-bit
keys K1 and K2 of its slot. The model, the RTL and the test vectors share these
conventions.

- Line byte k is AXI byte lane k (``data[8k+7:8k]``). Block i (0 to 3) is bytes
  16i to 16i+15, and byte n of a block is AES input byte n in FIPS-197 order
  (byte 0 is the first byte of the state, column 0, row 0).
- The tweak input is a 16-byte block. Bytes 0 to 7 hold the line's byte address
  (``line << 6``, low six bits zero) in little-endian order, and bytes 8 to 15
  are zero. T = AES-128_K1(tweak input).
- T·x is the IEEE 1619 doubling. T is read as a little-endian 128-bit integer
  (byte 0 least significant) and shifted left by one, and 0x87 is XORed into
  byte 0 when bit 127 was set. T·x^0 = T.
- E_i = AES-128_K1(B_i XOR T·x^i) for the four blocks B_i, and
  S = E_0 XOR E_1 XOR E_2 XOR E_3.
- The tag is bytes 0 to 7 of AES-128_K2(S) read as a little-endian 64-bit value
  (byte 0 in ``tag[7:0]``). It is carried on ``m_axi_wuser[63:0]`` and
  ``m_axi_ruser[63:0]``.
- A key is written through APB as four 32-bit words. Word w holds key bytes 4w
  to 4w+3 with byte 4w in bits [7:0].

A line passes when its stored tag equals the tag computed under the current key
and generation of the slot named by the request.

Upstream transfers
------------------

A request moves one 64-byte line in one beat. The slot is taken from ARUSER
or AWUSER and the line from ``AxADDR[39:6]``.

Reads
~~~~~

A read is accepted at its AR handshake when the port has a free read tracker
(32 per port). The response is one beat with RLAST high. It carries the line
with OKAY and RUSER 0 when the line passed, and SLVERR otherwise as listed in
`Errors`_. The read tracker is freed at the R handshake, and a new AR can take
it from the next cycle on.

Writes
~~~~~~

A write is accepted at its AW handshake when the port has a free write tracker
(16 per port). W beats are accepted only for writes whose AW has already been
accepted, in AW order, from the cycle after that AW handshake. WREADY is driven
from registers alone. A port takes a beat while its one-beat W register is
empty or is emptied in that cycle (a burst beat in any cycle), and the write
path empties one register per cycle in round robin, so a port alone takes one
beat per cycle and the four ports together take one beat per cycle. A write
with all 64 strobes set is a full write. Any other strobe pattern, including
all zero, makes a partial write, which reads the line, verifies it, replaces
the bytes whose strobe is set and writes the line back with a new tag.

The B response of a full write is sent once the tagged line is queued for the
memory, and that of a partial write once the merged line is queued. The line
reaches the memory later, but later requests to the line are ordered behind
it (see `Ordering`_). The write tracker is freed at the B handshake, and a new
AW can take it from the next cycle on.

Bursts
~~~~~~

A request with AxLEN other than 0 is not performed. A read burst is answered
with AxLEN+1 consecutive R beats of zero data, SLVERR and RUSER 0, with RLAST on
the last beat, and no other response of the port comes between them. A write
burst has all its W beats accepted (WLAST is not checked) and is then answered
with one B of SLVERR. A burst takes a tracker like any other request (a read
burst frees it at the handshake of its last beat), follows the same-ID order of
its port, touches no memory and files no fault record.

Response order
~~~~~~~~~~~~~~

R responses of one port leave in the AR order of their ID, and B responses in
the AW order of their ID. Responses with different IDs, and reads and writes
with the same ID, are not ordered against each other.

Downstream transfers
--------------------

A downstream transfer is one beat of one line, as shown in the port table.
The downstream ID is the op table index of the operation (0 to 255). At most 128
reads are outstanding from AR to R and at most 64 writes from AW to B. Two
transfers outstanding at the same time do not share an ID or a line, because
same-line operations are performed one after another. Responses may return in
any order, and each outstanding ID must be answered once. A response with an ID
that is not outstanding is a protocol error, after which the behaviour is not
defined. ``m_axi_bready`` is high except while the block is held in reset.
``m_axi_rready`` is also low then, and it can fall while the MAC input serves a
partial-write merge or, on its turn, the tag of a full write, init line or
write-back, or while a key is being written.

Operations
----------

The engine performs seven kinds of line operation. Reads and writes come from the
upstream ports. Init lines, scrub reads, raw reads and write-backs come from the
maintenance source, which serves the initializer, the scrubber and the correction
search and is arbitrated like a fifth port.

=================  ============================  ==========================  =======
Operation          Memory access                 Upstream answer             MAC use
=================  ============================  ==========================  =======
Read               Read                          R                           1
Full write         Write                         B when queued               1
Partial write      Read, then write on a pass    B when queued, or SLVERR    2
Init line          Write of a zero line          None                        1
Scrub read         Read                          None                        1
Raw read           Read                          None (line to the search)   0
Write-back         Write of the corrected line   None                        1
=================  ============================  ==========================  =======

The MAC use column is the number of MAC pipeline slots an operation is charged
by the arbiter. A raw read passes the MAC pipeline only to carry its line and
stored tag to the correction search. It is not charged, because a correction job
issues only one.

Ordering
--------

Arrival
~~~~~~~

Requests are ordered by arrival. A read arrives in the cycle of its AR
handshake. A write arrives in the cycle in which both its AW and its last W beat
have been accepted. A write whose data has not yet come in thus delays no other
request. Arrivals are merged into one order, oldest arrival cycle first.
Ties are broken by lower port (the maintenance source counts as port 4), and
within one port and cycle a write comes before a read. A burst does not arrive
and takes no part in this order. Arrival cycles are compared modulo 2^16, so the
order between two ports holds for arrivals less than 32,768 cycles apart. An
arrival can wait that long only while all op table entries stay live, which
needs masters that hold back their R or B responses for a similar time.

Requests to different lines are performed in any order. Requests to the same
line, from any port, slot or source, are performed one at a time in arrival
order, and each sees the memory contents left by the earlier ones. Reads are
serialized like writes.

Requests with the same port, channel and ID are also granted in arrival order,
and a response does not wait for a same-ID request of a slower slot.

The same-line order, with key loads, releases and the stale watch of the
correction search, was checked with two Murphi models at the smallest sizes at
which requests collide. ``doc/ordering.rst`` describes the models, what they
leave out and their results, and lists the directed tests taken from their
counterexamples. The decisions the models fixed are part of the cases below.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Read that arrives after a same-line write
     - Returns the write's data. The read waits until the write has reached the
       memory (downstream B), even when the write's B was sent earlier.
   * - Write that arrives after a same-line read
     - The read returns the old data.
   * - Write whose AW precedes a same-line read but whose last W beat follows
       the read's AR
     - The read arrives first and returns the old data.
   * - Read and write of one line arriving in the same cycle on one port
     - The write is first, so the read returns the new data.
   * - Same-line requests arriving in the same cycle on two ports
     - The lower port is first.
   * - Two partial writes to one line
     - Each verifies and merges into the line left by the earlier one.
   * - Partial write to a corrupted line
     - The old line fails its tag check. The write is answered with SLVERR,
       nothing is written, and a record of kind PWRITE is filed. The line stays
       corrupted, so later reads also fail until a full write, init line or
       write-back replaces it.
   * - Read behind a failed partial write
     - Returns the unchanged corrupted line with SLVERR and poison.
   * - Refused operation (slot unbound, without a key, or being released)
     - Still waits for its same-line predecessor and its same-ID predecessor,
       a refused one only until its own refusal, then is answered with SLVERR
       without a memory access. It skips the cap, credit and MAC-slot
       conditions and takes one slot of its port's weighted share, so refusals
       of one port never hold back the grants of another.
       Later same-line requests wait for it, and a later read cannot overtake
       an earlier write.
   * - ``key_load`` with traffic of the slot in flight
     - Operations granted before the load finish under the old key and
       generation. A read granted before the load has its R handshake before
       the new key takes effect, so no line verified under the old key is
       released after the load. Operations not yet granted wait and then run
       under the new key. Other slots are not affected, and each slot drains on
       its own.
   * - Lines written before a ``key_load``
     - Carry tags under the old key. After the load they fail with SLVERR,
       poison and a READ record until they are written again. Firmware loads
       the key and then initializes or rewrites the slot's lines.
   * - ``slot_release`` with traffic of the slot in flight
     - Operations granted before the release finish normally (a read through
       its R handshake). Operations of the slot not yet granted are answered
       with SLVERR. A request that arrives while the release is in progress is
       refused when it is merged before completion, also if the slot is bound
       again before its grant. It can wait for its merge behind older
       arrivals, and one merged after completion carries no refused mark, so
       any such request may be served under a binding made after the release.
       The release waits for the operations merged before it and for
       the init lines, scrub reads, raw reads and write-backs of the slot issued
       before the release took effect. It does not wait for upstream requests
       merged after the release began, so a master that keeps using the
       released slot number cannot stall it.
   * - Request arriving while its slot is free (after a release has
       completed, before a rebind)
     - Carries no refused mark. It is answered with SLVERR when the slot is
       still free or without a key at its grant, and is otherwise served under
       the binding and key in force at its grant, like a request that arrives
       after the bind.
   * - ``key_load`` or ``slot_release`` while a master holds RREADY low on a
       granted read of the slot
     - The command waits until the master takes the response, because a read
       uses its key until its R handshake. This cannot deadlock, because a
       granted read waits only for older same-ID reads of its port, which the
       same-ID rule has granted before it.
   * - Requests near the start of a ``key_load`` or ``slot_release``
     - No operation of the slot is granted under the old key or binding later
       than six cycles after the CMD write, and a request is granted no earlier
       than ten cycles after it arrives. A request that arrives three cycles
       before the CMD write or later is therefore always ordered after the
       command. An earlier one that is not yet granted can fall on either side,
       and the testbench accepts both.
   * - Init line beside upstream traffic to the same line
     - Ordered by arrival like any two writes. An upstream request that arrives
       before the CMD write of ``init_range`` is ordered before the job's line,
       and one that arrives after the job has completed is ordered after it.
       One that arrives while the job runs may fall on either side, and the
       testbench accepts both. In every case the line ends up holding either
       the zero line or the upstream data, with a valid tag, and the reads of
       the line see the values in one order.
   * - Scrub read beside upstream traffic
     - Ordered like a read, and a racing write causes no scrub record. A
       scrub does not change memory.
   * - Line rewritten during its correction search
     - The result is STALE and nothing is written (see `Correction search`_).
   * - Two candidate masks accepted for one line
     - The result is AMBIGUOUS and nothing is written.
   * - Commands from two pages at once
     - Each page has separate command registers, and both commands run at the
       same time. The key store checks KEY_LOAD, SLOT_BIND and SLOT_RELEASE one
       per cycle in the order of their CMD writes, and the later command sees
       the slot table as the earlier one left it. A key load or release waits
       only for the drain of its own slot, so commands on different slots do
       not delay each other. FAULT_POP and PORT_WEIGHT do not wait for key
       store commands.
   * - ``key_load`` or ``slot_release`` of a slot with a key load or release in
       progress, from any page
     - BUSY, and the running command continues.
   * - ``slot_bind`` during a release of the slot
     - BUSY.
   * - ``slot_bind`` of the same domain during a key load of the slot
     - Weight and caps are updated at once, and the key load continues.
   * - Two key loads or releases that finish draining in the same cycle
     - The key copies are written one slot at a time, lower page first, and
       each command completes after its own write.
   * - Two fault records of one domain in one cycle
     - Both are queued, the record of the MAC output (READ, PWRITE, SCRUB or
       DN_READ) ahead of the DN_WRITE record.
   * - Write and read with the same ID on one port
     - Not ordered against each other, as in AXI4.
   * - All 256 op table entries live
     - Arrivals wait in their port, and once the port's trackers are taken
       AWREADY or ARREADY stays low. Nothing already merged waits for an
       arrival.

Slots and domains
-----------------

A slot is free after reset. The host binds it to a domain with ``slot_bind``,
after which the owning domain loads its keys with ``key_load``. Requests naming
the slot are served only while it is bound and has a key and no release is in
progress. A ``key_load`` increments the slot's 8-bit generation (modulo
256). An operation carries the generation of its slot from its grant, and its
line passes only when that generation is still current when the tag is
compared. The drain of ``key_load`` makes a mismatch unreachable, and an
assertion checks it.

Arbitration
-----------

Slot weights share the grants of one port among its slots, and port weights
share the grants among the ports and the maintenance source, both by deficit
round robin charged in MAC slots (see `Operations`_). Among the sources that
have work, each receives MAC slots in proportion to its weight, within one
quantum per round. Grants are metered so that the MAC pipeline is offered at
most one line per cycle on average. Any operation may be granted while one MAC
slot is free, and its full cost is charged at the grant, so a partial write is
not starved by single-slot operations.

Requests of one port, slot and class (read, full write or partial write) can be
granted in consecutive cycles, also when they carry the same ID, so a single
port, slot or ID stream is held back only by its trackers (32 reads and 16
writes per port, each held for its round trip). Reads alone, or full writes
alone, from the four ports are granted one line per cycle when the memory
answers within 8 cycles. At longer memory latencies the read trackers and the
64 outstanding downstream writes bound these rates. A request whose same-ID
predecessor is of another slot or class, and which is merged before that
predecessor's grant, is granted no earlier than eight cycles after that grant.

A refusal is charged one MAC slot to its port in the deficit round robin,
although it uses none, and within the port to its slot (or to the port's
refusal list, for a request merged while its slot was being released). A
port's refusals and its other requests take turns for the port's grants by
slot.

The caps ``max_rd`` and ``max_wr`` limit the operations of one slot that are
granted and not yet answered upstream. A read counts from its grant to its R
handshake, and a write from its grant to its B handshake. Maintenance
operations are not capped. A new weight or cap applies to grants made after its
command completes, and a cap is compared with the outstanding count at every
grant. A cap lowered below the number of outstanding operations holds new
grants of the slot until enough are answered.

The weighted share of a port is computed over a window of 10,000 cycles. The
MAC pipeline offers one MAC slot per cycle, and in each cycle that slot is
divided among the sources that have work in proportion to their weights (the
four port weights and the maintenance weight). A source is backlogged while it
has a request that is ready to be granted. Such a request has no unfinished
same-line predecessor, no ungranted same-ID predecessor and room under its
slot's cap, and it is counted only from its earliest grant, so that the
engine's internal pipeline is not counted as waiting. A source has work while
it is backlogged or has a request that waits only for its earliest grant. The
earliest grant of a request is the latest of these cycles:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Event
     - Earliest grant
   * - Arrival of the request (AR or AW handshake)
     - 10 cycles later
   * - Upstream R or B handshake that returns its room under the slot's cap
     - 4 cycles later
   * - Grant of a same-ID predecessor of another slot or class, for a request
       merged before that grant
     - 8 cycles later
   * - Downstream R of a same-line read predecessor
     - 11 cycles later
   * - Downstream B of a same-line write or partial write predecessor
     - 12 cycles later

A same-line predecessor is finished by its downstream response, the R of a
read and the B of a full or partial write. The share of port p is the sum,
over the cycles of the window in which p is backlogged, of
w_p / (sum of w_s over the sources s that have work), in MAC slots. A request
counts as backlogged and as having work up to the cycle before its grant. The
port receives the MAC use of its normal grants in the window and one MAC slot
for each refusal. A grant is not visible at the ports. With nothing else waiting, a
read or partial write appears on the downstream AR channel 12 cycles after its
grant, a full write on the AW channel 39 cycles after it, and the response to a
refusal 3 cycles after it. Under load these delays only grow.

Every port except the one flooding the engine must receive at least 90% of its
share in every window of 10,000 cycles. With port weights {1, 1, 2, 1}, the
maintenance weight at its reset value of 1 and all five sources backlogged
throughout, port 2 is owed 2/6 of a MAC slot per cycle, 3,333 in the window,
and must receive at least 3,000. With the maintenance source idle it is owed
0.40 per cycle, 4,000 in the window, and must receive at least 3,600. A port
whose trackers cannot hold enough requests to stay backlogged is owed only the
cycles in which it is backlogged, so the fairness test offers each measured
port traffic that its trackers can carry at its share.

Registers
---------

All pages have the same layout of 32-bit registers, and page 0, the host page,
also holds the block-wide registers at offsets 0x800 and above. A register's
address is ``page << 12 | offset``, and ``paddr[1:0]`` are ignored. Accesses
complete with PREADY high in the access phase, except while the block is in
reset or zeroization. A write, the W1C of ``FAULT_STATUS`` included, takes
effect at the clock edge that ends its access phase, so the next access sees it.
An access to an unmapped offset completes with PSLVERR, reads as zero and is
ignored on write. Writes to read-only registers are ignored. Write-only
registers read as zero. The host-only registers read as zero from pages 1 to 7
and ignore writes there, without PSLVERR. The names below are
those of ``rtl/smie_regs_pkg.sv``, and ``sw/smie_regs.h`` gives the same names
with the prefix ``SMIE_``.

Registers of every page
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 10 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x534D4945
     - Block identifier
   * - 0x004
     - ``CONFIG``
     - RO
     - build
     - [0] HAS_SEARCH, [1] HAS_SCRUB, the build options
   * - 0x010
     - ``CMD``
     - WO
     - 0
     - [3:0] OPCODE. A write starts a command
   * - 0x014
     - ``CMD_STATUS``
     - RO
     - 0
     - [3:0] CODE, [8] BUSY. CODE reads BUSY (3) while BUSY is set
   * - 0x020
     - ``ARG_SLOT``
     - RW
     - 0
     - [5:0] slot
   * - 0x024
     - ``ARG_DOMAIN``
     - RW
     - 0
     - [2:0] domain
   * - 0x028
     - ``ARG_WEIGHT``
     - RW
     - 0
     - [7:0] weight
   * - 0x02C
     - ``ARG_MAX_RD``
     - RW
     - 0
     - [7:0] read cap
   * - 0x030
     - ``ARG_MAX_WR``
     - RW
     - 0
     - [7:0] write cap
   * - 0x034
     - ``ARG_BASE_LO``
     - RW
     - 0
     - [31:6] byte address bits 31:6, bits [5:0] read as zero
   * - 0x038
     - ``ARG_BASE_HI``
     - RW
     - 0
     - [7:0] byte address bits 39:32
   * - 0x03C
     - ``ARG_LINES``
     - RW
     - 0
     - [31:0] number of lines
   * - 0x040
     - ``ARG_MAX_WEIGHT``
     - RW
     - 0
     - [1:0] weight limit of a correction search
   * - 0x044
     - ``ARG_PORT``
     - RW
     - 0
     - [2:0] port 0 to 3, or 4 for the maintenance source
   * - 0x060 to 0x06C
     - ``KEY1_0`` to ``KEY1_3``
     - WO
     - 0
     - Staging words of K1
   * - 0x070 to 0x07C
     - ``KEY2_0`` to ``KEY2_3``
     - WO
     - 0
     - Staging words of K2
   * - 0x080
     - ``SLOT_STATUS``
     - RO
     - 0
     - State of slot ``ARG_SLOT``: [0] BOUND, [10:8] DOMAIN. The host page sees
       every slot. Pages 1 to 7 see a slot only when it is bound to their own
       domain, and read zero otherwise
   * - 0x100
     - ``FAULT_STATUS``
     - RO, W1C
     - 0
     - [4:0] COUNT of queued records, [8] OVERFLOW (sticky). Writing 1 to bit 8
       clears OVERFLOW and ``FAULT_DROPS`` of the page's domain
   * - 0x104
     - ``FAULT_DROPS``
     - RO
     - 0
     - [15:0] records dropped on a full queue, saturating at 65,535
   * - 0x108
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [0] FAULT
   * - 0x10C
     - ``IRQ_STATUS``
     - RO
     - 0
     - [0] FAULT, set while the queue is not empty or OVERFLOW is set
   * - 0x110
     - ``FAULT_ADDR_LO``
     - RO
     - 0
     - Byte address bits 31:0 of the last popped record, bits [5:0] zero
   * - 0x114
     - ``FAULT_ADDR_HI``
     - RO
     - 0
     - [7:0] byte address bits 39:32 of the last popped record
   * - 0x118
     - ``FAULT_INFO``
     - RO
     - 0
     - [5:0] SLOT, [14:8] SYNDROME, [18:16] KIND, [31] VALID of the last popped
       record
   * - 0x140
     - ``CORRECT_RESULT``
     - RO
     - 0
     - [2:0] CODE, [9:8] DATA_WEIGHT of the domain's correction job
   * - 0x144 to 0x14C
     - ``CORRECT_FLIP_0`` to ``CORRECT_FLIP_2``
     - RO
     - 0
     - [8:0] BIT, the data bit index of a flipped bit, [31] VALID

Host registers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 10 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x800 to 0x80C
     - ``PORT_WEIGHT_0`` to ``PORT_WEIGHT_3``
     - RO
     - 1
     - [7:0] weight of ports 0 to 3, set by PORT_WEIGHT
   * - 0x810
     - ``MAINT_WEIGHT``
     - RO
     - 1
     - [7:0] weight of the maintenance source, set by PORT_WEIGHT with port 4
   * - 0x820
     - ``SCRUB_CTRL``
     - RW
     - 0
     - [0] ENABLE of the patrol scrubber
   * - 0x824
     - ``SCRUB_INTERVAL``
     - RW
     - 1024
     - [23:0] cycles between two patrol reads

Without the scrubber (``SMIE_HAS_SCRUB`` = 0) ``SCRUB_CTRL`` and
``SCRUB_INTERVAL`` read as zero and ignore writes.

Interrupts
~~~~~~~~~~

``irq[d]`` is ``IRQ_ENABLE.FAULT`` and ``IRQ_STATUS.FAULT`` of page d, taken
from a register, so it follows a change of either one cycle later. It stays high
until the queue is empty and OVERFLOW is cleared, or until it is disabled.

Commands
--------

A command is started by writing its opcode to ``CMD`` after the argument and key
registers of the page have been written. The write sets ``CMD_STATUS.BUSY``.
While BUSY is set the page ignores writes to ``CMD`` (the second command is
dropped and CODE keeps reading BUSY), to the ``ARG_*`` registers and to the key
staging words. When the command completes, BUSY clears and CODE holds the status.
Firmware polls ``CMD_STATUS`` until BUSY reads zero.

========  ================  ===============================================
Opcode    Name              Runs in
========  ================  ===============================================
1         KEY_LOAD          Key store
2         SLOT_BIND         Key store
3         SLOT_RELEASE      Key store
4         PORT_WEIGHT       Register block, about four cycles
5         INIT_RANGE        Initializer
6         FAULT_POP         Register block, about four cycles
7         CORRECT           Correction search
8         SCRUB_REGION      Scrubber
0, 9-15   none              Register block, completes with BAD_ARG
========  ================  ===============================================

====  ===============  ===========================================================
Code  Name             Meaning
====  ===============  ===========================================================
0     ``OK``           Done
1     ``NOT_OWNER``    The page may not use this slot, or the command is host-only
2     ``BAD_ARG``      An argument is out of range
3     ``BUSY``         Command still running, slot busy, or a job already running
4     ``NOT_BOUND``    Slot not bound, or its job was cancelled by a release
5     ``UNSUPPORTED``  The build has no correction search or no scrubber
====  ===============  ===========================================================

A page owns a slot when the slot is bound to the page's domain. The host page
owns the slots bound to domain 0. The key staging words of a page are cleared
when the page hands a KEY_LOAD, SLOT_BIND or SLOT_RELEASE to the key store,
whatever the final status. Firmware therefore writes them for each KEY_LOAD,
after any SLOT_BIND or SLOT_RELEASE issued on the same page.

key_load
~~~~~~~~

=====  ============================  ============================================
Step   Register                      Value
=====  ============================  ============================================
1      ``KEY1_0`` to ``KEY1_3``      K1, word w holding key bytes 4w to 4w+3
2      ``KEY2_0`` to ``KEY2_3``      K2, same layout
3      ``ARG_SLOT``                  Slot
4      ``CMD``                       1
5      ``CMD_STATUS``                Poll until BUSY is zero, then read CODE
=====  ============================  ============================================

The key store holds new grants of the slot and waits until the operations of
the slot granted before have passed its last key use, which for a read is its
upstream R handshake. It then writes both keys, increments the generation, marks
the key valid and releases the hold.

==========  ==========================================================
Status      Case
==========  ==========================================================
OK          Keys loaded
NOT_OWNER   The slot is not bound to the page's domain (or is unbound)
BUSY        A key load or release of the slot is in progress
==========  ==========================================================

slot_bind
~~~~~~~~~

=====  ==================  ======================================================
Step   Register            Value
=====  ==================  ======================================================
1      ``ARG_SLOT``        Slot
2      ``ARG_DOMAIN``      Owning domain
3      ``ARG_WEIGHT``      Slot weight, 1 to 255
4      ``ARG_MAX_RD``      Read cap, 1 to 255
5      ``ARG_MAX_WR``      Write cap, 1 to 255
6      ``CMD``             2, on the host page
7      ``CMD_STATUS``      Poll until BUSY is zero, then read CODE
=====  ==================  ======================================================

==========  ==================================================================
Status      Case
==========  ==================================================================
OK          A free slot is bound to the domain without a key, or a slot already
            bound to the same domain gets the new weight and caps and keeps its
            key
NOT_OWNER   Written on a page other than the host page, or the slot is bound to
            another domain
BAD_ARG     Weight or a cap is zero
BUSY        The slot is being released
==========  ==================================================================

The checks are made in the order host page (NOT_OWNER), zero weight or cap
(BAD_ARG), release in progress (BUSY) and slot bound to another domain
(NOT_OWNER), so on the host page a slot that is being released gives BUSY
whatever domain ``ARG_DOMAIN`` names.

slot_release
~~~~~~~~~~~~

=====  ==================  ======================================================
Step   Register            Value
=====  ==================  ======================================================
1      ``ARG_SLOT``        Slot
2      ``CMD``             3, on the host page or the owner's page
3      ``CMD_STATUS``      Poll until BUSY is zero, then read CODE
=====  ==================  ======================================================

The release closes the slot, so operations of it that are not yet granted and
later ones are answered with SLVERR. The slot's init job, scrub region and
correction job are cancelled. When the operations granted before have passed
their last key use, the keys are zeroized in all copies. The command completes
when no operation of the slot merged before the release remains, and no init
line, scrub read, raw read or write-back of the slot issued before the release
took effect is still waiting or in flight. Such operations can wait behind
same-line requests of other slots, which lengthens the release. Upstream
requests merged after the release began are not waited for. The slot is then
free.

A write of the slot remains until its downstream B, so every fault record of
an operation granted before the release is filed before the release completes.

==========  ==================================================================
Status      Case
==========  ==================================================================
OK          The slot is free
NOT_OWNER   A page other than the host page, and the slot is not bound to its
            domain (also when the slot is unbound)
NOT_BOUND   Host page, and the slot is not bound
BUSY        A key load or release of the slot is in progress
==========  ==================================================================

port_weight
~~~~~~~~~~~

=====  ==================  ======================================================
Step   Register            Value
=====  ==================  ======================================================
1      ``ARG_PORT``        Port 0 to 3, or 4 for the maintenance source
2      ``ARG_WEIGHT``      Weight, 1 to 255
3      ``CMD``             4, on the host page
4      ``CMD_STATUS``      Poll until BUSY is zero, then read CODE
=====  ==================  ======================================================

==========  ==================================================================
Status      Case
==========  ==================================================================
OK          ``PORT_WEIGHT_n`` or ``MAINT_WEIGHT`` holds the new weight
NOT_OWNER   Written on a page other than the host page
BAD_ARG     Port above 4, or weight zero
==========  ==================================================================

init_range
~~~~~~~~~~

=====  ======================  ==================================================
Step   Register                Value
=====  ======================  ==================================================
1      ``ARG_SLOT``            Slot
2      ``ARG_BASE_LO/HI``      Byte address of the first line
3      ``ARG_LINES``           Number of lines, at least 1
4      ``CMD``                 5, on the owner's page
5      ``CMD_STATUS``          Poll until BUSY is zero, then read CODE
=====  ======================  ==================================================

The initializer writes a zero line with a valid tag to each line of the range
through the maintenance source. The lines arrive in ascending address order and
reach memory in that order, except that a line waiting behind a same-line
request can be written after later lines of the range. Jobs run one at a
time in the order of their CMD writes across all pages, and BUSY stays set until
all lines of the job have been written to memory (downstream B). The last line
of a range may be the last line of the address space (byte address
0xFF_FFFF_FFC0).

The checks are made in the order of the status table, so a page that does not
own the slot gets NOT_OWNER whatever the other arguments. Every line of the job
is an init line of the slot with the rules of `Operations`_ and `Ordering`_. It
takes part in the key-use drain like any operation and counts against no cap.
A downstream BRESP error on an init line files a DN_WRITE record to the owner
and leaves the status OK.

A ``key_load`` of the job's slot cannot start while the job runs, because both
commands run on the owner's page and the page takes no command while BUSY. A
KEY_LOAD written then is dropped like any command written while BUSY.

A ``slot_release`` of the job's slot stops the job, and so does one of the slot
of a job still waiting for its turn. No line is issued after the release is
seen, and no line is granted later than six cycles after the CMD write of the
release. Lines already issued are written or refused, and the command completes
with NOT_BOUND when all of them have ended. Lines written before the release
keep their zero data and tags.

==========  ==================================================================
Status      Case
==========  ==================================================================
OK          All lines written
NOT_OWNER   The slot is not bound to the page's domain
BAD_ARG     Zero lines, a range past the top of the 40-bit address space, or a
            slot without a key (also while a release of the slot is in
            progress)
NOT_BOUND   The slot was released during the job or while it waited, which
            stops it
==========  ==================================================================

fault_pop
~~~~~~~~~

=====  ======================  ==================================================
Step   Register                Value
=====  ======================  ==================================================
1      ``CMD``                 6, on the domain's page
2      ``CMD_STATUS``          Poll until BUSY is zero, then read CODE
3      ``FAULT_ADDR_LO/HI``    Byte address of the faulting line
4      ``FAULT_INFO``          SLOT, SYNDROME, KIND, VALID
=====  ======================  ==================================================

The status is always OK. When the domain's queue holds a record, the head record
is copied into ``FAULT_ADDR_LO``, ``FAULT_ADDR_HI`` and ``FAULT_INFO`` with VALID
set and is removed from the queue. When the queue is empty the three registers
read zero, VALID included.

correct
~~~~~~~

=====  ======================  ==================================================
Step   Register                Value
=====  ======================  ==================================================
1      ``ARG_SLOT``            Slot
2      ``ARG_BASE_LO/HI``      Byte address of the line
3      ``ARG_MAX_WEIGHT``      Weight limit w, 0 to 3
4      ``CMD``                 7, on the owner's page
5      ``CMD_STATUS``          Poll until BUSY is zero, then read CODE
6      ``CORRECT_RESULT``      Poll until CODE is no longer RUNNING
7      ``CORRECT_FLIP_0..2``   Flipped data bits of a FIXED result
=====  ======================  ==================================================

The command completes as soon as the job is accepted, and ``CORRECT_RESULT``
then reads RUNNING until the job ends. Each domain has one job at a time. A
build without the search answers UNSUPPORTED before any other check. Otherwise
the checks are made in the order of the status table. Accepting a job clears
DATA_WEIGHT and the flip registers of the page, and a result and its flips are
seen only on the page that issued the job.

============  ================================================================
Status        Case
============  ================================================================
OK            Job accepted, result RUNNING
NOT_OWNER     The slot is not bound to the page's domain
BUSY          The domain's previous job is still RUNNING
BAD_ARG       The slot has no key, or a release of the slot is in progress
UNSUPPORTED   Build without the search, and ``CORRECT_RESULT`` reads
              UNSUPPORTED
============  ================================================================

scrub_region
~~~~~~~~~~~~

=====  ======================  ==================================================
Step   Register                Value
=====  ======================  ==================================================
1      ``ARG_SLOT``            Slot
2      ``ARG_BASE_LO/HI``      Byte address of the first line
3      ``ARG_LINES``           Number of lines, 0 to remove the region
4      ``CMD``                 8, on the owner's page
5      ``CMD_STATUS``          Poll until BUSY is zero, then read CODE
=====  ======================  ==================================================

Each domain has one scrub region, and a new command replaces it and starts
again at its first line. A command with zero lines removes the region. While
``SCRUB_CTRL.ENABLE`` is set, the scrubber issues one scrub read every
``SCRUB_INTERVAL`` cycles, visiting the regions of the domains in turn (domain
order, wrapping from 7 to 0, skipping domains without a region) and the lines of
a region in ascending order, wrapping at its end. A scrub read that fails files
a record of kind SCRUB to the domain that owns the slot at the grant, and
changes nothing. A build without the scrubber answers UNSUPPORTED before any
other check. Otherwise the checks are made in the order of the status table,
and the slot need not have a key.

The interval is counted from the cycle in which the maintenance source takes a
scrub read, and the read appears on the downstream AR channel 21 cycles later
when nothing else waits. A read that waits for the maintenance source, for a
region, or for the limit of eight scrub reads in flight delays the later ones,
and no read is made up afterwards. An interval of 0 acts as 1. The first read
follows ``SCRUB_INTERVAL`` cycles after ENABLE is set. Clearing ENABLE stops new
reads, and a read already presented to the maintenance source is still
performed.

A scrub read is a read of the slot with the rules of `Operations`_ and
`Ordering`_, so it waits behind a pending write of its line. It takes part in
the key-use drain like any operation and counts against no cap. A read of a
slot without a key is refused without a memory access and files no record.
A ``slot_release`` of the region's slot removes the region, also when the
``scrub_region`` completed while the release was in progress. A ``key_load`` of
the slot leaves the region in place, and lines not written again under the new
key then fail with SCRUB records.

============  ================================================================
Status        Case
============  ================================================================
OK            Region set or removed
NOT_OWNER     The slot is not bound to the page's domain
BAD_ARG       A range past the top of the 40-bit address space
UNSUPPORTED   Build without the scrubber
============  ================================================================

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 28 30 14 28

   * - Case
     - Upstream answer
     - Memory
     - Fault record (kind, syndrome)
   * - Read, tag mismatch
     - R with SLVERR, poison 1, data as read
     - Read
     - READ, popcount of the tag difference
   * - Read, downstream RRESP error
     - R with SLVERR, poison 1 only if the tag also failed, data as read
     - Read
     - DN_READ, popcount of the tag difference
   * - Partial write, old line fails its tag
     - B with SLVERR
     - Read only
     - PWRITE, popcount of the tag difference
   * - Partial write, downstream RRESP error
     - B with SLVERR
     - Read only
     - DN_READ, popcount of the tag difference
   * - Any write, downstream BRESP error
     - None beyond the B already sent
     - Written, with an error
     - DN_WRITE, 0
   * - Scrub read, tag mismatch
     - None
     - Read
     - SCRUB, popcount of the tag difference
   * - Scrub or raw read, downstream RRESP error
     - None (a raw read ends its job with NONE)
     - Read
     - DN_READ, popcount of the tag difference
   * - Generation mismatch at the tag compare (unreachable)
     - As a tag mismatch, poison 1
     - As a tag mismatch
     - READ, PWRITE or SCRUB
   * - Slot unbound, without a key, or being released at grant, or the request
       merged while its slot was being released
     - SLVERR. A read returns one beat of zero data with poison 0
     - None
     - None
   * - AxLEN other than 0
     - SLVERR, see `Bursts`_
     - None
     - None
   * - Fault queue full
     - Unchanged
     - Unchanged
     - Dropped, OVERFLOW set and ``FAULT_DROPS`` incremented
   * - APB access to an unmapped offset
     - PSLVERR, read data zero
     - None
     - None

A downstream RRESP error takes precedence over a tag mismatch in the record
kind. A correction search's raw read is expected to fail its tag and files no
record for that.

Fault records
~~~~~~~~~~~~~

A record is filed to the domain that owned the slot when the operation was
granted, even when the slot has been released or rebound since.

============  =====  ===========================================================
Field         Width  Content
============  =====  ===========================================================
Line          34     Line address, read as a byte address in ``FAULT_ADDR_*``
Slot          6      Slot of the operation
Syndrome      7      Popcount of computed tag XOR stored tag, 0 to 64
Kind          3      1 READ, 2 PWRITE, 3 SCRUB, 4 DN_READ, 5 DN_WRITE
============  =====  ===========================================================

Each domain has a queue of 16 records. Records of one domain are queued in the
order in which they are filed, which for tag faults is the order of the MAC
output. That order is not visible at the ports, so the testbench compares the
records of different operations as a set. A record filed to a full queue is
dropped, sets OVERFLOW and increments ``FAULT_DROPS``.

Correction search
-----------------

A ``correct`` job reads the raw line and its stored tag through the maintenance
source and then tests candidate flip masks of the data. Masks are taken by
increasing data weight j = 0 to w, and in lexicographic order of their bit
indices within one weight. A candidate of data weight j is accepted when the
popcount of its computed tag XOR the stored tag is at most w - j. The search
always covers all masks up to weight w.

===================  ============================================================
Result               Condition
===================  ============================================================
``IDLE`` (0)         No job since reset
``RUNNING`` (1)      Job accepted and not finished
``FIXED`` (2)        Exactly one candidate accepted. The corrected line is
                     written back as a full write with a new tag
``NONE`` (3)         No candidate accepted, or the raw read had a downstream error
``AMBIGUOUS`` (4)    Two or more candidates accepted. Nothing is written
``STALE`` (5)        The line or the slot changed during the job. Nothing is
                     written
``UNSUPPORTED`` (6)  Build without the search
===================  ============================================================

On FIXED, ``CORRECT_RESULT.DATA_WEIGHT`` holds j, and ``CORRECT_FLIP_0`` to
``CORRECT_FLIP_<j-1>`` hold the flipped data bit indices in ascending order with
VALID set. The other flip registers read zero. A candidate of weight 0 that is
accepted means that only the tag had flipped bits, which the write-back
replaces. For the other results DATA_WEIGHT and the flip registers read zero.
A later ``correct`` of the same domain clears the flip registers and sets
RUNNING.

The result is STALE when one of these events falls after the grant of the raw
read and before the grant of the write-back, or before the end of the search
when nothing would be written:

- a full write, init line or write-back of the same line is granted, from any
  port, slot or source,
- a partial write of the same line passes the check of its old line,
- a ``key_load`` or ``slot_release`` of the job's slot starts.

A partial write that fails its check, and an operation refused without a memory
write, do not make a job stale. A stale write-back is refused at its grant, so
nothing is written. The result is FIXED exactly when the write-back is granted
and STALE when it is refused, even if a stale event falls between the
write-back's pick and its grant. Each write that can make a job stale is ahead of the
write-back in the line's order, so the decision is final before the write-back
can be granted. A release of the slot ends a searching job at once with STALE.

A stale event ends the job at once, without waiting for the end of the search,
unless its write-back has been requested. A write-back is refused only for a
stale event of its own job. A ``slot_release`` of the job's slot that starts
between the CMD write and the raw read's grant also ends the job with STALE, and
the raw read is then refused. A ``key_load`` in that interval does not, because
the raw read is granted under the new key.

A job's raw read is issued without waiting for any earlier job of the domain,
except that after a FIXED result it waits until the corrected line has been
taken for the write-back on its way into the MAC pipeline. That wait ends at
most 140 cycles after the write-back's grant, plus two cycles for each merge of
a partial write granted after the write-back that enters the MAC pipeline ahead
of it and up to 5 cycles for each key written by a ``key_load`` or ``slot_release`` in
that time. Same-line order with the write-back is kept by the ordering rules.

Seen from the ports, a write that arrives before the CMD write of ``correct`` does
not make the job stale. A write of the line that arrives while the result reads
RUNNING may make it STALE or may be ordered after the write-back, and the
testbench accepts both.

Jobs of different domains share the search engine in turns of 4,096 candidates.
A search of weight limit 2 tests 131,329 candidates and completes within 135,000
cycles when no other job is queued. The chance of a false acceptance is given in
the collision analysis (``doc/collision.rst``).

Reset
-----

The block has one clock domain, so ``rst_n`` resets the whole block. It is
asserted asynchronously and released inside the block two clock edges after it
rises. Control state is reset and nothing relies on initial values.

After reset all slots are free, the fault queues are empty and the registers
hold their reset values. There are no init jobs, scrub regions or correction
jobs, and the scrubber is disabled. The key store then writes zeros into all 64
rows of every key copy, one row per cycle. Until that ends, AWREADY, ARREADY and
WREADY of every port and PREADY stay low, so no port accepts a transfer while
the logic behind it is in reset or zeroization. Reset ends in the first cycle in
which these may be high, and a transfer offered in that cycle is accepted.
BVALID, RVALID, AWVALID, ARVALID, WVALID and ``irq`` are low during reset and
zeroization.

A reset in mid-traffic discards all operations, response, command and fault
record without an answer. The upstream masters, the APB master and the memory
controller are reset together with the block. Lines already in memory keep the
tags of the keys they were written with, and those keys are gone, so they fail
until they are written again. The first request accepted after reset names a
free slot and is answered with SLVERR.

Build options
-------------

======================  =======  ===============================================
Parameter               Default  Effect when 0
======================  =======  ===============================================
``SMIE_HAS_SEARCH``     1        No correction search. CORRECT completes with
                                 UNSUPPORTED, and ``CORRECT_RESULT`` then reads
                                 UNSUPPORTED (IDLE before the page's first
                                 CORRECT). ``CONFIG.HAS_SEARCH`` reads 0
``SMIE_HAS_SCRUB``      1        No scrubber. SCRUB_REGION completes with
                                 UNSUPPORTED, the scrub registers read zero.
                                 ``CONFIG.HAS_SCRUB`` reads 0
======================  =======  ===============================================

The initializer is present in every build, so ``init_range`` behaves the same
in both.
