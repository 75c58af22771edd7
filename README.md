# Gongola-SUL

Gongola-SUL is a memory-semantic link controller for a 64-accelerator training
pod. It sits between an accelerator's 1024-bit AXI NoC and a 409.6 Gb/s PCS,
so that plain loads, stores and atomics reach a peer's HBM with latencies a
compiler can treat as constants. It is written in Verilog-2005, with
assertions in bound SystemVerilog checkers, and tested with cocotb on
Verilator.

```
 s_axi ──> gsl_axi_tx ───wr, rd────────┐
 m_axi <── gsl_rx_exec ──responses─────┤
           └ gsl_atomic                ├──> gsl_xfr_tx ──flit──> gsl_link_tx ──> pcs_tx
 tb_*  <── gsl_time <─TSYNC─> gsl_mgmt ┤       ^ credits               ^ ack, NAK,
 coh_* <─> gsl_coh ────────────────────┘       │                       │ credit unit
                                          gsl_credit ──────────────────┤
                                               ^ grants, frees         │
 s_axi <── gsl_cpl <─────RSP, read rows─┐      │                       │
 m_axi <── gsl_rx_exec <──REQ, DAT──────┼── gsl_xfr_rx <──flit── gsl_link_rx <── pcs_rx
 gsl_mgmt <───────────────MGT───────────┤
 coh_* <── gsl_coh <──SNP, GO, SRSP─────┘      (gsl_coh in the coherent-attach build only)
 APB ──> gsl_csr ──> configuration of every unit
```

## Features

- 256-byte flits of 31 eight-byte units with CRC-32, go-back-N replay with
  12-bit sequence numbers and a 256-flit replay buffer.
- REQ, RSP, DAT and MGT channels each way with their own credits, and an SNP
  channel in the coherent-attach build. A credit bootstrap assigns the
  endpoint's agent ID, and later returns ride cumulative credit units.
- Fixed-latency slot calendar: a 256-byte write leaves AXI 14 cycles before
  its flit's first beat reaches the PCS, and a received request reaches the
  far AXI master 16 cycles after its flit's last beat.
- 512 outstanding tags with a 128 KiB read buffer, per-ID order, timeout and
  quarantine, and a flush with SLVERR on link loss.
- Completer with 128 read and 128 write slots, sized for a 200-cycle local
  memory at one request per flit time, and a 64-entry window table with read,
  write, atomic and non-coherent permissions.
- AXI5 atomics (AtomicStore and AtomicLoad with all eight operations,
  AtomicSwap, AtomicCompare, 32 and 64 bits) executed by `gsl_atomic` as an
  exclusive read-modify-write behind a 32-entry hazard table.
- A 64-bit nanosecond timebase with a 32-bit fraction. The endpoint corrects
  offset and rate from four-timestamp exchanges every 2^14 cycles, with the
  rate taken over 2^3 exchanges.
- Coherent-attach build: snoops, snoop responses and GOs on the coherence
  port, a 64-entry transmit GO tracker with a parallel line compare, and
  delivery of each snoop only after the GOs unpacked before it.
- Link bring-up, capability exchange and reset-prepare; APB registers with
  error logs and counters (`include/gsl_regs.h`).

The interface is specified in `doc/interface.rst`, the unit contracts in
`doc/design.rst`, the testbenches in `doc/verification.rst` and the review
findings in `doc/design_review.rst`.

## Builds

| parameter | full size | layout size |
|---|---|---|
| `LAYOUT` | 0 | 1 |
| tags | 512 | 64 |
| replay buffer | 256 flits | 32 flits |
| REQ, RSP, DAT ingress | 256 each | 32 each |
| completer read and write slots | 128 each | 64 each |
| window table | 64 | 16 |
| atomic hazard table | 32 | 8 |
| GO tracker, SNP ingress (coherent build) | 64, 64 | 16, 16 |
| transmit snoop pool (coherent build) | 8 | 4 |

`COHERENT=0` is the memory build and `COHERENT=1` the coherent-attach build.
File lists are `rtl/gsl_mem.f` and `rtl/gsl_coh.f`.

## Running

The test command is `make ci`, which runs these targets:

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds and on the layout size |
| `make test` | the cocotb unit and top-level tests under pytest, with the bound checkers and cover points compiled in and Verilator line and user coverage on, and one start-from-X case in Icarus Verilog (`dv/gates/test_from_x.py`) |
| `make elab` | Yosys reads both builds and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | the mutant rows of units whose own tests pass (`dv/mutants/mutants.tsv`) |
| `make coverage` | merges the coverage of the `make test` runs with `verilator_coverage`, checks 90% of lines and of branches in every unit and that every cover point was hit |
| `make formal` | the SymbiYosys proofs under `dv/formal` at small sizes; each must end in PASS |

These run outside `make ci`:

