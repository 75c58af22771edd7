# Gongola-SUL

Gongola-SUL is a memory-semantic link controller for a 64-accelerator training
pod. It sits between an accelerator's 1024-bit AXI NoC and a 409.6 Gb/s PCS,
so that plain loads, stores and atomics reach a peer's HBM with latencies a
compiler can treat as constants. It is written in Verilog-2005, with
assertions in bound SystemVerilog checkers, and tested with cocotb on
Verilator.

```
 s_axi ──> gsl_axi_tx ──reserve──> gsl_xfr_tx ──flit──> gsl_link_tx ──> pcs_tx
 s_axi <── gsl_cpl <───RSP, data── gsl_xfr_rx <──────── gsl_link_rx <── pcs_rx
 m_axi <── gsl_rx_exec <─REQ, DAT─┘   │  (ack, NAK, credit units)
            gsl_atomic                │
            └──responses──> gsl_xfr_tx│
 coh_*  <─> gsl_coh <──SNP, RSP───────┘   (coherent-attach build only)
 tb_*   <── gsl_time <──TSYNC── gsl_mgmt
 gsl_credit   gsl_csr (APB)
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
| atomic hazard table | 32 | 8 |
| GO tracker, SNP ingress (coherent build) | 64, 64 | 16, 16 |

`COHERENT=0` is the memory build and `COHERENT=1` the coherent-attach build.
File lists are `rtl/gsl_mem.f` and `rtl/gsl_coh.f`.

## Running

The test command is `make ci`, which runs these targets:

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds and on the layout size |
| `make test` | the cocotb unit and top-level tests under pytest, with the bound checkers compiled in |
| `make elab` | Yosys reads both builds and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | the mutant rows of units whose own tests pass (`dv/mutants/mutants.tsv`) |
| `make synth` | Yosys and OpenSTA on both builds at full size, ASAP7 slow corner, 2.5 ns (outside CI; `LAYOUT=1` for the layout size) |
| `make model` | the Murphi models with rumur (outside CI) |

`make mutants` runs 31 of the 36 rows of the mutant table, deliberate test
bugs applied to a copy of `rtl/`; the five it leaves out are listed under
known issues. `.ci/run` installs what these need and runs `make ci`. Tests use
`build/` unless `GSL_BUILD` names another folder. A mutant row starts from a
copy of the matching build in `build/` and compiles only the C++ that its
fault changes, so `make mutants` is quickest right after `make test`. On an
8-core machine shared with other jobs (load average about 54), `make test`
took 53 minutes with six workers (3,670 CPU-seconds, builds included).
`make mutants` took 13.5 minutes with four jobs, alongside the last part of
`make test`.

## Measured results

| figure | target | measured | by |
|---|---|---|---|
| `s_axi` handshake to first flit beat on `pcs_tx` | exactly 14 cycles | 14 for every piece | `make test` (`dv/top`) |
| last beat on `pcs_rx` to `m_axi` AW or AR valid | exactly 16 cycles | 16 for every request with nothing ahead | `make test` (`dv/top`) |
| NAK-carrying flit to first replayed beat | exactly `T_REPLAY` = 24 | 24 for every NAK | `make test` (`dv/link`, `dv/top`) |
| freed credit to credit unit on `pcs_tx`, full load | at most 32 cycles | at most 25 | `make test` (`dv/link`, `dv/top`) |
| sustained 256-byte writes, 1 in 10,000 flits corrupted, 150-cycle delay | 90% of flit bandwidth | 91.0% | `make test` (`test_top.py::test_throughput`) |
| two timebases after three exchanges, delays 100 to 5,000 cycles, clocks 100 ppm apart | within one cycle | at most 0.558 cycle (1.396 ns) | `make test` (`test_time.py::test_sync_agreement`) |
| the same, numerical model over delays, phases and both ppm signs | within one cycle | at most 0.665 cycle | `make test` (`dv/model/test_timemodel.py`) |
| two-way 256-byte writes at full size, 200-cycle local memory | 90% of flit bandwidth | 90.1% at each completer | `make test` (`test_perf.py::test_completer_writes`) |
| two-way 256-byte reads at full size, 200-cycle local memory | 90% of flit bandwidth | 87.3% and 91.7% | `make test` (`test_perf.py::test_completer_reads`, expected failure) |
| `coh_go_tx` or `coh_srsp_tx` handshake to first flit beat | exactly 17 cycles | 17 for every message | `make test` (`test_coh.py::test_coh_latency`) |
| `coh_snp_tx` handshake to first flit beat | exactly 18 cycles | 18 for every snoop | `make test` (`test_coh.py::test_coh_latency`) |
| last beat on `pcs_rx` to `coh_*_rx_valid` | exactly 10 cycles | 10 for every message | `make test` (`test_coh.py::test_coh_latency`) |
| worst setup slack, full size, slow corner, before placement | at least 0 | 163.8 ps (memory build, `gsl_rx_exec`), 350.0 ps (coherent build); no failing endpoint | `make synth` |
| cells at full size | | 821,102 (memory build), 913,176 (coherent build) | `make synth` |

## Known issues

Targets missed and checks not yet in place:

- Two-way 256-byte reads at full size with a 200-cycle local memory reach
  87.3% and 91.7% of flit bandwidth, below 90% on one side
  (`test_perf.py::test_completer_reads` and
  `test_completer.py::test_read_rate`, expected failures). Each direction
  carries one side's read requests beside the other side's `CPL_D` rows, and
  the transmitter gives the read requests the smaller share.
- Two-way writes meet 90% with 90.1% at seed 73, but seed 75 gives 89.97%,
  so the figure sits on the target.
- Area. At the layout size `gsl_xfr_tx` is 137k cells, `gsl_xfr_rx` 201k
  (`gsl_xfr_rx_msg` alone 105k) and `gsl_cpl` 145k (`make synth LAYOUT=1`,
  memory build, run before `gsl_atomic`, `gsl_time` and `gsl_coh` joined),
  above the 60,000 a single layout takes on these machines. At full size
  `gsl_rx_exec` with `gsl_atomic` is 257k cells. `doc/design.rst`
  (Area) names the sub-units to lay out separately.
- `make synth` times before placement, with no wire load and `rst` as a
  false path. It took 33 minutes for both builds here.
- `make pnr`, `make coverage` and `make formal` do not exist yet. Nothing has
  been laid out and no gate-level run has been made.
- `make ci` takes about 30 minutes, above the ten the project aims at, and
  `dv/time/test_tsync.py::test_agreement[5000-100-14]` is skipped in it
  because it takes about 13 minutes (run it with `GSL_LONG=1`). The
  5,000-cycle agreement itself runs in `test_time.py`.
- Mutants m04 and m25 survive every test tried. m08, m10 and m27 are
  equivalent by reasoning or a Yosys miter proof, but eqy has not shown it,
  so all five count as survivors and are left out of `make mutants`.

Weaknesses:

- The 128 completer slots of each kind cover about 230 cycles of local
  memory latency at one request per flit time. Beyond that the slots bound
  the remote request rate.
- Atomics wait for every earlier completer write to return B, not only
  writes to their own row. Reads and writes issue in arrival order, so a
  request held by the hazard table also holds later requests to other rows.
- An atomic has no retry limit on exclusive failures, so a local agent that
  keeps writing the address can starve it until its tag times out. On a slave
  without exclusive support, atomics are atomic only among link requests, and
  that path is tested only in `dv/atomic`, not at the top level.
- A snoop waiting for a GO lets snoops to other lines pass only while the
  transmit snoop pool (8 entries, 4 at the layout size) has room.
- A GO or snoop response at the head of RSP ingress holds back the
  completions behind it until the local agent takes it, so an agent that
  stalls `coh_go_rx` or `coh_srsp_rx` also stalls its remote reads and writes.
- `CNT_COH_DROP` does not count coherence messages already granted in the
  calendar or on the wire at a link reset. Coherence messages held when the
  link enters reset-prepare are not tested.
- The GO-order Murphi model leaves out the transmit snoop pool, the
  coherence bundles and the receive output stages.
- The time-sync stamps rely on the fixed latency from the last `pcs_rx` beat
  to the MGT queue and on the 4-cycle handover of `gsl_link_tx`. Only one
  time-sync message per direction may be on that path, and a write to
  `TB_INCR_NS` or `TB_INCR_FRAC` next to a stamp spoils that exchange.
- At 100 cycles of delay the layout size's replay buffer limits the traffic
  test during sync to 0.10 writes per cycle each way. Load near line rate
  during sync runs only at 8 cycles of delay.
- A replay of k flits, k below 6, leaves `pcs_tx` empty for 11 - 2k cycles
  before new flits resume (specification, Replay; `test_link.py`).
- A completer response can still be sent up to `EXEC_OPS` cycles after its
  age passes `RESP_LIFETIME` x 256, as the specification states.
- A WRAP read whose wrap boundary lies inside one row costs two pieces, two
  tags and two reads of that row.
- `gsl_rx_exec.v` holds about 890 lines of logic, past the split guide.
- The switch model frees its ingress credits at once, has unbounded queues,
  does not answer time-sync requests and does not check the endpoint's init
  echo count.
- The pair environment lets a flit that finishes on `pcs_tx` after a link
  reset set the credit-count base, which gives false credit errors. Only the
  coherent testbench works around it.
- The register test does not check `WIN_CTRL` writes with byte lane 0 off or
  window reads with `WIN_INDEX` beyond the table, because the specification
  defines neither.
- The replay timer's stamp array is 4,096 bits at full size and stays in
  flops, about 16k cells of `gsl_link_tx`.
- The Murphi models leave out parts of the protocol, listed in
  `doc/models.rst`.
