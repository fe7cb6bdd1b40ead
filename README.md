# Stade-MIE

Stade-MIE is an inline memory integrity engine for one server memory channel.
It keeps a 64-bit AES-based MAC for every 64-byte line in the DIMM's ECC lanes,
checks every read against a freshly computed tag before the line is released,
and reports a mismatch as a fault record. It holds 64 write-only key slots for
eight domains behind four 512-bit AXI4 slave ports, and drives one AXI4 master
towards the DDR controller with the tag on WUSER and RUSER. The block runs on
one clock, targeted at 400 MHz on ASAP7.

```
            APB (8 domain pages)                         irq[7:0]
                    |                                        ^
               +----v-----+      +-----------+        +------+-----+
               | smie_regs|----->| keystore  |        |  faultq    |
               +--+-------+      | 64 slots  |        | 8 x 16 rec |
                  | jobs         +--+--+--+--+        +------^-----+
   +--------------v---------+       |  |  |                  |
   | maint: search, init,   |       |  |  +------+          |
   | scrub (source 4)       |<------|--|---------|---+      |
   +-----------+------------+       |  |         |   |      |
 s_axi[0..3]   |                    |  |         |   |      |
   +---------+ | +---------+   +----v+ |  +------v+  | +----+----+
-->| ingress |-+>| optable |-->| arb | |  |       |  | | rverify |--> R (per ID order)
-->|  x 4    |   | 256 ops |   | tree| |  |  MAC  |  | +----^----+
-->| 32 rd   |   | parked, |   +--+--+ |  | 4 x   |--+------+
-->| 16 wr   |   | ready   |      |    |  | AES_K1|         |
   +----+----+   | lists   |   +--v----v+ | + K2  |    +----v----+
        |        +---------+   | tweak  | +--^----+    | wpath   |--> B
        | W beats              | AES_K1 |    |         | wbuf,   |
        +----------------------+--+--+--+----|-------->| merge,  |
                                  |  |       |         | wq 64   |
                                  |  +-------|---------+----+----+
                              +---v----------+----+         |
                              |      dnport       |<--------+
                              | 128 rd / 64 wr    |
                              +---------+---------+
                                        |
                                   m_axi (tag on WUSER/RUSER)
```

## Features

- Four AXI4 slave ports with 512-bit data, 8-bit IDs and the key slot on
  AxUSER. Each port has 32 read and 16 write trackers, answers R and B in
  per-ID order and returns a poison bit on RUSER.
- Tag construction with the tweak T = AES-128_K1(line address), four block
  encryptions of B_i XOR T·x^i, their XOR encrypted under K2 and truncated to
  64 bits. One AES round per pipeline stage, round keys expanded beside each
  pipeline, composite-field S-boxes.
- An op table of 256 live operations that serializes same-line requests in
  arrival order. An operation that waits for a same-line or same-ID predecessor
  is parked outside the ready lists, so only that line or ID waits, and ready
  operations of one source, slot and class can be granted in consecutive
  cycles. A registered three-stage deficit round robin tree over ports and
  slots applies per-slot caps, credits and a MAC-slot meter.
- Full writes tagged and written, partial writes verified, merged and re-tagged,
  reads held until their tag compares and then released clean or with SLVERR
  and poison.
- A key store of 64 write-only slots with generation tags and zeroization,
  key loads and slot releases that drain each slot independently.
- A correction search with two block AES pipelines under K1 and one final AES
  under K2 that tests one candidate flip mask per cycle at every weight up to
  three, with tag tolerance, one job per domain and turns of 4,096 candidates.
  A fixed line is written back with a new tag, and a line written during its
  search reports STALE.
- An initializer that writes zero lines with valid tags over a range, and a
  patrol scrubber that reads one region per domain at a set interval and files
  failing lines as fault records. Both share the maintenance source with the
  search.
- Eight APB register pages with the firmware calls `key_load`, `slot_bind`,
  `slot_release`, `port_weight`, `init_range`, `fault_pop`, `correct` and
  `scrub_region`, per-domain fault queues with overflow flag and drop counter,
  and one level interrupt per domain.
- Build options `SMIE_HAS_SEARCH` and `SMIE_HAS_SCRUB` on `smie_top`.