| target | what it runs |
|---|---|
| `make perf` | the full-size rate cases of `test_perf.py` at seeds 73 to 79, the rate cases of `test_completer.py` at every seed, the 150-cycle write rate with replay buffer figures (`make test` runs seed 71 and the 200-cycle case), and repeats of `make test` cases at another size, seed, delay or ppm sign: `test_time.py::test_sync_agreement` at 1,000 cycles and at 5,000 cycles with the endpoint 100 ppm fast, `test_tsync.py::test_agreement[1000--100-12]`, `test_packing.py::test_completions_full` and `test_backpressure_and_reset_full`, and `test_top.py::test_random_traffic[2]` |
| `make synth` | Yosys and OpenSTA on both builds at full size, ASAP7 slow corner, 2.5 ns (`LAYOUT=1` for the layout size) |
| `make pnr` | the OpenROAD flow on every block of `gsl_top` at the layout size, both corners, from the netlists and port budgets of `make synth LAYOUT=1`, which it runs first when they are missing or stale (`PNR_UNITS` picks blocks) |
| `make gates` | synthesizes both builds at the layout size, then in Icarus checks that the whole memory-build netlist leaves reset from X with every control output known, runs one row per unit with that unit's netlist in instance A of the pair, and a top row with the whole memory-build netlist in instance A (Gate level) |
| `make soak` | random epochs of mixed traffic, atomic races, link faults, link resets, `rst`, timeouts and tag exhaustion on the pair in both builds, with wire delays and link timers drawn per epoch and a register audit after each, one run per seed in `SOAK_SEEDS`, and the switch bench's compare-and-swap race at the same seeds |
| `make model` | the Murphi models with rumur |
| `make mutant-proofs` | SymbiYosys equivalence proofs of the mutant rows that no test can kill |

