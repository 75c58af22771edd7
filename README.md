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
 m_axi <── gsl_rx_exec <─REQ, DAT─┘   (ack, NAK, credit units)
            └──responses──> gsl_xfr_tx
 gsl_credit   gsl_mgmt   gsl_csr (APB)
```

## Features

- 256-byte flits of 31 eight-byte units with CRC-32, go-back-N replay with
  12-bit sequence numbers and a 256-flit replay buffer.
- REQ, RSP, DAT and MGT channels each way with their own credits, a credit
  bootstrap that assigns the endpoint's agent ID, and cumulative credit units.
- Fixed-latency slot calendar: a 256-byte write leaves AXI 14 cycles before
  its flit's first beat reaches the PCS, and a received request reaches the
  far AXI master 16 cycles after its flit's last beat.
- 512 outstanding tags with a 128 KiB read buffer, per-ID order, timeout and
  quarantine, and a flush with SLVERR on link loss.
- 64-entry window table with read, write, atomic and non-coherent
  permissions on the completer.
- Link bring-up, capability exchange and reset-prepare; APB registers with
  error logs and counters (`include/gsl_regs.h`).

The interface is specified in `doc/interface.rst`, the unit contracts in
`doc/design.rst` and the review findings in `doc/design_review.rst`.

## Builds

| parameter | full size | layout size |
|---|---|---|
| `LAYOUT` | 0 | 1 |
| tags | 512 | 64 |
| replay buffer | 256 flits | 32 flits |
| REQ, RSP, DAT ingress | 256 each | 32 each |

`COHERENT=0` is the memory build and `COHERENT=1` the coherent-attach build.
File lists are `rtl/gsl_mem.f` and `rtl/gsl_coh.f`.

## Running

The test command is `make ci`, which runs these targets:

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds and on the layout size |
| `make test` | the cocotb unit and top-level tests under pytest, with the bound checkers compiled in |
| `make elab` | Yosys reads both builds and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | the mutant rows of units whose own testbench passes (`dv/mutants/mutants.tsv`) |
| `make model` | the Murphi models with rumur (outside CI) |

`.ci/run` installs what these need and runs `make ci`. Tests use
`build/` unless `GSL_BUILD` names another folder.

## Measured results

| figure | target | measured | by |
|---|---|---|---|
| `s_axi` handshake to first flit beat on `pcs_tx` | exactly 14 cycles | 14 for every piece | `make test` (`dv/top`) |
| last beat on `pcs_rx` to `m_axi` AW or AR valid | exactly 16 cycles | 16 for every request with nothing ahead | `make test` (`dv/top`) |
| NAK-carrying flit to first replayed beat | exactly `T_REPLAY` = 24 | 24 for every NAK | `make test` (`dv/link`, `dv/top`) |
| freed credit to credit unit on `pcs_tx`, full load | at most 32 cycles | at most 25 | `make test` (`dv/link`, `dv/top`) |
| sustained 256-byte writes, 1 in 10,000 flits corrupted, 150-cycle delay | 90% of flit bandwidth | 91.0% | `make test` (`dv/top`, `test_throughput`) |
| two timebases within one cycle | after three exchanges | not built | |

## Known issues

Features not built yet:

- `gsl_atomic`: atomics complete at the completer with SLVERR (DECERR on a
  window miss). `test_atomics` is expected to fail until it exists.
- `gsl_time`: the `tb_*` outputs are held at zero, no time-sync message is
  sent, and capability vector 1 reports neither atomics nor time sync.
  `test_peer_cap_features` is expected to fail until both exist.
- `gsl_coh`: the coherence port is held inactive in both builds, and
  `gsl_xfr_rx` has no output ports for snoops, snoop responses and GOs yet.
  The SNP channel with its own credits is specified and model-checked only.
- `make synth`, `make pnr`, `make coverage` and `make formal` do not exist
  yet, so nothing has been synthesized at full size, laid out or timed as a
  whole, and no gate-level run has been made. Pre-layout estimates of single
  units (Yosys and OpenSTA at the slow corner, no wires) met 2.5 ns.

Weaknesses and checks not yet complete:

- Area. Before layout the packer is about 147k cells and the unpacker about
  175k cells at the layout size, mostly 2048-bit datapath and header storage
  that does not shrink with the size parameters, and each CRC-32 instance is
  about 19.5k XOR2 cells. A layout of the whole block is unlikely to fit the
  memory of these machines without reducing them.
- A completer slot is held until its completion is granted in the calendar.
  At the layout size (16 slots of each kind) two-way write traffic can use up
  the write slots while completions wait for room, and requests then wait at
  the head of REQ ingress, outside the 16-cycle figure. At full size 64 read
  slots bound remote read throughput once memory latency passes about 128
  cycles.
- The completer's per-source B table is a 1024 x 12 register file, a shape
  with no ASAP7 macro.
- A WRAP read whose wrap boundary lies inside one row costs two pieces, two
  tags and two reads of that row.
- Mutants: the 18 rows of the link layer, completion tracker, packer and
  unpacker run in CI, except m27. Rows m08 and m10 survive as equivalent
  mutants and are waived, shown by a Yosys miter proof rather than by eqy or
  mcy. Row m27 (`gsl_xfr_rx_parse`) survives, is neither killed nor proved
  equivalent, and is left out of the run. The 12 rows tested at the top level
  have not run.
- A replay shorter than six flits leaves a gap of up to about 10 cycles on
  `pcs_tx` before new flits resume.
- The completer counts a response's age in steps of 256 cycles from the
  cycle the request leaves REQ ingress, so `RESP_LIFETIME` may drop a
  response up to 256 cycles early.
- An atomic with `AWLEN` above 0 completes locally with SLVERR and a single R
  beat, which a master expecting one R beat per W beat may not accept.
- `gsl_xfr_rx` places the credit unit by its own sequence count and does not
  use its `lr_flit_cu` input.
- The Murphi models leave out parts of the protocol, listed in
  `doc/models.rst`.