The register header for software is `sw/smie_regs.h`. The specification is in
`doc/interface.rst` (ports, registers and every outcome seen at them),
`doc/design.rst` (microarchitecture), `doc/ordering.rst` (ordering models),
`doc/collision.rst` (false-correction bound), `doc/design_review.rst` and
`doc/testplan.rst` (tests and how the targets are measured).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Design (`rtl/smie.f`), bound checkers (`rtl/chk/`, `rtl/smie_chk.f`) |
| `dv/tb/` | Class-based top-level testbench, reference model and tests |
| `dv/unit/` | Unit testbenches of the crypto datapath, key store and registers, ingress and downstream port, op table and arbiter, write path and read verifier, and correction search |
| `dv/tests/` | Generated vectors (`cases/`) and the FIPS-197 example vectors (`fixtures/`) |
| `dv/mutants/` | Planted-fault table and equivalence proofs |
| `model/` | Murphi models of the ordering protocol |
| `syn/` | OpenROAD-flow-scripts configuration, constraints and synthesis checks |
| `sw/` | C register header |
| `scripts/` | Test, elaboration, vector and mutant scripts |

## Running

The test command, which continuous integration runs through `.ci/run`, is

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the default and the minimal
build) and `make elab` (Yosys reads the whole design of both builds and fails on
a latch, combinational loop, undriven or multiply driven net) niced beside
`make test` (the register header check, every unit testbench and the top-level
tests on both builds, random initial state, assertions on). Then it runs the
planted faults of `dv/mutants/mutants.tsv` (`make mutants`), each against the
one test the table names, with `make formal` beside them, and `make coverage`,
which reports the coverage counters that the runs of `make test` wrote. It ends
with the processor and wall time of every step and their total. Job counts
follow the cores available (`nproc`, or `JOBS=<n>`). `make test` builds every
model through one make job server and runs every test from one queue with one
slot per core, and `make mutants` runs one row per core.

Other targets: `make model` runs the Murphi models (installs the Debian package
rumur if missing), `make synth`, `make synth-unit` and `make pnr` run the
OpenROAD flow (see `syn/`), `make gate` runs the gate-level checks,
`make search-w3` runs one full weight-3 correction at the unit level and
`make search-w3-top` one at the top level.

Verilator 5.052, slang, Yosys with `read_slang` and Python 3 are expected on the
path, and ccache is used when present. Regenerating the vectors
(`make crypto-vectors`) needs Python's cryptography package.

## Measured results

Every figure below was measured here by the make target named with it. The
targets are the requirements' figures.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Lines per cycle, 20,000 fault-free full-line reads and writes, half each, random addresses, four ports, memory latency 120 | at least 0.95 | 0.963 | `make test` (`top_throughput`) |
| Same with addresses from 1,024-line pools, about 2% on a line in flight | | 0.966 | `make test` (`top_throughput_pool`) |
| Added cycles from the downstream R handshake to the upstream RVALID, unloaded | at most 26 | 24 | `make test` (`top_latency`) |
| Same at 90% load (0.900 of 0.9 offered accepted) | at most 40 | 28 worst, 24.0 mean | `make test` (`top_latency`) |
| Lowest weighted share of ports 1 to 3 while port 0 floods partial writes and four-bit faults and keeps the correction engine busy, 10,000 cycles | at least 90% | 93% (port 2, weight 2) | `make test` (`top_fairness`) |
| Rate of a port's other lines while one line is written back to back, over their rate without it | | 0.964 | `make test` (`top_hot_line`) |
| Weight-2 search, CMD write to the result leaving RUNNING, no other job | within 135,000 cycles | 132,078 | `make test` (`top_search_w2_time`) |
| Weight-1 search, same | | 750 | `make test` (`top_search_w1_time`) |
| Weight-3 search, command to result, unit level | | 22,372,038 | `make search-w3` |
| Weight-3 search, CMD write to the result leaving RUNNING, top level, no other job (commit ce7467e) | | 22,372,074 (PASS, 130 CPU minutes) | `make search-w3-top` |
| Initializer, 2,048 lines, alone and under full upstream load at maintenance weight 1 | | 0.282 and 0.110 lines per cycle | `make test` (`top_init_rate`) |
| MAC pipeline, accept to result | | 21 cycles | `make test` (`test-crypto`) |
| `.ci/run` on a clean clone with an empty HOME, 8 cores, commit 53aa23d, 2026-12-21 | at most 30 minutes | 14.7 minutes, 98.7 CPU minutes | `.ci/run` (`make ci`) |
| Same confined to 2 cores (`taskset -c 0,1`) on a shared machine, commit 1c5fc76, 2026-12-21 | at most 150 CPU minutes | 72.2 minutes, 117.0 CPU minutes. That run failed on two coverage waivers whose lines had moved and on planted fault M59, which had no test yet; both are fixed since | `.ci/run` (`make ci`) |
| `smie_faultq` routed: setup slack slow and fast corner, hold slack, router DRC | at least 0, 0 DRC | +889 ps, +1,500 ps, +22 ps and +12 ps, 0 | `make pnr SYN_PNR_UNITS=smie_faultq` |