`make mutants` runs 30 of the 35 rows of the mutant table, deliberate test
bugs applied to a copy of `rtl/`. It leaves out the four rows that
`make mutant-proofs` shows equivalent and the waived m04, listed under known
issues. `.ci/run` installs what these need and runs `make ci`. Tests use
`build/` unless `GSL_BUILD` names another folder. A mutant row starts from a
copy of the matching build in `build/` and compiles only the C++ that its
fault changes, so `make mutants` is quickest right after `make test`.
`make ci` runs `make lint` and `make elab` at a lower priority beside
`make test`, then `make mutants` beside `make coverage`, and `make formal`
last and alone. `make test` hands the longest cases out first, from the
measured case times in `dv/durations.tsv` (written by
`dv/common/durations.py` from a run's `build/pytest.xml`). Most short
top-level cases run in groups, one simulation for the cases of one section
of a test file, each case with its own seed and its own `rst`.

The CI limit is 120 minutes, and `make ci` is held to 90 minutes on a
two-core machine. On eight cores, `.ci/run` on a clean clone with an empty
`HOME` passed in 20 minutes (about 1,215 s) on the current tests, with the
machine otherwise idle: `make test` 12.6 minutes (277 passed, 38 skipped, 2
strict expected failures), `make mutants` 30 rows run, all killed, and
`make formal` 34 proofs, all passing, the longest 254 s. The skipped cases
are the rate seeds and the repeats of `make perf`, the `make soak` cases and
one long time-sync case. The current tests have not been run on two cores.
An earlier two-core run, of tests that took more CPU time per case but
lacked the poisoned-handshake cases and the longer management and replay
proofs, passed in 58 minutes.

## Measured results

| figure | target | measured | by |
|---|---|---|---|
| `s_axi` handshake to first flit beat on `pcs_tx` | exactly 14 cycles | 14 for every piece | `make test` (`dv/top`) |
| last beat on `pcs_rx` to `m_axi` AW or AR valid | exactly 16 cycles | 16 for every request with nothing ahead | `make test` (`dv/top`) |
| NAK-carrying flit to first replayed beat | exactly `T_REPLAY` = 24 | 24 for every NAK | `make test` (`dv/link`, `dv/top`) |
| first beat of the last replayed flit to the first new flit, `k` flits replayed, requests waiting | exactly `max(2, 13 - 2k)` cycles | 2 after each of six replays of 12 to 22 flits, 9 after each of eight replays of two | `make test` (`test_rules_link.py::test_receiver`, cases `replay_followed_without_gap` and `replay_gap_two_flits`) |
| freed credit to credit unit on `pcs_tx`, full load | at most 32 cycles | at most 25 | `make test` (`dv/link`, `dv/top`) |
| sustained 256-byte writes, 1 in 10,000 flits corrupted, 150-cycle delay each way | 90% of flit bandwidth | 91.0% | `make test` (`test_top.py::test_throughput`) |
| the same at 200 cycles each way, the replay buffer's 1 us loop | 90% of flit bandwidth | 90.6%, at most 214 of 256 replay flits unacknowledged | `make test` (`test_perf.py::test_link_writes[200]`) |
| two timebases after three exchanges, delays 100 to 5,000 cycles, clocks 100 ppm apart | within one cycle | at most 0.558 cycle (1.396 ns), at 5,000 cycles with the endpoint 100 ppm slow; 0.550 to 0.552 in the `make perf` cases | `make test` (`test_time.py::test_sync_agreement` at 100 cycles, both signs, and at 5,000 cycles), `make perf` (1,000 cycles, both signs, and 5,000 cycles with the endpoint fast) |
| the same, numerical model over delays, phases and both ppm signs | within one cycle | at most 0.665 cycle | `make test` (`dv/model/test_timemodel.py`) |
| two-way 256-byte remote writes at full size, 200-cycle local memory | 90% of flit bandwidth | 90.8% at each completer, every seed | `make test` (seed 71), `make perf` (73 to 79) (`test_perf.py::test_completer_writes_remote`) |
| two-way 256-byte remote reads at full size, 200-cycle local memory | 90% of flit bandwidth | 90.7% at each completer, every seed | `make test` (seed 71), `make perf` (73 to 79) (`test_perf.py::test_completer_reads_remote`) |
| the same with 2% coherent-flagged requests that complete locally | 90% of flit bandwidth | writes 89.8% to 90.3%, reads 89.97% to 91.1% (per seed in `doc/verification.rst`) | `make test` (seed 71), `make perf` (73 to 79) (`test_perf.py::test_completer_writes`, `test_completer_reads`) |
| `coh_go_tx` or `coh_srsp_tx` handshake to first flit beat, idle link and flits back to back under writes | exactly 17 cycles | 17 for every message | `make test` (`test_coh.py::test_coh_latency`, `test_rules_coh.py::test_coh_latency_under_writes`) |
| `coh_snp_tx` handshake to first flit beat, as above | exactly 18 cycles | 18 for every snoop | `make test` (`test_coh.py::test_coh_latency`, `test_rules_coh.py::test_coh_latency_under_writes`) |
| last beat on `pcs_rx` to `coh_*_rx_valid` | exactly 10 cycles | 10 for every message | `make test` (`test_coh.py::test_coh_latency`) |
| line and branch coverage per unit | 90% each | 100% of lines and branches in every unit but `gsl_mgmt` (branches 96.9%); 16 exclusion rows in `dv/coverage/exclusions.tsv`, each with its reason | `make coverage` |
| cover points of the test plan | every point hit | 176 of 176 (47 cover properties and the bins of two covergroups in `rtl/sva/gsl_*_cov.sv`) | `make coverage` |
| formal proofs | every proof PASS | 34 of 34 (table in `doc/verification.rst`, Formal proofs) | `make formal` |
| random soak of the pair with the register audit and per-piece response checks, 6 epochs a seed | no failure | memory build seeds 14 to 23 passed (868,244 cycles of side A), coherent build seeds 7 to 16 passed (1,231,099 cycles); `cas_race` not run at these seeds. Before these checks, memory build seeds 2 to 13 and coherent build seeds 2 to 6 passed. Memory build seeds 24 and 25 at 3 epochs passed with `NAK_TIMER` also written under traffic | `make soak SOAK_EPOCHS=6` (`test_soak` cases) |
| worst setup slack, full size, slow corner, before placement, 20% of the period outside every port of `gsl_top` and `rst` timed | at least 0 | 113.1 ps (memory build), 40.0 ps (coherent build), both in `gsl_rx_exec` at the `gsl_atomic` state on the path from `s_axi_wstrb`; no failing endpoint. Measured before the row datapaths of `gsl_xfr_tx` and `gsl_xfr_rx` were split into lane halves, not run since | `make synth` |
| worst setup slack, layout size, as above | at least 0 | 259.8 ps (memory build, in `gsl_axi_tx`), 132.0 ps (coherent build, in `gsl_rx_exec`); no failing endpoint | `make synth LAYOUT=1` |
| cells at full size | | 615,245 (memory build), 681,635 (coherent build) | `make synth` |
| cells per unit at the layout size | about 60,000 at most, to lay out | all but `gsl_xfr_rx` (122,262), `gsl_xfr_tx` (82,326) and `gsl_rx_exec` (73,442), which are laid out as blocks of at most 43,039; 464,021 in all (memory build) | `make synth LAYOUT=1` |
| pair at the layout size, both instances RTL in Icarus from X with `rst` held, one 256-byte remote write each way | every B returns with the model's status, no control output unknown | passes (17 s with the Icarus build reused, 64 s with its build) | `make test` (`dv/gates/test_from_x.py`) |
| netlist of `gsl_top` at the layout size, memory build, from X with `rst` held | every control output known after reset | all 24 control outputs known at every edge for 32 cycles after 16 cycles of `rst` (Icarus), on the RTL before the row datapaths were split (Gate level); not run since | `make gates` |
| each unit's netlist alone in instance A of the pair, from X | row test passes, unit control outputs known after reset | 12 of 12 rows passed, five with routed netlists (Gate level), on the RTL before the row datapaths were split; not run since | `make gates` |
| whole netlist of `gsl_top` at the layout size, memory build, in instance A of the pair from X, B in RTL | `short_traffic` passes, control outputs known after reset | passes in 3,460 cycles with all 98 watched outputs known (23 of `gsl_top`, 75 of its units), 9.8 minutes, on the RTL before the row datapaths were split (Gate level); not run since | `make gates GATES_ROWS="u_time u_coh top"` |

## Coverage

Line and branch coverage per unit, from `make coverage` in `make ci` on a
clean clone. The target is 90% of each, and a figure without a percentage is
100%. The exclusions and how lines and branches are counted are in
`doc/verification.rst` (Coverage).

| unit | lines | branches |
|---|---|---|
| `gsl_time` | 272/272 | 116/116 |
| `gsl_csr` | 213/213 | 120/120 |
| `gsl_mgmt` | 218/218 | 95/98 (96.9%) |
| `gsl_credit` | 66/66 | 23/23 |
| `gsl_link_tx` | 197/197 | 98/98 |
| `gsl_link_rx` | 96/96 | 40/40 |
| `gsl_crc32` | 5/5 | 4/4 |
| `gsl_xfr_tx` | 428/428 | 181/181 |
| `gsl_xfr_rx` | 522/522 | 232/232 |
| `gsl_axi_tx` | 282/282 | 156/156 |
| `gsl_cpl` | 493/493 | 236/236 |
| `gsl_rx_exec` | 517/517 | 273/273 |
| `gsl_atomic` | 257/257 | 135/135 |
| `gsl_coh` | 201/201 | 87/87 |
| `gsl_ram_*` | 18/18 | 12/12 |

## Layout

`make pnr` lays out every block of `gsl_top` at the layout size (64 tags, a
32-flit replay buffer) with the stock OpenROAD flow on ASAP7 at 400 MHz, from
one config and SDC. It first runs `make synth LAYOUT=1` when that output is
missing or older than the RTL, and lays out each block from that synthesis's
netlist with its port budgets, the shares of the cycle that the whole-design
timing gives the block's ports. Eight units are laid out whole. The three
units above 60,000 cells are laid out unit by unit as blocks, each an
instance inside the unit (`u_xfr_tx.u_row0`) or the unit without such
instances: `gsl_xfr_tx` as three blocks, `gsl_xfr_rx` as four and
`gsl_rx_exec` as three (design notes, Area). `u_coh` comes from the coherent
build. The target is every net routed, no router DRC violation and no
negative setup or hold slack at the slow (WC) and fast (BC) corners, and
`make pnr` fails when any block misses it.

| block | cells | area (um2) | WC setup / hold (ps) | BC setup / hold (ps) | DRC | routed | result |
|---|---|---|---|---|---|---|---|
| `u_credit` | 2,548 | 325 | 28.1 / 16.8 | 177.8 / 17.3 | 0 | yes | pass |
| `u_mgmt` | 2,857 | 481 | 67.5 / 10.3 | 167.9 / 15.4 | 0 | yes | pass |
| `u_csr` | 6,411 | 950 | 324.8 / 15.3 | 393.0 / 19.2 | 0 | yes | pass |
| `u_time` | 10,460 | 1,605 | 293.5 / 7.0 | 465.7 / 14.6 | 0 | yes | pass |
| `u_rx_exec.u_win` | 11,117 | 1,656 | 244.6 / 44.7 | 522.4 / 30.0 | 0 | yes | pass |
| `u_coh` (coherent build) | 15,142 | 2,215 | 69.9 / 13.7 | 174.7 / 6.6 | 0 | yes | pass |
| `u_rx_exec.u_atomic` | | | | | | | FAIL: after the clock tree, 3 endpoints at the atomic state miss setup by up to 18.4 ps at WC on the path from `slot_release` (hold met, 5.6 ps), and global routing ended with congestion (GRT-0116) |
| `u_xfr_tx.u_row0` | | | | | | | not finished: global routing without overflow and 4.7 ps of setup slack after its repair; detailed routing left 18,124 violations after its first pass and was stopped for time in the second, 74 minutes in |
| `u_xfr_rx.u_msg.u_row0` | | | | | | | not finished: global routing without overflow and 0.2 ps of setup slack after its repair; detailed routing left 10,660 violations after its first pass and was stopped for time in the second, 74 minutes in |
| `u_xfr_tx.u_row1`, `u_xfr_rx.u_msg.u_row1`, `u_xfr_rx.u_msg`, `u_xfr_rx`, `u_xfr_tx`, `u_link_rx`, `u_link_tx`, `u_axi_tx`, `u_rx_exec`, `u_cpl` | | | | | | | not run on the current RTL and flow |

The rows were measured by one run of `make pnr` with the blocks listed in
`PNR_UNITS` smallest first, `PNR_JOBS=4` and two cores each, on eight cores,
at the RTL and flow of commit 73d0967, with the netlists and budgets of a
`make synth LAYOUT=1` of the same RTL. The run was stopped 2 h 25 min after
it started, with the two row blocks in detailed routing. A passing block
took 8 to 55 minutes and at most 5.4 GB.

## Gate level

`make gates` runs one row per unit in Icarus at the layout size, outside
`make ci`. A row puts the netlist of one unit in place of its RTL in
instance A of the pair and keeps the rest of A, and all of B, in RTL. The
netlist is the unit's routed `6_final.v` where a layout folder
(`GATES_LAYOUT`, `build/pnr` by default) has one for the whole unit, and
otherwise its `make synth LAYOUT=1` netlist. The three units that
`make pnr` splits into blocks go in whole, from synthesis. Cells are the
PDK's `verilog/stdcell` models and macros the RAM models of `dv/ram`.

The top row puts the whole memory-build netlist of `make synth LAYOUT=1`
(the eleven unit netlists and the glue of `gsl_top`) in instance A, with B
in RTL, and runs `short_traffic`. Its control outputs are the 23 that the
pair's own monitor checks on `gsl_top` and the 75 of the units inside the
netlist, so that the first unknown one names its unit.

The netlist's flip-flops and macros start at X and are clocked with `rst`
held from the first edge, while the unknown registers of the RTL are set at
random, as Verilator does. A row passes only if its tests pass and no
control output of the unit (valid, ready, error, interrupt and handshake
strobe outputs, listed in the design notes, Gate level) is X or Z at any
edge after `rst` falls.

The tests reuse the pair environment and its scoreboard:

- `short_traffic`: bring-up, then from each side three writes, four reads
  and three atomics, one at a time, checked against the model.
- `sync_exchange` (`u_time`): six time-sync exchanges at a 100-cycle path
  delay with clocks 100 ppm apart, the timebases compared from the third.
- `register_fields` (`u_csr`): reset values and every field of every
  register against the register model.
- `coh_traffic` (`u_coh`, coherent build): GOs, snoops and a snoop response
  both ways to one line, then the requests of `short_traffic`.

Cycles are counted on side A's clock after `rst` falls. Run time is the
whole row with its Icarus build, three rows at a time. The rows and the
reset check ran on the RTL of commit 31ac939, before the row datapaths of
`gsl_xfr_tx` and `gsl_xfr_rx` were split into lane halves, and have not been
run since. They were measured by two runs of `make gates` with
`GATES_SYNTH` set to the `make synth LAYOUT=1` output of that commit and
`GATES_LAYOUT` to the `make pnr` folder of an earlier layout of the same
RTL, at commit 5104aad, so the five units laid out whole there went in
routed: `GATES_ROWS` with the ten rows other than `u_time`, `u_coh` and
`top` first, then those three. Neither those netlists nor those layouts are
the ones of the tables in Measured results and Layout. Each run's reset
check of the whole memory-build netlist passed, with all 24 control outputs
known at every edge for 32 cycles after 16 cycles of `rst`. Cells are
counted without tap, filler and decap cells.

| unit | netlist | tests | cycles | result | minutes | by |
|---|---|---|---|---|---|---|
| `gsl_axi_tx` (`u_axi_tx`) | synthesis, 34,975 cells with 9 macros | `short_traffic` | 3,460 | pass | 0.8 | `make gates` |
| `gsl_cpl` (`u_cpl`) | synthesis, 59,052 cells with 19 macros | `short_traffic` | 3,460 | pass | 1.6 | `make gates` |
| `gsl_rx_exec` with `gsl_atomic` (`u_rx_exec`) | synthesis, 73,451 cells with 74 macros | `short_traffic` | 3,460 | pass | 1.6 | `make gates` |
| `gsl_xfr_tx` (`u_xfr_tx`) | synthesis, 82,159 cells with 31 macros | `short_traffic` | 3,460 | pass | 1.6 | `make gates` |
| `gsl_xfr_rx` (`u_xfr_rx`) | synthesis, 122,528 cells with 25 macros | `short_traffic` | 3,460 | pass | 1.9 | `make gates` |
| `gsl_credit` (`u_credit`) | routed, 3,199 cells | `short_traffic` | 3,460 | pass | 0.4 | `make gates` |
| `gsl_link_tx` (`u_link_tx`) | synthesis, 40,447 cells with 8 macros | `short_traffic` | 3,460 | pass | 0.8 | `make gates` |
| `gsl_link_rx` (`u_link_rx`) | synthesis, 29,790 cells | `short_traffic` | 3,460 | pass | 0.8 | `make gates` |
| `gsl_mgmt` (`u_mgmt`) | routed, 4,404 cells | `short_traffic` | 3,460 | pass | 0.5 | `make gates` |
| `gsl_time` (`u_time`) | routed, 11,977 cells | `short_traffic`, `sync_exchange` | 3,460, 12,466 | pass | 1.8 | `make gates` |
| `gsl_csr` (`u_csr`) | routed, 7,950 cells | `short_traffic`, `register_fields` | 3,460, 9,043 | pass | 0.8 | `make gates` |
| `gsl_coh` (`u_coh`, coherent build) | routed, 15,143 cells | `coh_traffic` | 3,508 | pass | 1.4 | `make gates` |
| `gsl_top`, whole (`top`) | synthesis, 464,114 cells with 166 macros | `short_traffic` | 3,460 | pass | 9.8 | `make gates` |

## Known issues

Targets missed and checks not yet in place:

- Locally completed requests. With the testbench's default mix, in which 2%
  of requests are coherent-flagged and complete locally in the memory build,
  two-way 256-byte throughput falls just under 90% on one side at some seeds:
  `test_perf.py` `test_completer_reads[71]` and
  `test_completer_writes[71, 75, 77]`, and `test_completer.py`
  `test_write_rate[71, 77, 79]` (89.8% to 89.98%, strict expected failures;
  `make test` runs seed 71 of the `test_perf.py` cases, and `make perf` the
  others and every seed of `test_completer.py`). Each locally
  completed request takes the `s_axi` slot of one flit, and this cannot be
  removed while the write latency stays exactly 14 cycles. A local write's W
  beats lie between two remote pieces, W takes one beat per cycle, and a
  remote piece's last beat is taken only in its grant cycle (design notes,
  Requester). A local read would need its AR taken in the cycle it arrives,
  which adds a path from the AR inputs through the calendar to `ARREADY`.
  With remote requests only, both directions reach 90.7% (reads) and 90.8%
  (writes) at every seed, against a format limit near 90.8%.
