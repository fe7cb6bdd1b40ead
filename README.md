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
  per-ID order and returns a poison bit on RUSER. No AXI output depends
  combinationally on an input, which `make elab` checks.
- Tag construction with the tweak T = AES-128_K1(line address), four block
  encryptions of B_i XOR T·x^i, their XOR encrypted under K2 and truncated to
  64 bits. One AES round per pipeline stage, round keys expanded beside each
  pipeline, composite-field S-boxes.
- An op table of 256 live operations that merges up to two arrivals per cycle
  and serializes same-line requests in arrival order. An operation that waits
  for a same-line or same-ID predecessor
  is parked outside the ready lists, so only that line or ID waits, and ready
  operations of one source, slot and class can be granted in consecutive
  cycles. A registered three-stage deficit round robin tree over ports and
  slots applies per-slot caps, credits and a MAC-slot meter. A port's refusals
  take turns with its normal work, and a slot at its cap can be picked in the
  cycle its room returns or in the next.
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
`doc/collision.rst` (false-correction bound), `doc/design_review.rst` (design
review findings and the tests of each) and `doc/testplan.rst` (tests and how
the targets are measured).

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
`scripts/mutants.py run --rows M41,M49` runs only the named rows of the
planted-fault table.

Other targets: `make model` runs the Murphi models (installs the Debian package
rumur if missing), `make synth`, `make synth-unit`, `make pnr`,
`make pnr-parts` and `make pnr-synth-<run>` run the OpenROAD flow (Layout),
`make gate` runs the gate-level checks (`make gate-reset`, `make gate-units`
and `make gate-test`),
`make search-w3` runs one full weight-3 correction at the unit level and
`make search-w3-top` one at the top level.

Verilator 5.052 with `verilator_coverage`, slang, Yosys with `read_slang` and
`yosys-abc`, SymbiYosys with Yices and Bitwuzla, and Python 3 are expected on
the path, and ccache is used when present. Regenerating the vectors
(`make crypto-vectors`) needs Python's cryptography package.

## Measured results