The synthesis figures below were measured before the job-owned stale level,
the release wait for maintenance operations and the ingress tracker hold
changed the op table, correction search, maintenance source and ingress, and
`make synth` has not been rerun since.

`make synth` synthesizes the full-size default build at 2,500 ps unit by unit
and times the stitched netlist as one design before placement, at the slow
corner (WC) and the fast corner (BC), data pins only (`doc/design.rst`,
Synthesis). Ports carry 500 ps of input and output delay from
`syn/constraint.sdc`, so a path from a port starts 500 ps into the cycle. The
whole design has 1,588,640 cells and 52 RAM macros in 223,308 µm², with a worst
setup slack of +567.7 ps at WC and +1,295.9 ps at BC, and no negative setup
path. Hold slack before the clock tree is built is +47.7 ps at WC and -2.0 ps
at BC; it is reported only, because hold is repaired after placement. The
longest unit run, the op table's, took 88 minutes on a shared 8-core machine,
and stitching and timing took 29 minutes more.

| Unit instance | Cells | Area (µm²) | RAM macros | Worst setup slack into the unit | Worst path |
|---|---|---|---|---|---|
| `g_ingress[0..3].u_ingress` | 47,196 each | 6,351 each | 0 | +1,152.0 ps | `s_axi_wvalid[1]` to the port's read arrival FIFO |
| `u_optable` | 411,662 | 51,816 | 0 | +1,248.1 ps | arbiter pick slot to an entry's queued flag |
| `u_arb` | 176,881 | 22,515 | 0 | +748.2 ps | search job watch slot to the deficit register of the last stage |
| `u_mac` | 289,685 | 38,670 | 0 | +567.7 ps | round 10 key of the final AES to `mac_out` |
| `u_tweak` | 83,407 | 12,459 | 8 | +1,079.3 ps | key store RAM read to the round 2 state |
| `u_keystore` | 39,861 | 10,013 | 3 | +1,420.7 ps | downstream R slice count to `keystore_slot_gen` |
| `g_search.u_search` | 266,117 | 33,810 | 0 | +1,074.5 ps | ingress arrival FIFO pointer to a job's stale watch |
| `u_wpath` | 42,739 | 12,700 | 29 | +1,486.2 ps | `s_axi_wvalid` to the write buffer entry |
| `u_rverify` | 14,453 | 4,279 | 8 | +1,169.4 ps | `mac_out` to the upstream R register |
| `u_dnport` | 26,120 | 4,239 | 2 | +1,463.8 ps | `m_axi_rid` to the R slice |
| `u_faultq` | 6,104 | 1,362 | 2 | +1,484.4 ps | downstream write completion to a fault bank |
| `u_regs` | 29,496 | 3,881 | 0 | +1,056.6 ps | `paddr` to `key1_q` |
| `u_init` | 5,135 | 680 | 0 | +869.8 ps | ingress arrival FIFO pointer to the run line register |
| `g_scrub.u_scrub` | 7,630 | 1,028 | 0 | +884.4 ps | region register to region register |
| `u_maint` | 613 | 82 | 0 | +1,455.9 ps | ingress arrival FIFO pointer to the maintenance request |
| top level and outputs | 23 | 1 | 0 | +1,080.3 ps | `s_axi_wvalid` of port 1 to `s_axi_wready` of port 2 |