- Area. At the layout size three units are above the 60,000 cells a single
  layout takes on these machines: `gsl_xfr_rx` 122,262, `gsl_xfr_tx` 82,326
  and `gsl_rx_exec` 73,442 (`make synth LAYOUT=1`, memory build). `make pnr`
  lays them out as ten blocks of 11,095 to 43,039 cells (design notes,
  Area).
- Register files from 513 to about 1,100 bits take more area as macros with
  their halo than as flops, and the packer's four-entry image file uses 31
  `fakeregfile_64x64` of which 4 words each are used. Both trade area for a
  cell count that can be laid out.
- `make pnr` does not pass, a miss of the layout target (Layout above).
  Six blocks pass on the current RTL and flow. `u_rx_exec.u_atomic` fails:
  after the clock tree its state misses setup by 18.4 ps at WC on the path
  from `slot_release`, and global routing ends with congestion. The two row
  blocks that were run reached detailed routing with their timing met and
  did not finish it in 74 minutes on two cores (10,660 and 18,124
  violations after the first pass, up to 10 GB each), and ten blocks were
  not run on the current RTL and flow: `u_xfr_tx.u_row1`,
  `u_xfr_rx.u_msg.u_row1`, `u_xfr_rx.u_msg`, `u_xfr_rx`, `u_xfr_tx`,
  `u_link_rx`, `u_link_tx`, `u_axi_tx`, `u_rx_exec` and `u_cpl`, the last
  never. Detailed routing on ASAP7 takes about 11 minutes per pass for
  24,000 cells on four threads here, so a whole `make pnr` needs several
  hours on eight cores. The path from `slot_release` into `gsl_atomic` is
  the tail of the longest path of the design (next bullet but three), and
  no RTL change to it has been made.