Every figure below was measured here by the make target named with it, on
commit c699fe9 unless another commit is named. The targets are the
requirements' figures.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Lines per cycle, 20,000 fault-free full-line reads and writes, half each, random addresses, four ports, memory latency 120 | at least 0.95 | 0.993 | `make test` (`top_throughput`) |
| Same with addresses from 1,024-line pools, about 2% on a line in flight | | 0.986 | `make test` (`top_throughput_pool`) |
| Downstream lines per cycle with reads alone, then full writes alone, four ports, memory latency 4 to 8, over 5,000 cycles | one verified line per cycle (test at least 0.98) | 1.000 and 1.000 | `make test` (`top_rate_one_class`) |
| Lowest share of any port, grants placed from the handshakes, reads alone with port weights 1, 1, 1, 4 and then 2, 4, 4, 4 (seed 303) | at least 90% | 100.0% with either set of weights | `make test` (`top_rate_weights`) |
| Lines per cycle of port 2 (weight 2) while port 0 floods reads of an unbound slot, lowest window of 10,000 cycles | at least 0.36 | 0.400 | `make test` (`top_refusal_flood`) |
| Init lines per cycle at maintenance weight 4 under load, CMD write to completion | at least 0.45 | 0.484 | `make test` (`top_maint_weight`) |
| Share of a port's writes beside its own refusals, 3,000 cycles, grants placed from the handshakes | at least 90% | 122.9% | `make test` (`top_refusal_share`) |
| Lowest share of port 1 (read cap 4), grants placed from the handshakes | at least 90% | 259.7% (seed 306) | `make test` (`top_cap_return`) |
| Lowest share of any port beside a port under a write cap of 9 (partial writes, weights 1, 1, 1, 1) and then a read cap of 2 (weights 2, 1, 2, 1), grants placed from the handshakes | at least 90% | 98.7% (seed 317) | `make test` (`top_cap_partial_share`) |
| Lowest share of any port while port 1 (weight 4) reads through two and then eight slots at a read cap of 1, grants from the grant monitor's picks | at least 90% | 103.8% (port 1 283.1% and 187.3%, seed 309) | `make test` (`top_cap_slots`) |
| Same with port 1 on slots 40 to 47 beside ports of partial writes and reads at caps of 255, 14,000 cycles | at least 90% | 116.3% (port 1 190.7%, seed 318) | `make test` (`top_cap_slots_return`) |
| Lowest share of any port over three phases of random weights, caps of 1 to 3 on 36 slots and random traffic, without and with cap changes in mid-traffic, grants from the grant monitor's picks | at least 90% | 118.2% and 114.9% (seeds 319 and 320) | `make test` (`top_cap_random`, `top_cap_random_change`) |
| Added cycles from the first downstream RVALID of a read to the upstream RVALID, unloaded | at most 26 | 24 | `make test` (`top_latency`) |
| Same at 90% load (0.900 of 0.9 offered accepted) | at most 40 | 27 worst, 18.4 mean | `make test` (`top_latency`) |
| Same at 90% load with reads and full writes in phases of 100 cycles and a 120-cycle memory | at most 40 | 27 worst, 18.6 mean (seed 57) | `make test` (`top_latency_mixed`) |
| Same on 16 IDs with a memory that returns due lines in a random order, four runs of 6,000 cycles | at most 40 | 27 in each run, also with the memory in order (seed 58) | `make test` (`top_latency_reorder`) |
| Same with that memory while port 0 floods reads of an unbound slot beside its own reads, until a `slot_release` of its slot completes | at most 40 | 28 (seed 316) | `make test` (`top_refusal_flood_release`) |
| Added cycles at 90% load on four IDs per port with the first read of each ID returned 80 cycles late, and with the first reads of all ports returned together | at most 40 | 24 and 24 (seeds 59 and 60) | `make test` (`top_latency_held`, `top_latency_held_burst`) |
| Same with 14 read pairs of one ID each per port, every second line returned first, rounds at 0.9 lines per cycle | at most 40 | 24, and 17 for the second reads (seed 318) | `make test` (`top_latency_held_pairs`) |
| Added cycles in the measured phases, at most 90% load, after RREADY stretches, refusals, poisoned lines and read bursts on all four ports | at most 40 | 24 (seeds 320 and 321) | `make test` (`top_release_backpressure`, `top_release_bursts`) |
| Lowest share of port 2 (weight 2, full writes alone) while ports 0, 1 and 3 keep the MAC input busy with returned lines, steady and pausing memory, every window of 10,000 cycles, grants from the grant monitor's picks | at least 90% | 196.2% (seed 315) | `make test` (`top_write_share`) |
| Lowest share of ports 1 to 3, received over owed, while port 0 floods partial writes and four-bit faults and keeps the correction engine busy, every window of 10,000 cycles, grants from the grant monitor's picks | at least 90% | 102.0% (port 3, weight 1, seed 54) | `make test` (`top_fairness`) |
| Lowest share of port 1 (weight 1), every window of 10,000 cycles once the other ports and the maintenance source join, after 20,000 cycles of partial writes alone, grants from the grant monitor's picks | at least 90% | 99.9% (seed 197) | `make test` (`top_fairness_debt`) |
| Rate of a port's other lines while one line is written back to back, over their rate without it | | 0.963 | `make test` (`top_hot_line`) |
| Weight-2 search, CMD write to the result leaving RUNNING, no other job | within 135,000 cycles | 132,078 | `make test` (`top_search_w2_time`) |
| Weight-1 search, same | | 750 | `make test` (`top_search_w1_time`) |
| Weight-3 search, command to result, unit level, commit 42d31b3 | | 22,372,038 (605 CPU seconds) | `make search-w3` |
| Weight-3 search, CMD write to the result leaving RUNNING, top level, no other job, commit d368f68 | | 22,372,074 (PASS, 123 CPU minutes with the model build) | `make search-w3-top` |
| Wait of a correction job's raw read after a FIXED result of the same domain, from the write-back's grant as seen at the ports, under read and key load | at most 140 cycles plus the later MAC input cycles (`doc/interface.rst`) | 52 worst over 40 jobs, at a memory latency of 10 (seed 160) | `make test` (`top_search_fixed_wait_load`) |
| Initializer, 2,048 lines, alone and under full upstream load at maintenance weight 1 | | 0.282 and 0.161 lines per cycle | `make test` (`top_init_rate`) |
| MAC pipeline, accept to result | | 21 cycles | `make test-crypto` (part of `make test`) |
| `.ci/run` on a clean clone with an empty HOME, 8 cores, commit c83f045, 2026-12-23 | at most 30 minutes | 19.3 minutes, 112.4 CPU minutes (test 42.0, planted faults 64.6), with a niced synthesis run beside it. A run of commit c699fe9 beside an un-niced layout run failed, because the op table proof reached its 540-second limit, and the proof takes 50 seconds in this run | `.ci/run` (`make ci`) |
| `.ci/run` on a clean clone with an empty HOME, `JOBS=6` on 8 cores, commit debf692, 2027-01-04 | at most 30 minutes | PASS in 56.5 minutes, 169.7 CPU minutes (test 67.1, planted faults 93.8), beside three to four un-niced and niced layout runs (one detailed router on eight threads) and an install of ccache. The layout files of later commits are not read by `make ci` | `.ci/run` (`make ci`) |
| `.ci/run` confined to 2 cores (`taskset -c 0,1`) beside other builds, commit 1c5fc76, 2026-12-21 | | 72.2 minutes, 117.0 CPU minutes. That run failed on two coverage waivers whose lines had moved and on planted fault M59, which had no test yet; both are fixed since | `.ci/run` (`make ci`) |

Every share figure counts each request under the definition of
`doc/interface.rst` (Arbitration), from its earliest grant, and divides the MAC
slot of each cycle among the sources with work. A grant is placed from the
grant monitor's picks or from the downstream handshakes, as the row says
(`doc/testplan.rst`, Fairness).

### Synthesis

`make synth` synthesizes the full-size default build at 2,500 ps unit by unit
and times the stitched netlist as one design before placement, at the slow
corner (WC) and the fast corner (BC), data pins only (`doc/design.rst`,
Synthesis). Ports carry the budgets of `syn/constraint.sdc` given there, so a
path from a port starts 500 ps into the cycle. Run on the RTL of commit
10f4b51, which is the RTL of this tree, the whole design has 1,840,459 cells
and 60 RAM macros in 251,344 µm², with a worst setup slack of +181.0 ps at WC
(a pick register of the arbiter into a requester deficit) and +1,390.8 ps at
BC, and no negative setup path. Hold slack before the clock tree is built is +41.9 ps at
WC and -5.8 ps at BC, with the minimum output delay of -50 ps. It is reported
only, because hold is repaired after placement. The arbiter's synthesis alone
took about 115 minutes of `make synth SYN_JOBS=2`, most of it in ABC, and the
units whose RTL stamp had not changed kept the netlists of a full run made the
same day on the RTL of commit c153464. Every netlist carries the RTL stamp
of `syn/rtl_stamp.py`, and the gate-level targets refuse a netlist whose stamp
differs from the tree.