Cells and area are each unit's own synthesis report; the slack and paths come
from the stitched design (`make synth`). The op table maps with ABC's area
script (`syn/config.mk`), and every other unit with the flow's speed script.

`make test` ends with 124,280 passed and 0 failed checks. The unit testbenches
count individual checks (crypto 99,209, key store and registers 24,032,
correction search 608, register header 218) or tests (ingress and downstream
port 24, op table and arbiter 29 on each of two seeds, write path and read
verifier 17), and the top-level suite counts 93 tests on the default build and
21 on the minimal build. `make lint` and `make elab` are clean on both builds.
The false-correction bound of `doc/collision.rst` is 3.1e-17, 9.0e-15 and
1.7e-12 for weight limits 1, 2 and 3.

`make coverage` measures 100.0% of the counted lines (2,737) and 100.0% of the
branches (1,079) of `rtl/*.sv` over every test suite, after four waivers of 13
counters with their reasons in `dv/coverage_waivers.txt`, and every one of the
30 cover points of `doc/testplan.rst` is hit. The figures are Verilator's
block and branch counters, as `doc/testplan.rst` defines them; expression and
toggle coverage are not measured. `make formal` runs nine proofs: the FIFO, the
read order, the ready lists, the wake stages, the key use count, the fault
queue, the arbiter group, the maintenance pick and the whole op table (answer
order per line and per ID, single answers, the list bound and the merge into a
freed entry, at 4 entries and 2 slots), every one unbounded, at the sizes
listed in `doc/testplan.rst`. `make mutants` kills 46 of the 49 planted faults
with the one test each row names; M26 is proved equivalent and M29 and M58 are
waived.

Layout runs unit by unit from `syn/config.mk` and `syn/constraint.sdc`, because
the MAC alone is close to 290,000 cells. `make pnr` takes the units under
50,000 cells through routing and extraction whole, with port 0 of the ingress
standing for the four. `make pnr-parts` lays out parts of the larger units at
the parameters their parents give them: the AES stage of
`syn/parts/smie_syn_aes_stage.sv` (the MAC's four-lane stage and the one-lane
last stage of the tweak and search pipelines), the S-box between two registers
at 16 and 4 bytes, and `smie_optable_merge`, `smie_optable_wake`,
`smie_optable_lists`, `smie_arb_group` and `smie_arb_source`. The full-size
figures stay those of `make synth`. `syn/pnr_report.py` prints one row per run
from the flow's reports and fails on a missing report or a line it cannot
read. Arrays over 4,096 bits map to the
platform's fakeram and fakeregfile macros, except the op table's line CAM
(256 x 34), compared in every cycle, and the ready-list head and tail tables
(1,025 x 8), written up to three times in one cycle, which stay flops. After
synthesis `syn/check_memories.py` lists every inferred memory over 4,096 bits
and fails on any that `syn/flop_arrays.txt` does not name.

## Known issues

Failing tests are kept in the suite and listed in `dv/known_issues.txt`, which
the test runner reads so that they do not fail CI. A listed test that starts to
pass fails the run until it is removed from the list. No test is listed there
now.

- The full-design figures come from unit-by-unit synthesis, so no logic is
  optimized across unit boundaries (`doc/design.rst`, Synthesis). The op table
  maps with ABC's area script because the speed script had not finished after
  57 minutes of CPU time. The arbiter's worst path (78 pins) and the MAC's (82
  pins) are past 30 gate levels, although both keep more than 500 ps of slack.
- Layout misses its release figure. Of the units laid out whole, only
  `smie_faultq`, `smie_init`, `smie_maint` and `smie_scrub` have been routed
  (in an earlier round) with no negative slack and no router violation. In the
  latest round, on a shared machine, `smie_rverify` (14,453 cells) reached
  detailed routing after 2 hours 14 minutes with +290.0 ps of setup slack at WC
  and +57.0 ps of hold slack after global routing, and was stopped in its first
  routing pass to keep two layouts within their memory allowance. `smie_dnport`
  (26,120 cells) reached the second routing pass with 4,915 open violations and
  +811.5 ps of setup slack after global routing, and was stopped at the end of
  the round. `smie_regs`, `smie_keystore`, `smie_wpath`, `smie_ingress` and the
  parts of `make pnr-parts` were not started. These are the best figures of two
  attempts.
