# Antequera-SF

Antequera-SF is a dual-plane cell switch for the regenerative on-board
processor of a broadband satellite. It switches packets between 16 ports (or 8
in the smaller build) of 128-bit AXI4-Stream at 10.24 Gb/s in each direction,
on one 80 MHz clock. Packets are cut into 80-byte cells, reserved through a
cyclic-reservation-interval scheduler against egress credits, carried over
two baseline planes of buffered 2x2 switch elements, resequenced and
reassembled at the egress, and scheduled out. APB4 registers, 64-bit counters
and an interrupt control it.

```
 s_axis[0..N-1]                                                m_axis[0..N-1]
      |                                                              ^
  atq_ing --grants-- atq_rsv <--credits-- atq_egs <-- atq_rasm <-- atq_rsq
      |                 | send schedule                               ^  ^
  atq_dc <--------------+                                 plane 0 ----+  |
      +------------------> atq_plane 0 (log2 N stages of atq_se) -----+  |
      +------------------> atq_plane 1 --------------------------------- +
                           atq_pmon checks every outlet cell
  APB4 <-> atq_csr (registers, counters, interrupt)
```

## Features

| Feature | Status |
|---|---|
| Segmentation, 1,024-cell SECDED ingress buffer, 64 VOQs, admission with every drop reason counted | built |
| Cyclic-reservation-interval scheduler, class WRR, search depth, split credits, weighted allowances | built |
| Cell header, CRC-32, SECDED sideband, plane choice, error injector | built |
| Two baseline planes of 2x2 elements with per-output offers, contention counters and aging | built |
| Outlet CRC and sideband checks, windowed error counts, quarantine and re-admission | built |
| Resequencing over a 1,024-cell SECDED egress buffer, gap recovery after a loss | built |
| Reassembly with 64 contexts, egress scheduling, token buckets and shaping | built |
| APB4 registers, 64-bit counters, interrupts, port disable | built |
| Replication of protected cells, twin records, RCES elimination, failover of second copies | not built |
| Ingress and egress flush | see known issues |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, and GNU make.
`make ci` runs the checks of continuous integration, which `.ci/run` calls:

| Target | What it does |
|---|---|
| `make ci` | `lint`, `test` and `elab` |
| `make lint` | Verilator `-Wall` and slang on the 16-port and 8-port builds |
| `make test` | unit testbenches and the top-level tests, with a final `N passed, M failed` line |
| `make elab` | Yosys elaboration: no latch, combinational loop, undriven or multiply driven net |
| `make measure` | the measurement runs of the stated targets (not in CI) |
| `make model` | the Murphi models of the egress ordering protocol (not in CI, needs `rumur`) |
| `make unit NAME=<name>` | one unit testbench |

`make pnr` is not provided yet. The 8-port build is to be laid out whole and
the 16-port build unit by unit.

## Measured results

No measurement has been run yet.

## Known issues

| Item | Reason |
|---|---|
| Replication, twin records and elimination are not built | protected cells are carried single on one plane |
| Coverage, formal proofs and mutation runs are not in CI | they follow once every unit runs at the top level |

## Documents

The interface specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the design review `doc/design_review.rst` and the
verification plan `doc/verification.rst`. The register header for software
is `sw/atq_regs.h`.
