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
               +----------+      | 64 slots  |        | 8 x 16 rec |
                                 +--+--+--+--+        +------^-----+
 s_axi[0..3]                        |  |  |                  |
   +---------+   +---------+   +----v+ |  |  +-------+   +----+----+
-->| ingress |-->| optable |-->| arb | |  |  |       |   | rverify |--> R (per ID order)
-->|  x 4    |   | 256 ops |   +--+--+ |  |  |       |   +----^----+
-->| 32 rd   |   | hazard, |      |    |  |  |  MAC  |        |
-->| 16 wr   |   | queues  |   +--v----v+ |  | 4 x   |--------+
   +----+----+   +---------+   | tweak  | +->| AES_K1|        |
        |                      | AES_K1 |    | + K2  |   +----v----+
        | W beats              +--+--+--+    +--^----+   | wpath   |--> B
        +------------------------|--|----------|-------->| wbuf,   |
                                 |  |          |         | merge,  |
                                 |  +----------|---------| wq 64   |
                              +--v-------------+--+      +----+----+
                              |      dnport       |<----------+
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
  arrival order, per-source and per-slot queues, and a two-level deficit round
  robin arbiter with per-slot caps, credits and a MAC-slot meter.
- Full writes tagged and written, partial writes verified, merged and re-tagged,
  reads held until their tag compares and then released clean or with SLVERR
  and poison.
- A key store of 64 write-only slots with generation tags and zeroization,
  key loads and slot releases that drain each slot independently.
- Eight APB register pages with the firmware calls `key_load`, `slot_bind`,
  `slot_release`, `port_weight` and `fault_pop`, per-domain fault queues with
  overflow flag and drop counter, and one level interrupt per domain.
- Build options `SMIE_HAS_SEARCH` and `SMIE_HAS_SCRUB` on `smie_top`.