- The port budgets of `make pnr` take each delay from the clock at a
  register of the unit, so the neighbouring unit is assumed to have the same
  clock insertion delay. The units' trees differ (at WC 101 to 111 ps in
  `u_credit`, 131 to 149 ps in `u_mgmt`), so the chip's clock tree has to
  balance them to within the 20 ps hold budget.
- Gate-level runs are in Icarus, because Verilator had not finished
  building a netlist pair after 78 minutes. Only one unit at a time is a
  netlist, and the RTL around it starts from random values. The reset check
  of the whole netlist looks at the outputs after `rst` falls, not while it
  is held.
- `make synth` times before placement with no wire load. With 20% of the
  period outside every port of `gsl_top`, `rst` among them, the latest
  `make synth LAYOUT=1` (RTL of commit 73d0967) leaves least slacks of
  259.8 ps (memory build) and 132.0 ps (coherent build). The longest path
  runs from `s_axi_wstrb` through the row-full decision of `gsl_axi_tx`, the
  calendar of `gsl_xfr_tx` and `gsl_rx_exec` to the `gsl_atomic` state, so
  it crosses four blocks, and no layout has placed them together. The full
  size has not been synthesized since the row datapaths were split into
  lane halves; the full-size figures of Measured results are from the RTL
  before that split.