- `make gate-reset` passes for the glue of `smie_top` and for 14 of the 18 unit
  netlists (`smie_maint`, `smie_init`, `smie_scrub`, `smie_faultq`,
  `smie_rverify`, `smie_dnport`, `smie_keystore`, `smie_regs`, `smie_wpath`,
  `smie_tweak` and the four ingress ports), all of them synthesized netlists of
  the RTL before the latest ingress, op table and search changes. It fails
  because `smie_arb`, `smie_mac`, `smie_search` and `smie_optable` have no
  netlist. `make gate-test` on the stitched netlist has not been run, because it
  needs `make synth` of the whole design. In the round before, Icarus was
  stopped after 39 minutes and 10 GB while compiling the stitched netlist, and
  the per-unit Verilator build had not finished. These are the best figures of
  two attempts.
- The full weight-3 correction at the top level (`make search-w3-top`) ran
  to its end on commit ce7467e, before the job epochs and the release changes
  of the correction search. It has not been rerun on the current RTL. In CI
  weight-3 jobs are started and ended by a release or a reset.
- A fault record filed after its slot was released and bound to another domain
  cannot happen, because a release waits for every operation of the slot
  merged before it, writes until their downstream B. `top_fault_rebind` checks
  the reachable case, records of reads and writes granted before the release
  filed to the owner at grant.
- The op table proof (`make formal`, `smie_optable`) closes at 4 entries and 2
  slots. At 8 entries the induction step had not finished after 12 minutes.
  That no merged operation is lost is argued from the proved invariants and the
  wake stage proof, not proved as a liveness property.
- The bound on the wait of a correction job after a FIXED result (206 cycles
  plus the MAC input cycles taken by later reads and key writes) is derived,
  not tested under load. In every test run it was 12 cycles.
- A planted fault caught by a top-level test ends at 50 errors or at the cycle
  watchdog, not at the first failing check, because the top-level testbench has
  no stop at the first failure.
- The AMBIGUOUS result needs two acceptances, which no chosen data can give, so
  `top_search_ambiguous` forces the search's acceptance signal for one cycle.
- The initializer keeps at most 48 lines in flight, which holds it to about
  0.28 lines per cycle at a memory latency of 120. The scrubber keeps at most 8
  reads in flight, about 0.05 reads per cycle however short the interval.
- After a FIXED result the domain's next correction job waits to send its raw
  read until the write path has taken the corrected line, at most 206 cycles
  after the write-back's grant plus the MAC input cycles taken by later reads
  and key writes. A release waits for every maintenance operation of its slot,
  so same-line requests of other slots can lengthen it.
- The requirements name a 64-entry address table. Same-line requests are
  serialized by the 256-entry op table's line compare instead, because 64
  entries would limit throughput to about 0.42 lines per cycle
  (`doc/design.rst`).
- The Murphi pipeline model was rerun on the ready lists (two scenarios, the
  second without partial writes to stay under five minutes). It leaves out the
  arbiter tree, the write-back lists and more than two completions per cycle.
  The message model was moved to the ready lists and rerun in four scenarios,
  cut down to stay under five minutes (`doc/ordering.rst`).
- A read's key use ends at its upstream R handshake, as the specification
  requires, so a master that holds RREADY low delays a key load or release of
  the slots it reads. Other slots are not delayed.
- Of the 49 planted faults in `dv/mutants/mutants.tsv`, one (M26) is proved
  equivalent with eqy (`dv/mutants/eqy/run.sh M26`, rerun after the ingress
  tracker change) and two are waived with their reasons (M29 and M58, loops
  that run one pass past the array ends of the arbiter's last stage). Ten rows
  left the table because the op table rework removed their lines, one (an
  initializer generate loop run one page too far) because slang refuses to
  elaborate it, and one (M37) because the job epochs rewrote its line. Later
  draws added rows for the new op table, arbiter, search, initializer,
  scrubber and maintenance source.
- The platform's Liberty views do not define what a fakeregfile read of the
  word written in the same cycle returns (`doc/design.rst`, RAMs). No unit
  issues such a read, which a bound assertion checks in every top-level test,
  so the behavioural models' old word is never used.