| Unit instance | Cells | Area (µm²) | RAM macros | Worst setup slack into the unit | Worst path |
|---|---|---|---|---|---|
| `g_ingress[0..3].u_ingress` | 48,258 (port 0) | 6,700 (port 0) | 0 | +806.2 ps | arrival FIFO pointer of port 1 to the R output register of port 2 |
| `u_optable` | 536,324 | 64,522 | 0 | +1,053.3 ps | ingress arrival FIFO pointer to the merge register |
| `u_arb` | 281,802 | 32,760 | 0 | +181.0 ps | `arb_optable_pick_slot` to a requester deficit |
| `u_mac` | 290,559 | 38,744 | 0 | +646.3 ps | round 10 key of the final AES to `mac_out` |
| `u_tweak` | 83,407 | 12,459 | 8 | +1,079.3 ps | key store RAM read to the round 2 state |
| `u_keystore` | 39,861 | 10,013 | 3 | +1,427.8 ps | downstream R slice count to `keystore_slot_gen` |
| `g_search.u_search` | 268,311 | 34,018 | 0 | +643.7 ps | ingress arrival FIFO pointer to a job's stale watch |
| `u_wpath` | 44,775 | 12,976 | 29 | +1,615.3 ps | write queue count to itself |
| `u_rverify` | 22,808 | 6,745 | 16 | +1,134.5 ps | `mac_out` to a release register |
| `u_dnport` | 30,749 | 4,892 | 2 | +1,463.0 ps | `m_axi_rid` to the R slice |
| `u_faultq` | 6,198 | 1,368 | 2 | +1,164.3 ps | `paddr` to a drop counter |
| `u_regs` | 29,309 | 3,850 | 0 | +1,059.5 ps | `paddr` to `apb_rdata_q` |
| `u_init` | 5,135 | 680 | 0 | +506.6 ps | ingress arrival FIFO pointer to the run line register |
| `g_scrub.u_scrub` | 7,630 | 1,028 | 0 | +562.3 ps | ingress arrival FIFO pointer to the region register |
| `u_maint` | 613 | 89 | 0 | +1,083.7 ps | ingress arrival FIFO pointer to the maintenance request |
| top level and outputs | 24 | 1 | 0 | +1,327.1 ps | downstream AR FIFO pointer to `m_axi_araddr` |

Cells and area are each unit's own synthesis report, and the slack and paths
come from the stitched design. The op table maps with ABC's area script
(`syn/config.mk`), and every other unit with the flow's speed script.

### Gate level

`make gate-reset` takes each of the 18 unit netlists and the glue of `smie_top`
from X through reset in Icarus. All 19 pass on the netlists of the RTL of this
tree (run on commit 31fadc7).

`make gate-units` builds the top-level testbench with Verilator 18 times, once
for each unit with its synthesized netlist in place of its RTL and every other
unit left as RTL, and runs one short test with the full scoreboard. Before each
build it checks the netlist's RTL stamp. The maintenance units run
`top_maint_cmds`, the search a weight-1 correction (`top_search_w1_time`), and
every other unit `top_random_mixed`. The netlists of the read verifier and the
arbiter are those of the RTL of this tree, built on commit 31fadc7. The other
16 netlists are those of the RTL of commit f3eb5ff, which their units still
have, and their builds ran on commits 52b91a2 to d5f36b4, so they hold the
earlier arbiter and read verifier RTL and the testbench of those commits.
All 18 pass. The op table's build took 138 minutes, 136 of them in Verilator
at a peak of 10.6 GB, and the MAC's and the search's took 66 and 34 minutes.

| Unit netlist | Test (seed) | Result | Build, Verilator and C++ (s) | Run (s) | Checkers left out |
|---|---|---|---|---|---|
| `smie_maint` | `top_maint_cmds` (49) | PASS | 203 | 1.7 | `smie_maint_chk` |
| `smie_init` | `top_maint_cmds` (49) | PASS | 234 | 2.0 | `smie_init_chk` |
| `smie_scrub` | `top_maint_cmds` (49) | PASS | 189 | 2.2 | `smie_scrub_chk` |
| `smie_faultq` | `top_random_mixed` (21) | PASS | 282 | 35.4 | `smie_faultq_chk`, `smie_ram_1r1w_chk` |
| `smie_rverify` | `top_random_mixed` (21) | PASS | 154 | 26.2 | `smie_rverify_chk`, `smie_ram_1r1w_chk` |
| `smie_dnport` | `top_random_mixed` (21) | PASS | 358 | 37.3 | `smie_dnport_chk`, `smie_ram_1r1w_chk` |
| `smie_wpath` | `top_random_mixed` (21) | PASS | 365 | 24.9 | `smie_wpath_chk`, `smie_ram_1r1w_chk` |
| `smie_regs` | `top_random_mixed` (21) | PASS | 182 | 24.8 | `smie_regs_chk` |
| `smie_keystore` | `top_random_mixed` (21) | PASS | 217 | 34.1 | `smie_keystore_chk`, `smie_top_chk` |
| `smie_tweak` | `top_random_mixed` (21) | PASS | 360 | 30.5 | `smie_tweak_chk`, `smie_ram_1r1w_chk` |
| `smie_ingress_port0` | `top_random_mixed` (21) | PASS | 213 | 17.5 | `smie_ingress_chk` |
| `smie_ingress_port1` | `top_random_mixed` (21) | PASS | 200 | 33.4 | `smie_ingress_chk` |
| `smie_ingress_port2` | `top_random_mixed` (21) | PASS | 253 | 20.4 | `smie_ingress_chk` |
| `smie_ingress_port3` | `top_random_mixed` (21) | PASS | 231 | 16.7 | `smie_ingress_chk` |
| `smie_arb` | `top_random_mixed` (21) | PASS | 599 | 25.6 | `smie_arb_chk`, `smie_arb_group_chk` |
| `smie_mac` | `top_random_mixed` (21) | PASS | 3,977 | 43.6 | `smie_mac_chk` |
| `smie_optable` | `top_random_mixed` (21) | PASS | 8,270 | 39.4 | `smie_optable_chk`, `smie_top_chk` |
| `smie_search` | `top_search_w1_time` (86) | PASS | 2,027 | 12.2 | `smie_search_chk` |