- Synthesis does not give the same netlist twice. Two runs of
  `make synth LAYOUT=1` whose RTL differed only in `gsl_credit` gave
  `gsl_xfr_tx` 82,264 and 82,158 cells and moved the least slack of
  `gsl_rx_exec` from 143.0 ps to 230.8 ps (memory build), and the port
  budgets of unchanged units by up to 335 ps (an output of `u_csr`). Each
  layout in the table names the run whose budgets it used.
- Each unit is synthesized alone with no port delays, so ABC maps late port
  logic for area. The row-full AND of `gsl_axi_tx_stage` is kept in four
  groups so that it is not chained; no other path has such a guard.
- The port budgets give each side of a boundary a share of the slack in
  proportion to its own delay plus an allowance of 200 ps (design notes,
  Constraints). The allowance takes slack from the side with more logic. It
  was set from the layouts of `gsl_atomic`, not from a study of every
  boundary, and the blocks laid out before it are not comparable.
- Bounded order proofs, a target missed (`make formal`, depths and reasons
  in `doc/verification.rst`). The formal target asks for per-ID order of
  `gsl_cpl` proved unbounded, or bounded at a depth that passes the longest
  path to the state that matters. Two inductions of `write_order` were
  stopped undecided (after 18 and 41 minutes), and the best bounded depths,
  11 and 12 cycles, do not reach a quarantined tag coming back (step 17).
  On the whole `gsl_cpl` (4 tags) the tag rule
  (`tag_use`) and the link-reset flush (`flush`) are proved unbounded by
  k-induction, but per-ID order is still bounded: `read_order` at 12 cycles
  passes a four-tag flush (first reached at step 11), `write_order` at 11
  cycles stops one step short of it, and neither reaches a quarantined tag
  coming back (step 17). Invariants for a write-order induction are in the
  harness (`CHECK=1`, `INDUCT=1`, and `TAG_USE_ASSUMED` to take the
  invariants that `tag_use` proves as assumptions). Split into one query per
  assertion, its one-step induction proves all but two assertions within
  45 s each, but as one proof its induction step was stopped undecided
  after 41 minutes, so it is not in `make formal`.
  A read-order induction would also need invariants on the
  piece queue and the read data slots, which are not written. `tag_use` and
  `flush` are the longest proofs of `make formal` (about 5 minutes each on a
  loaded machine). The beat counts of flushed pieces are proved unbounded on
  `gsl_cpl_rdata`. The window rule on the whole `gsl_rx_exec` is bounded at
  20 cycles with no R or B and `link_rst` low, and at 18 cycles with R, B
  and `link_rst` free.
- The `gsl_cpl` proofs assume no remote piece in the cycle of a link reset.
  With `RESET_QUAR` at 0, which the specification does not allow, such a
  piece could have its tag returned to the free list by the sweep one cycle
  before it is registered as outstanding. `gsl_axi_tx` offers no piece in
  that cycle, which its bound checker asserts in simulation but no proof
  covers.
- What the proofs leave out. The link proofs use a stand-in for the CRC-32
  (tested against zlib in simulation), and the channel in the delivery and
  receiver restart proofs flips only check-field bits (header flips are
  covered by `rx_fields`). The receiver restart proof takes the link from
  DOWN straight to ACTIVE once the old link's beats have left the channel,
  in place of the bring-up and `LINK_HOLD`. The specification gives no cycle
  count from a link reset's cause to the reset; the design notes and the
  `gsl_mgmt` proof state one cycle. The credit return proof replaces the
  transmitter with free inputs that send a credit-unit header within 29
  cycles of a count changing while the link is up, not replaying and owing
  no init flit. The `credit_cadence` proof shows, with a replay buffer of 8
  flits and the replay timer, init echoes and the packer's empty slot left
  free, that `gsl_link_tx` keeps that cadence and puts each such header on
  `pcs_tx` three cycles later, so the two proofs compose. The return bound
  is still not claimed while the link is down, or for a count that waits
  across a replay or an owed init flit. "Nothing before the first grant" is
  proved as credits staying zero until it.