The register header for software is `sw/smie_regs.h`. The specification is in
`doc/interface.rst` (ports, registers and every outcome seen at them),
`doc/design.rst` (microarchitecture), `doc/ordering.rst` (ordering models),
`doc/collision.rst` (false-correction bound) and `doc/design_review.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Design (`rtl/smie.f`), bound checkers (`rtl/chk/`, `rtl/smie_chk.f`) |
| `dv/tb/` | Class-based top-level testbench, reference model and tests |
| `dv/unit/` | Unit testbenches of the crypto datapath, key store and registers, ingress and downstream port, op table and arbiter, write path and read verifier |
| `dv/tests/` | Generated vectors (`cases/`) and the FIPS-197 example vectors (`fixtures/`) |
| `dv/mutants/` | Planted-fault table |
| `model/` | Murphi models of the ordering protocol |
| `syn/` | OpenROAD-flow-scripts configuration and constraints |
| `sw/` | C register header |
| `scripts/` | Test, elaboration, vector and mutant scripts |

## Running

The test command, which continuous integration runs through `.ci/run`, is

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the default and the minimal
build), `make elab` (Yosys reads the whole design of both builds and fails on a
latch, combinational loop, undriven or multiply driven net), `make test` (the
register header check, every unit testbench and the top-level tests on both
builds, random initial state, assertions on) and the planted faults of
`dv/mutants/mutants.tsv`. Other targets: `make model` runs the Murphi models
(installs the Debian package rumur if missing), `make synth` and `make pnr` run
the OpenROAD flow (see `syn/`).

Verilator 5.052, slang, Yosys with `read_slang` and Python 3 are expected on the
path. Regenerating the vectors (`make crypto-vectors`) needs Python's
cryptography package.

## Measured results

Every figure below was measured here by the make target named with it. The
targets are the requirements' figures.

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Lines per cycle, 20,000 fault-free full-line reads and writes, half each, random addresses, four ports, memory latency 120 | at least 0.95 | 0.906 | `make test` (`top_throughput`) |
| Added cycles from the downstream R handshake to the upstream RVALID, unloaded | at most 26 | 24 | `make test` (`top_latency`) |
| Same at 90% load | at most 40 | 24 at the 0.80 lines per cycle reached, 90% load not reached | `make test` (`top_latency`) |
| Weighted share of the other ports while port 0 floods partial writes and four-bit faults, 10,000 cycles | at least 90% | 84% for port 2 (weight 2), 124% and 128% for ports 1 and 3 | `make test` (`top_fairness`) |
| Weight-2 search | within 135,000 cycles | not measured, the search is not built | none |
| MAC pipeline, accept to result | | 21 cycles | `make test` (`test-crypto`) |
| Worst setup slack at 2,500 ps, slow corner, before placement, `smie_mac` (289,685 cells) | at least 0 | +568 ps | `make synth-unit SYN_UNIT=smie_mac` |
| Same, `smie_tweak` (83,399 cells) | at least 0 | +864 ps | `make synth-unit SYN_UNIT=smie_tweak` |
| `smie_faultq` routed: setup slack slow and fast corner, hold slack, router DRC | at least 0, 0 DRC | +889 ps, +1,500 ps, +22 ps and +12 ps, 0 | `make pnr SYN_PNR_UNITS=smie_faultq` |

`make test` ends with 122,671 passed and 0 failed checks. The unit testbenches
count individual checks (crypto 99,209, key store and registers 23,124,
register header 218) or tests (ingress and downstream port 23, op table and
arbiter 18 on each of two seeds, write path and read verifier 17), and the top-level suite counts 44
passing tests on the default and the minimal build. Three further top-level
tests fail and are listed as known issues. `make lint` and `make elab` are clean
on both builds. `make model` passed all five model runs (state counts in
`doc/ordering.rst`). The false-correction bound of `doc/collision.rst` is
3.1e-17, 9.0e-15 and 1.7e-12 for weight limits 1, 2 and 3.

Layout runs unit by unit from `syn/config.mk` and `syn/constraint.sdc`, because
the MAC alone is close to 290,000 cells. Units under 40,000 cells go through
routing with `make pnr`. The MAC, tweak, arbiter and op table are past that size
and are timed after synthesis only (`make synth-unit SYN_UNIT=<unit>`). Arrays
over 4,096 bits map to the platform's fakeram and fakeregfile macros.

## Known issues

Failing tests are kept in the suite and listed in `dv/known_issues.txt`, which
the test runner reads so that they do not fail CI. A listed test that starts to
pass fails the run until it is removed from the list.

- Throughput is 0.906 lines per cycle against the target of 0.95
  (`top_throughput`). Two designs were tried: the first reached 0.856, and
  splitting every queue by channel raised it to 0.906. Writes still wait about
  80 cycles in their queues behind same-line and same-ID heads, so the 64 write
  trackers of the four ports bound the read and write mix.
- The 90% load of the latency target is not reached (`top_latency`). The ports
  accept 0.80 lines per cycle of the 0.9 offered, and the added latency at that
  load is 24 cycles.
- Port 2 (weight 2) gets 84% of its weighted share while port 0 floods partial
  writes and four-bit faults, against 90% (`top_fairness`). Its own trackers
  are full for most of the window. No correction job runs during the test,
  because the correction search is not built.
- The correction search, the initializer and the patrol scrubber are not built.
  `correct`, `init_range` and `scrub_region` complete with status UNSUPPORTED in
  every build, although the specification describes them in full. The
  maintenance source of the op table is tied off. The tests `top_keyload_scrub`,
  `top_search_stale`, `top_model_m5` and `top_model_m6` wait for these units,
  and the weight-2 search target is not measured.
- Coverage and formal targets are not set up yet.
- `make synth` stops at the flow's memory check, because four flop arrays of the
  op table are over 4,096 bits (the 256 x 34 line CAM and the 640 x 8 queue head,
  second and tail tables). The arbiter's synthesis was stopped after it reached
  343,000 generic gates. No full-design cell count or slack exists, and the
  gate-level test from unknown initial values has not been run.
- `make pnr` has routed `smie_faultq` only. The other units under 40,000 cells
  were not run.
- The deepest arbiter and op table stages measure 35 generic gate levels
  (Yosys, no ABC) against the 25 to 30 that one 2.5 ns stage allows, so they may
  miss 400 MHz after layout.
- The Murphi models keep one queue per source and slot and have not been run
  again since the queues were split by channel.
- A read's key use ends at its upstream R handshake, as the specification
  requires, so a master that holds RREADY low delays a key load or release of
  the slots it reads. Other slots are not delayed.
- Two planted faults are waived in `dv/mutants/mutants.tsv` (M27, whose
  equivalence proof did not finish, and M30, whose inverted bit cancels), and
  four are proved equivalent with eqy (`dv/mutants/eqy/run.sh <row>`).
- The fakeregfile macros do not define a read of the address written in the
  same cycle. The RAM wrappers' behavioural models return the old word, and no
  unit relies on it, but the macros' behaviour has not been confirmed.
- `make ci` takes about 15 minutes on 8 cores, against an aim of ten.