The checkers bound into a substituted unit, or naming its internal signals, are
left out of its build. `smie_top_chk` names signals of the op table and the key
store, and `smie_ram_1r1w_chk` is bound into every RAM of the units with
one-read one-write RAMs, so both leave with those units.

`make gate-test`, which runs the whole stitched netlist in the same testbench,
has not completed. On the netlists of commit d368f68 it builds each unit netlist
as a Verilator library, one after the other, and then the testbench. That run
was stopped after about nine minutes, when the arbiter's library was built and
the next unit's was being verilated. The unit builds of `make gate-units` above
add up to about 4.4 hours of Verilator and C++ time once the testbench's own
share is taken out, so the stitched build is expected to need about as long.
An earlier attempt in Icarus, on older netlists, was stopped after 39 minutes
and 10 GB while compiling. Neither attempt reached a simulation.

### Layout

Layout runs unit by unit from `syn/config.mk` and `syn/constraint.sdc` at
2,500 ps, because the MAC alone is close to 290,000 cells. Each unit holds its
outputs for as long as every unit assumes at its inputs (`doc/design.rst`,
Synthesis), so hold is met between units when every run meets it. `make pnr`
takes every run of `SYN_PNR_RUNS` in `mk/pnr.mk` through routing and
extraction, one after the other, each with every core (`SYN_CORES` defaults to
`nproc`). A run that fails does not stop the next one. At the end
`syn/pnr_report.py` prints one row per run from the flow's reports and fails
on any run that misses, and on a missing report or a line it cannot read, so
`make pnr` fails whenever one layout misses. `make pnr SYN_PNR_RUNS=<run>`
lays out one run, `make pnr-parts` the parts alone, and
`make pnr-synth-<run>` synthesizes one run and reports its cells and macros.

The units under 50,000 cells are laid out whole, with port 0 of the ingress
standing for the four. The larger units are laid out through parts at the
parameters their parents give them: the AES stage of
`syn/parts/smie_syn_aes_stage.sv` (the MAC's four-lane stage and the one-lane
last stage of the tweak and search pipelines), the MAC's first and last final
stages of `syn/parts/smie_syn_mac_final.sv`, the S-box between two registers
at 16 and 4 bytes, the op table and arbiter sub-units, the op table at 32
entries and 8 slots and the arbiter at 16 slots through the package size
defines, the four control units of the correction search, and the MAC, the
tweak pipeline, the run-ahead pipeline of the search and the whole search with
every S-box replaced by the pass-through of `syn/parts/standin/smie_sbox.sv`.
Every round keeps its shift rows, mix columns and key addition and every
pipeline register stays, while a path through a round is timed without the
S-box delay, which the S-box parts time between registers. The flow's black
boxes are not used, because OpenROAD cannot read a netlist with a black-box
instance. The ready lists are laid out with all 256 entries but the 129 lists
of an eight-slot table, because the 1,029 lists of the full size come to about
200,000 cells. The top-level glue is the reset synchronizer, laid out alone as
`rst_sync` on the die of the flow's smallest ASAP7 design, and constant ties.

Some runs carry settings of their own in `mk/pnr.mk`, each a tightening of
the layout rather than of the constraints. The register file macros of the
read verifier and the write path are placed by `syn/macros_smie_rverify.tcl`
and `syn/macros_smie_wpath.tcl` in back-to-back columns with their pins facing
open logic, because every pin of these macros lies on one edge and the macro
placer left them side by side with their pin edges a few microns apart.
`smie_keystore`, `smie_rverify`, `smie_wpath` and `tweak_rest` repair hold
with a margin of 20 ps (`SYN_HOLD_<run>`), and `arb_small` repairs setup with
a margin of 50 ps (`SYN_SETUP_arb_small`), so that the routed wires leave the
slack positive. Detailed routing takes memory in step with the die area rather
than the cell count. The read verifier's die of about 29,000 µm² peaked at
16.2 GB, the arbiter part's 23,400 µm² at 23.6 GB on five threads, and the
46,000 µm² die of `mac_rest` at 40% utilization held 11.6 GB a tenth of the
way through its first pass (Known issues). The die of `search_rest` is larger
still (49,500 µm²). So `arb_small` runs on at most five threads
(`SYN_CORES_arb_small`, it ran out of memory on eight), and `mac_rest` and
`search_rest` are placed at 65% utilization and a density of 0.75, because
their global routing at 40% used only 16% and 22% of the routing resources.
A machine with 24 GB of memory or more is needed for `make pnr`.

The part `mac_final` holds the MAC's stages f1 and f10 (`doc/design.rst`, MAC
pipeline) with real S-boxes, between the registers that `smie_mac` gives them.
Stage f1 takes the lane sum and K2 whitening into the key step and round 1, and
stage f10 takes the key step and round 10 into the tag compare, popcount and
generation check ahead of `out_q`. The line data and context ride beside both
stages in their registers, as in the MAC. The registers that f1 writes are the
ones that f10 reads, so the part leaves out the one-lane rounds of f2 to f9,
which are the middle round that `aes_block` times in four lanes. The rounds and
key steps are the RTL modules, while the lane sum, whitening, compare,
popcount and generation check are expressions and a function inside
`smie_mac.sv` and are restated in the part, which must be kept equal to it.