- Test run time. These costs were found while cutting the CPU time of
  `make ci` and are not removed:
  - A mutant row that names a whole test file rebuilds its model for every
    case after the first, because the copied build's time stamps do not
    hold, so the rows name single cases.
  - The runner makes every net public in the unit benches, which costs
    about 15% of each unit build.
  - Per cycle, the reference model writes memory one byte at a time, the
    exclusive-access RAM model writes about ten signals, and the switch
    bench polls each outstanding request every four cycles.
  - In the coherent build Verilator folds the loop behind `a_snoop_after_go`
    into the property and copies the GO and pool tables at every
    evaluation. The other checkers keep queue reads out of their properties,
    which relies on how Verilator 5.052 folds procedural outputs.
  - The four coherent register cases of `test_regs.py` and
    `test_coverage.py` build `tb_pair` with `COHERENT=1`, the same RTL
    configuration as the coherent pair testbench, at about three CPU minutes.
  - The cocotb runner selects a case by the end of its name, so in a group a
    case whose name ends with another's would run as well (none does). A
    group fails when a named case did not run, not when an extra one did.
- Coverage. Three branch arms of `gsl_mgmt` are never taken: a capability answer for index 0 or 1 marked empty, which only a peer other than `gsl_top` sends, and the DOWN hold count saturating, which needs `LINK_HOLD` at 0xFFFF and 65,535 cycles in DOWN. Coverage about doubles the compile time of each
  test build.
- Cover points. A GRANT in a continuation slot cannot happen (GRANT is sent
  only in BOOT, where no row messages exist), and the MGT credit at zero
  while the other channels flow was never reached, so neither is written.
  The read buffer counts as full when the tag pool is empty and every row is
  held by a read, because rows draining to `s_axi` keep their tags.
- `dv/time/test_tsync.py::test_agreement[5000-100-14]` is skipped in
  `make ci` because it is long, about 13 minutes alone by its skip note (run it with `GSL_LONG=1`);
  the 5,000-cycle agreement itself runs in `test_time.py`.
- Mutant m04 is waived, one of the two waivers the project allows. The state
  in which it would drop a staged row is proved unreachable by `make formal`
  (`dv/formal/axi_tx/row_write*.sby`). Elsewhere it only delays a W
  handshake, which the specification leaves free, so no test can kill it.
- m08, m10, m25 and m27 are shown equivalent by `make mutant-proofs`, a
  SymbiYosys proof (ABC `pdr`) of a Yosys miter started from reset, not by
  the eqy front end, whose partitions take matched registers as free inputs
  and cannot use the reset state. It takes about 14 minutes, so it runs
  outside `make ci`.

Weaknesses:

- The 128 completer slots of each kind cover about 230 cycles of local
  memory latency at one request per flit time. Beyond that the slots bound
  the remote request rate.
- Atomics wait for every earlier completer write to return B, not only
  writes to their own row. Reads and writes issue in arrival order, so a
  request held by the hazard table also holds later requests to other rows.
- An atomic has no retry limit on exclusive failures, so a local agent that
  keeps writing the address can starve it until its tag times out. On a slave
  without exclusive support, atomics are atomic only among link requests.
  That path is tested in `dv/atomic` and, at the top level, only by
  `test_rules_xact.py::test_requester` (case `address_edges`, seven atomics, no contention).
- A snoop waiting for a GO lets snoops to other lines pass only while the
  transmit snoop pool (8 entries, 4 at the layout size) has room.
- A GO or snoop response at the head of RSP ingress holds back the
  completions behind it until the local agent takes it, so an agent that
  stalls `coh_go_rx` or `coh_srsp_rx` also stalls its remote reads and writes.
- `CNT_COH_DROP` does not count coherence messages already granted in the
  calendar or on the wire at a link reset. The specification names only
  snoops in SNP ingress among the dropped ones, while the design also counts
  those in the `coh_snp_rx` output stage; the tests accept either.
- `CNT_GO_TX` counts GOs granted in the calendar, which a link reset can
  lose before the wire, so no test compares it across a link reset taken
  under GO load.
- The coherence model's base class restarts the receiver's GO count at the
  peer's link reset; only `test_coh_mixed.py` uses the variant that restarts
  it at the receiver's own reset.
- The GO-order Murphi model leaves out the transmit snoop pool, the
  coherence bundles and the receive output stages.
- The time-sync stamps rely on the fixed latency from the last `pcs_rx` beat
  to the MGT queue and on the 4-cycle handover of `gsl_link_tx`. A write to
  `TB_INCR_NS` or `TB_INCR_FRAC` next to a stamp spoils that exchange.
- At 100 cycles of delay the layout size's replay buffer limits the traffic
  test during sync to 0.10 writes per cycle each way. Load near line rate
  during sync runs only at 8 cycles of delay.
- A replay of k flits, k below 6, leaves `pcs_tx` without a protocol flit
  for 11 - 2k cycles before new flits resume (specification, Replay; `test_link.py`).
- A completer response can still be sent up to `EXEC_OPS` cycles after its
  age passes `RESP_LIFETIME` x 256, as the specification states. With
  `RESP_LIFETIME` = 0, which the specification does not cover, a slot
  allocated in the cycle its stamp is read ahead by the sweep is swept one
  round later.
- A WRAP read whose wrap boundary lies inside one row costs two pieces, two
  tags and two reads of that row.