The runs below were made on 8 cores, alone or beside other runs where the wall
time column says so, and the RTL of every unit in them is that of this tree.
The column Commit gives the commit of each run. The nine whole units of commit
9cd58c7 were laid out by one plain `make pnr` of that commit from a clean
checkout, and their peak memory, where given, is that of earlier runs of the
same units with the same result to the last digit. The runs marked debf692
were made on the RTL, constraints and per-run settings of that commit, and
`smie_wpath` on those of commit da45659. The runs of commit 16b1492
(`optable_wake`, `search_feed`, `aes_block`) were constrained with a minimum
output delay of 0 ps, so their hold slack at the outputs is not that of the
current -50 ps, and `optable_wake` was laid out before a change of the list
package in parts that it does not use. These three were not run again after
the constraints changed. Every run in the table is routed with every net
connected and no router violation, and has no negative setup or hold slack at
either corner. The wall time is the sum of the flow's stage times.

| Run | Cells | Macros | Area (µm²) | Routed nets | Setup WC / BC (ps) | Hold WC / BC (ps) | Wall time (min) | Peak memory (GB) | Commit | Make target |
|---|---|---|---|---|---|---|---|---|---|---|
| `smie_maint` | 997 | 0 | 112 | 1,046 | +1,036.4 / +1,284.3 | +33.3 / +13.1 | 4 | 1.9 | 9cd58c7 | `make pnr` |
| `smie_init` | 5,528 | 0 | 702 | 5,263 | +1,151.1 / +1,616.2 | +46.1 / +8.4 | 7 | 4.2 | 9cd58c7 | `make pnr` |
| `smie_faultq` | 8,029 | 2 | 1,483 | 7,621 | +911.3 / +1,486.6 | +58.6 / +11.8 | 10 | not recorded | 9cd58c7 | `make pnr` |
| `smie_scrub` | 9,197 | 0 | 1,112 | 8,763 | +237.7 / +1,167.2 | +43.0 / +9.8 | 9 | 4.9 | 9cd58c7 | `make pnr` |
| `smie_rverify` | 31,471 | 16 | 7,315 | 28,767 | +231.2 / +1,069.1 | +38.6 / +7.1 | 34 | 16.2 | 9cd58c7 | `make pnr` |
| `smie_dnport` | 32,836 | 2 | 5,154 | 32,342 | +905.9 / +1,387.8 | +68.9 / +13.1 | 28 | 12.8 | 9cd58c7 | `make pnr` |
| `smie_regs` | 32,785 | 0 | 4,063 | 32,316 | +477.9 / +1,131.2 | +57.3 / +9.4 | 29 | 11.5 | 9cd58c7 | `make pnr` |
| `smie_keystore` | 47,128 | 3 | 10,600 | 45,551 | +726.3 / +1,399.8 | +65.9 / +13.4 | 44 | not recorded | 9cd58c7 | `make pnr` |
| `smie_ingress` | 50,403 | 0 | 7,012 | 49,080 | +711.0 / +1,360.0 | +67.8 / +5.6 | 44 | not recorded | 9cd58c7 | `make pnr` |
| `smie_wpath` | 57,171 | 29 | 13,982 | 55,871 | +897.9 / +1,281.6 | +47.5 / +19.9 | 106, beside other runs, placement from earlier attempts with the same settings | 18.7 | da45659 | `make pnr SYN_PNR_RUNS=smie_wpath` |
| `arb_source` | 1,074 | 0 | 107 | 1,166 | +1,289.1 / +1,679.3 | +72.7 / +9.5 | 3 | 2.0 | 79f2685 | `make pnr SYN_PNR_RUNS=arb_source` |
| `arb_group` | 7,359 | 0 | 824 | 7,098 | +716.3 / +1,415.6 | +56.3 / +6.7 | 13 | 7.4 | 10f4b51 | `make pnr SYN_PNR_RUNS=arb_group` |
| `arb_small` | 85,000 | 0 | 9,475 | 82,511 | +16.6 / +1,061.3 | +76.9 / +34.8 | 152, beside other runs (detailed routing 142) | 23.6 | debf692 | `make pnr SYN_PNR_RUNS=arb_small` |
| `optable_merge` | 14,593 | 0 | 1,429 | 14,688 | +487.8 / +1,051.7 | +69.7 / +16.6 | 24 | not recorded | 970c129 | `make pnr SYN_PNR_RUNS=optable_merge` |
| `optable_lists` | 53,614 | 0 | 6,580 | 51,345 | +235.7 / +895.7 | +50.4 / +44.7 | 97 | not recorded | 970c129 | `make pnr SYN_PNR_RUNS=optable_lists` |
| `optable_small` | 59,371 | 0 | 7,166 | 57,461 | +435.5 / +1,032.7 | +32.7 / +7.6 | 121 | not recorded | 970c129 | `make pnr SYN_PNR_RUNS=optable_small` |
| `optable_wake` | 22,958 | 0 | 2,132 | 25,019 | +828.1 / +1,569.8 | +57.9 / +38.6 at 0 ps | 48 | 10.6 | 16b1492 | `make pnr SYN_PNR_RUNS=optable_wake` |
| `sbox_key` | 1,828 | 0 | 210 | 1,687 | +1,440.8 / +1,935.2 | +47.9 / +11.0 | 8, beside other runs | 1.4 | debf692 | `make pnr SYN_PNR_RUNS=sbox_key` |
| `sbox_round` | 6,198 | 0 | 742 | 5,918 | +1,345.2 / +1,931.7 | +43.9 / +6.5 | 18, beside other runs | 2.3 | debf692 | `make pnr SYN_PNR_RUNS=sbox_round` |
| `aes_last` | 8,542 | 0 | 1,044 | 8,213 | +1,156.0 / +1,680.6 | +29.3 / +10.9 | 22, beside other runs | 3.0 | debf692 | `make pnr SYN_PNR_RUNS=aes_last` |
| `aes_block` | 30,154 | 0 | 3,639 | 29,492 | +850.7 / +1,654.8 | +22.1 / +26.9 at 0 ps | 51 | 10.3 | 16b1492 | `make pnr SYN_PNR_RUNS=aes_block` |
| `mac_final` | 23,027 | 0 | 3,082 | 23,605 | +368.0 / +1,536.2 | +37.7 / +7.5 | 93 | 8.8 | 1e46b07 | `make pnr SYN_PNR_RUNS=mac_final` |
| `tweak_rest` | 21,055 | 8 | 5,495 | 20,067 | +1,321.5 / +1,448.4 | +51.5 / +11.6 | 69, beside other runs, placement from a first attempt whose hold at BC ended at -2.0 ps | 9.6 | debf692 | `make pnr SYN_PNR_RUNS=tweak_rest` |
| `search_ctrl` | 9,136 | 0 | 1,054 | 9,339 | +893.0 / +1,324.2 | +6.6 / +3.1 | 32, beside other runs | 3.9 | debf692 | `make pnr SYN_PNR_RUNS=search_ctrl` |
| `search_feed` | 11,811 | 0 | 1,287 | 13,014 | +1,071.3 / +1,305.5 | +98.8 / +51.6 at 0 ps | 35 | 5.4 | 16b1492 | `make pnr SYN_PNR_RUNS=search_feed` |
| `rst_sync` | 116 | 0 | 5 | 14 | +1,852.8 / +1,933.6 | +42.7 / +12.4 | 3 | 0.9 | debf692 | `make pnr SYN_PNR_RUNS=rst_sync` |

Cell counts are those after placement, with buffers, tap cells and the clock
tree. The worst setup path of `mac_final` at WC runs from the key register of
f10 (`final_key_q`) through the round 10 key step, round, tag compare and
popcount into bit 4 of the syndrome in `out_q`. Its worst hold path at BC, and
that of `smie_maint`, is an output register against the minimum output delay
(`mac_out_valid` in `mac_final`). Runs made before commit debf692 named their
make target as `make pnr SYN_PNR_UNITS=<run>` or
`make pnr-parts SYN_PARTS=<run>`, which ran the same flow with the same
settings. The runs in the table add up to about 18 hours of wall time on 8
cores, which is about what a plain `make pnr` takes without `mac_rest`,
`search_rest`, `search_jobs` and `search_ahead`.

Four runs of `make pnr` are not in the table, so `make pnr` fails on this tree
(Known issues). `mac_rest` and `search_rest` were not routed, and
`search_jobs` and `search_ahead` have never been laid out. The write path's
detailed routing at 45% utilization peaked at 18.7 GB, where at 20% it had
passed 23 GB before a third of its first pass.

The table below gives every RTL module with the run that lays it out.

| Module | Run | Routed on this RTL |
|---|---|---|
| `smie_maint`, `smie_init`, `smie_scrub`, `smie_faultq`, `smie_dnport` | each whole | yes |
| `smie_rverify`, `smie_rverify_pick` | `smie_rverify` | yes |
| `smie_fifo` | inside `smie_dnport` (also `smie_init`, `smie_regs`, `smie_keystore`, `smie_wpath`, `smie_ingress`) | yes |
| `smie_ram_1r1w` | inside `smie_faultq`, `smie_dnport` (also `smie_rverify`, `smie_wpath`, `tweak_rest`) | yes |
| `smie_regs`, `smie_regs_cmd` | `smie_regs` | yes |
| `smie_keystore`, `smie_keystore_keyuse`, `smie_ram_1p` | `smie_keystore` | yes |
| `smie_wpath`, `smie_wpath_lineq` | `smie_wpath` | yes |
| `smie_ingress`, `smie_ingress_rd`, `smie_ingress_wr`, `smie_ingress_rr`, `smie_ingress_order`, `smie_ingress_lowest` | `smie_ingress` (port 0) | yes |
| `smie_aes_round`, `smie_aes_key_step` | `aes_block`, `aes_last` | yes (`aes_block` at 0 ps) |
| `smie_sbox` | `sbox_round`, `sbox_key` (also inside `aes_block`, `aes_last`) | yes |
| `smie_optable` | `optable_small` (32 entries, 8 slots) | yes |
| `smie_optable_merge`, `smie_optable_wake` | their own parts, also in `optable_small` | yes (`optable_wake` at 0 ps, before the list package change) |
| `smie_optable_lists` | its own part, also in `optable_small` | yes |
| `smie_arb`, `smie_arb_answer` | `arb_small` (16 slots, its minimum) | yes |
| `smie_arb_group`, `smie_arb_source` | their own parts, also in `arb_small` | yes |
| `smie_mac` | `mac_rest`, its rounds in `aes_block` and `aes_last`, its stages f1 and f10 whole in `mac_final` | `mac_final` yes, `mac_rest` no (Known issues) |
| `smie_tweak` | `tweak_rest`, its rounds in `aes_last` | yes |
| `smie_search_ctrl`, `smie_search_feed` | their own parts, also in `search_rest` | yes (`search_feed` at 0 ps) |
| `smie_search_jobs`, `smie_search_ahead` | their own parts (`search_jobs` has 66,067 cells), also in `search_rest` | no, not yet run |
| `smie_search_aes` | `search_ahead` and `search_rest`, its rounds in `aes_last` | no |
| `smie_search` | `search_rest` (141,148 cells without S-boxes), which alone holds its compare stage | no (Known issues) |
| `smie_top`, `smie_rst_sync` | `rst_sync`. The rest of the glue is constant ties and the unit instances | `rst_sync` yes |

The five packages hold no logic of their own.

Arrays over 4,096 bits map to the platform's fakeram and fakeregfile macros,
except the op table's line CAM (256 x 34), compared in every cycle, and the
ready-list head and tail tables (1,029 x 8), written up to four times in one
cycle, which stay flops. After synthesis `syn/check_memories.py` lists every
inferred memory over 4,096 bits and fails on any that `syn/flop_arrays.txt`
does not name.

### Tests, coverage, formal and planted faults