- `gsl_rx_exec.v` and `gsl_cpl.v` hold about 790 and 650 lines of logic after their port lists, past the split guide.
- `test_time.py::test_tsync_nak_scheduled` aims a NAK at a side whose
  time-sync flit is already in the calendar, at 16 cycles of wire delay,
  below the 100 to 5,000 cycles of the agreement target, because at 100
  cycles the writing side's flits come in bursts and none can be corrupted at
  the aimed time. A request's `t1` is checked there only in the case that
  sets the NAK bit without corrupting a flit.
- `test_time.py::test_tsync_crc_replay` checks that replayed time-sync
  messages are ignored only through the counters.
- Only `make soak` puts `pcs_rx_err` on beat 1 of a flit (the other tests
  put it on beat 0), replays of 3 to 11 flits are never produced by the
  top-level stimulus of `make test`, counters are
  never taken to their 2^32 wrap, and `CNT_CREDIT_STALL` is checked only as
  counting, not exactly.
- The specification leaves open, and no test decides: which wins when a W1C
  or write-to-clear lands in the cycle the same error or count is recorded,
  `RETRY_LIMIT` at 0, `CTRL.LINK_RESET` written in `DOWN`, whether init
  flits count in `CNT_FLIT_TX`, the ack latency, and the rounding of a
  negative `TSYNC_OFFSET`.
- Other registers of `gsl_axi_tx` have no reset and keep their old value
  in their next-state logic (`beat_addr_reg`, `beat_next_reg`,
  `piece_addr_reg`, and `split_left_reg` and `split_addr_reg` of the read
  splitter), so another synthesis could show the same gate-level X
  pessimism there. They were known in the run of the row.
- `coh_snp_tx_ready` is held low while a GO to the same line is valid on
  `coh_go_tx`, a combinational path from the GO port's valid and 48-bit line
  address to the snoop port's ready. It keeps a snoop from being taken in the
  cycle of an earlier GO to its line, because the two ports now take
  handshakes in different cycles of the flit stream. In the `make pnr` run
  of `u_coh`, timed with OpenROAD's `find_timing_paths` on its placement and
  global routing databases, it is the unit's worst setup path after placement, with 824.0 ps
  of slack at WC and 1,184.3 ps at BC (805.7 ps and 1,172.9 ps after global
  routing), from a line bit of `coh_go_tx`. The claim paths between
  `gsl_coh_tx` and the transmit calendar have 1,176.3 ps at WC
  (`xt_cm_go_slot` to `cm_claim_go`).
- The time bench's step check is not modular, so a forced negative offset
  that takes the timebase below zero is reported as a 2^64 ns step.
- The switch model does not answer time-sync requests and does not check
  the endpoint's init echo count. At a link reset of a port it drops that
  port's messages still queued toward other ports rather than forwarding
  them. Its credits are per link and channel, so a source whose credits are
  held by requests for a blocked destination reaches no other destination
  until they drain. The specification does not promise more, and no test
  requires it.
- The pair environment ignores the credit unit of a flit that ends on
  `pcs_tx` in the cycle after a link reset or earlier, since such a flit was
  begun before the reset and carries the old counts.
- The packer never starts more than two REQ or two RSP headers in one flit,
  so the unpacker sees fuller flits only from the switch model
  (`test_packing.py::test_unpack_switch_mix`), and about 150 of the 254
  class combinations in one flit are never received.
- The receive DAT row stays in registers until written, which relies on
  `gsl_rx_exec` keeping `ex_dat_req` pulses at least two cycles apart; this
  is asserted, not designed around.
- cocotbext-axi leaves a channel paused when its pause generator is cleared
  in a paused cycle; the environment clears the pause itself.
- The Murphi models leave out parts of the protocol, listed in
  `doc/models.rst`.
- The error-path tests accept a range where the specification leaves one
  open: `CNT_RSP_DROP` after a completer's link loss counts 7 to 12 (requests
  that left REQ ingress but never reached `m_axi` may or may not count), the
  replay that reaches the retry limit may or may not reach the wire, and
  `FIRST_ERR` may hold TIMEOUT or QUARANTINE when the third timeout meets the
  threshold. How soon the link reset follows `pcs_link_up` falling is only
  logged (2 cycles seen).
- `test_coverage.py` writes the counters that other tests never clear, but
  they are already zero then, so it checks the write and read-back only.
- The `gsl_cpl` unit tests do not catch the removal of the tag-state recheck
  when a completion is applied; the flush proof does.
- `mgt_payload_count` does not check that an `RSTPREP_RSP` that answers no
  request is ignored, and `full_table_at_link_reset` accepts an atomic that
  runs after a link reset as well as one that does not.
- The pair environment's NAK check counts a flit whose first beat is on
  `pcs_tx` in the NAK's check cycle as not yet sent, and it flags a missing
  replay but never one that should not have happened. Only
  `nak_check_at_first_beat` checks both sides of that rule exactly.
- `tsync_requests_back_to_back` and `tsync_message_after_response` put the
  second time-sync message into a flit on the wire themselves and hide the
  MGT credit it frees, because the design never sends two in a row. They run
  at an 8-cycle wire delay, below the delays the agreement target is given
  for, so they do not check agreement.
- The poisoned-handshake cases take 33 to 48 s each, since every repeat
  comes after `T_MGT_RETRY`, 65,536 cycles.
- When both sides start reset-prepare and the flit that carries the last
  `RSTPREP_RSP` is corrupted, it is not replayed, because its sender has
  already taken its link reset. The peer then ends the handshake through its
  peer-reset cause and records a correctable `PEER_RESET`.
- `T_MGT_RETRY` is a constant, not a register, so an answer slower than
  65,536 cycles causes a repeat, which the peer answers again.