On commit c83f045 `make test` (run by `.ci/run`) ends with 125,567 passed and
0 failed checks, with no test listed as failing. The unit testbenches count
individual checks (crypto 99,104, key store and registers 25,289, correction
search 634, register header 218) or tests (ingress and downstream port 25, op
table and arbiter 52 on each of two seeds, write path and read verifier 22),
and the top-level suite counts 171 runs on both builds. `make lint` and `make elab`
are clean on both builds.
The false-correction bound of `doc/collision.rst` is 3.1e-17, 9.0e-15 and
1.7e-12 for weight limits 1, 2 and 3, computed from the formula on that page
with no make target.

On commit c83f045 `make coverage` measures 100.0% of the counted lines (3,097)
and 100.0% of the branches (1,144) of `rtl/*.sv` over every test suite, after
one waiver with its reason in `dv/coverage_waivers.txt`, and every one of the
30 cover points of `doc/testplan.rst` is hit. The figures are Verilator's block
and branch counters, as `doc/testplan.rst` defines them. Expression and toggle
coverage are not measured. `make formal` runs ten proofs, every one unbounded:
the FIFO, the read order, the ready lists, the wake stages, the key use count,
the fault queue, the arbiter group, the arbiter source choice, the maintenance
pick and the whole op table with two merge lanes (at 4 entries and 2 slots).
`make mutants` kills 66 of the 70 planted faults of the table with the one test
each row names, M26 and M82 are proved equivalent and M29 and M58 are waived.

`make model` runs the two Murphi models in six scenarios, all without error,
with the states and rules that `doc/ordering.rst` gives for each, in 10.4
minutes on 2 threads on commit 302d3a9, after the models were rewritten to
clear their records with one `undefine`.

## Known issues

Failing tests are kept in the suite and listed in `dv/known_issues.txt`, which
the test runner reads so that they do not fail CI. A listed test that starts to
pass fails the run until it is removed from the list. No test is listed.

- The read verifier's two buffer banks serve one of their two ports per cycle,
  so a line that waited for its same-ID predecessor is bounded only at 187
  cycles from the time it becomes eligible (`doc/design.rst`, Read verifier),
  far above the budget of 40 at 90% load. The budget rests on the latency runs,
  whose worst figure is 28 cycles (`top_refusal_flood_release`), and a traffic
  pattern that keeps both ports of a bank asking for the bank in turn is not
  known to stay within it.
- The share tests do not check the eight-cycle bound after the grant of a
  same-ID predecessor of another slot or class, because it holds only for a
  request merged before that grant and the ports do not show the merge. They
  count the grants sooner than eight cycles after such a grant (15 in
  `top_fairness`, seed 54).
- Arbiter faults that the current arbiter leaves (`doc/design_review.rst`):
  refusals picked while the meter is empty charge their port's deficit below
  zero (row 34), and a source without a candidate at a refill loses its balance
  (row 37). A capped port of partial writes that is picked at its first chance
  after each return can leave the other ports as little as about 0.79 of their
  share under the specification's definition (rows 85 and 107). The second of
  two read answers, or of two write answers, that return places to one port in
  the same cycle is granted through a0, three cycles after its earliest grant
  (row 102). Slot weights within a port are far from exact while another port
  takes every other pick, because the slot deficits reach a0 a pick late, so
  the op table unit test `refuse_share` checks slot weights with the port
  alone. A released slot takes its turns among the other slots of its port, so
  its release can take tens of thousands of cycles beside a busy slot of weight
  255 of the same port (row 52). No top-level test reaches rows 34, 37 or 52,
  or the partial writes of weight 2 of row 85.
- Returned lines and write tags offered together take the MAC input in turn
  (`doc/design.rst`, MAC pipeline). The review of the turn rule on the design
  text, which ended after its RTL was written, found it free of deadlock and
  credit cycles. With reads and writes in phases of 100 cycles, 12% of the
  write grants miss their phase through the write-tag credits
  (`doc/design_review.rst`, row 74). The read latency is counted from the first
  RVALID of the line, so time that a line spends in the memory before RVALID is
  not counted (row 76). In that phased load the memory holds returned lines
  while write tags take every other input cycle, and `top_latency_mixed` and
  `top_latency_reorder` measure 27 cycles from RVALID.
- `make pnr` does not pass on this tree, because not every run has been
  routed with the settings of this tree (Layout).
  - `mac_rest` (the MAC without S-boxes, 108,703 cells after synthesis) and
    `search_rest` (the search without S-boxes, 141,148 cells) are not routed.
    At 40% utilization both passed global routing with no overflow and a setup
    slack of +891.1 ps and +320.0 ps at WC. The detailed router of
    `mac_rest` held 11.6 GB at a tenth of its first pass and grew to 22.7 GB
    before it was killed when memory ran out, beside the router of another
    run. That of `search_rest`, on a larger die, was stopped by hand in pin
    access, before routing began, to leave the memory to other runs.
    `mk/pnr.mk` now places both at 65% utilization and a density of 0.75, for
    a die of about 29,000 µm² like the read verifier's. A run of `mac_rest` at those settings was placed and its
    clock tree built with +902.7 ps of setup slack at WC, and was stopped in
    global routing for lack of time. No run of `search_rest` at 65% was made.
    Neither is known to route on a machine with 24 GB.
  - `search_jobs` and `search_ahead` have never been laid out, and
    `optable_wake`, `search_feed` and `aes_block` were laid out with a minimum
    output delay of 0 ps and not run again at the current -50 ps.
  - Splitting the MAC and search remainders into parts that fit the router's
    memory would need their pipelines cut into modules of their own, which has
    not been done.
- `make gate-test`, the whole stitched netlist in the testbench, has not
  completed in two attempts (Gate level). The Verilator build was stopped after
  about nine minutes with one of 18 unit libraries built, and an Icarus build
  of older netlists after 39 minutes and 10 GB. The stitched netlist has not
  been simulated. Every unit netlist of the RTL of this tree passes its own
  top-level test (`make gate-units`, Gate level).
- `.ci/run` took 112.4 CPU minutes on commit c83f045 (8 cores, alone but for a
  niced synthesis run), under the 150 of the budget, and 169.7 CPU minutes and
  56.5 minutes of wall time on commit debf692 (`JOBS=6`), over the budget of
  150 and the aim of 30 minutes, beside layout runs that kept every core busy.
  It has not been run on an otherwise idle machine since, nor on two cores
  since commit 1c5fc76, whose run took 72.2 minutes of the 120 allowed.
- A reset pulse that falls between two clock edges is not seen by
  `disable iff`, so a bound property that spans an edge (`|=>`) can fire across
  such a pulse. `smie_top_chk` guards its two response-hold properties against
  it, after `top_reset_state` on the minimal build hit one. The other 23 such
  properties of the bound checkers have no guard, and none has fired.
- The full-design figures come from unit-by-unit synthesis, so no logic is
  optimized across unit boundaries (`doc/design.rst`, Synthesis). The op table
  maps with ABC's area script because the speed script had not finished after
  57 minutes of CPU time. The arbiter's worst path (94 pins) keeps 181.0 ps of
  slack and the MAC's (74 pins) 646.3 ps, both past 30 gate levels.
- The wait of a correction job after a FIXED result cannot be seen exactly at
  the ports. `top_search_fixed_wait_load` takes the grant of the write-back as
  the earlier of the first FIXED read and the write-back's downstream AW, and
  allows the raw read 400 cycles to reach memory on top of the bound, so it
  catches only a wait far past the bound. The worst wait it saw in `make test`
  was 52 cycles.
- A release waits for every maintenance operation of its slot, so same-line
  requests of other slots can lengthen it.
- The full weight-3 correction runs outside CI (`make search-w3-top`, 123 CPU
  minutes). In CI weight-3 jobs are started and ended by a release or a reset.
- The op table proof (`make formal`, `smie_optable`) closes at 4 entries and 2
  slots. At 8 entries the induction step had not finished after 12 minutes.
  That no merged operation is lost is argued from the proved invariants and the
  wake stage proof, not proved as a liveness property.
- The AMBIGUOUS result needs two acceptances, which no chosen data can give, so
  `top_search_ambiguous` forces the search's acceptance signal for one cycle.
- The initializer keeps at most 48 lines in flight, which holds it to about
  0.28 lines per cycle at a memory latency of 120. The scrubber keeps at most 8
  reads in flight, about 0.05 reads per cycle however short the interval.
- The requirements name a 64-entry address table. Same-line requests are
  serialized by the 256-entry op table's line compare instead, because 64
  entries would limit throughput to about 0.42 lines per cycle
  (`doc/design.rst`, Op table).
- The Murphi pipeline model leaves out the arbiter tree, the choice between
  source heads at the merge (timestamps, the next arrival of each source and
  the age of the maintenance head), the write-back lists and more than two
  completions per cycle. Its second and third scenarios have no partial
  writes, and the third has no command, to stay under five minutes
  (`doc/ordering.rst`). It releases ID links at other points than the design
  (at the predecessor's append on lane W and at its pick in g0, where the
  design uses w1 and g1). Cases P7 and P8 are shown by op table unit tests
  only, and no model constant reproduces P5 and P6.
- The next arrival of a port reaches the merge select combinationally from the
  read of its arrival queues when the port's output queue holds one entry, a
  path that crosses from the ingress into the op table and is timed in the
  stitched design (Synthesis). `smie_optable.sv` and `smie_arb.sv` have 666 and
  683 lines, 564 and 580 of them logic, close to the 600 of the house rule.
- The layout part `mac_final` restates the lane sum, whitening, tag compare,
  popcount and generation check of `smie_mac.sv`, which are expressions there
  and cannot be instantiated, so the two must be kept equal by hand.
- A read's key use ends at its upstream R handshake, as the specification
  requires, so a master that holds RREADY low delays a key load or release of
  the slots it reads. Other slots are not delayed.
- Of the 70 planted faults in `dv/mutants/mutants.tsv`, two are proved
  equivalent with eqy. These are M26 (`dv/mutants/eqy/run.sh M26`) and M82
  (`dv/mutants/eqy/run.sh M82`), a loop of the arbiter's answer registers that
  runs one pass past their end. Two are waived with their reasons (M29 and M58,
  loops that run one pass past the array ends of the arbiter's last stage). Ten
  rows left the table because the op table rework removed their lines, one
  (M10) because the write path no longer holds its line, one (an initializer
  generate loop run one page too far) because slang refuses to elaborate it,
  and one (M37) because the job epochs rewrote its line. Later draws added rows
  for the new op table, arbiter, search, initializer, scrubber and maintenance
  source. Rows M55, M56 and M61 left the table because the two merge lanes and
  the shared refusal turns removed their lines. Rows M63 to M72 were chosen,
  not drawn, on the second merge lane, the refusal lists and append lanes, the
  W register and the clear of `FAULT_STATUS`. Rows M73 to M79 were chosen on
  the MAC input rule (the turn register and its reset, the choice between a
  returned line and a write tag, merge priority and the readies of the R slice
  and the write-tag queue). Rows M80 to M86 were drawn on the arbiter's answer
  registers, the read verifier's port pick and the lines of the arbiter and
  read verifier that changed since the cap check and the per-port release were
  added (`--since 2165910`).
- The platform's Liberty views do not define what a fakeregfile read of the
  word written in the same cycle returns (`doc/design.rst`, RAMs). No unit
  issues such a read, which a bound assertion checks in every top-level test,
  so the behavioural models' old word is never used.
