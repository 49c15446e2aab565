# Bixbyite-NBLDPC

Bixbyite-NBLDPC is a non-binary LDPC decoder subsystem for quasi-cyclic codes
over GF(16), GF(64) and GF(256) of up to 576 symbols. It decodes with the
extended min-sum algorithm in a layered schedule on 16 lanes, and it is driven
by descriptor rings over AXI4-Lite with all data moved by one AXI4 master.

```
 AXI4-Lite ──► bxb_regs ──(job)──► bxb_load ──► bxb_dec ◄──── bxb_codetab
   irq ◄────    │  ▲                 │            │ sched, msgmem, perm,
                │  │ completions     ▼            │ vnu, cnp (ecn)
 AXI4  ◄──────► bxb_dma ◄──── bxb_ratemat ──► bxb_intrinsic ──► load half
  master           ▲                                            │
                   └────────── decisions ◄──────────────────────┘
```

## Features

- Run-time codes from a 16-entry code table with two slots per code, commit
  mask and busy bits: field, circulant size 16 to 64, base matrix up to 12 by
  36, column weight 2 or 3, row weight 4 to 8, N up to 576.
- EMS with nm from 4 to 32 (nm ≤ q), 5-bit LDRs, gamma compensation with an
  offset table per field and nm, forward-backward check nodes of bubble-check
  elementary steps, dv = 2 and bubble-merged dv = 3 variable nodes.
- Layered schedule with per-node hazard tracking, incremental syndrome, early
  stop, 1 to 32 iterations, CRC-32 over the information bytes.
- Puncturing, shortening (forced symbols) and HARQ soft combining into a
  separate 8-bit soft output buffer.
- Two priority submission rings, a completion ring, interrupt coalescing and
  per-job abort.

The encoder is not built yet, and descriptors of the encode type are refused.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog RTL, one module per file, `.f` file lists per build |
| dv/model/ | fixed-point model (Python, NumPy, galois), floating-point EMS, GF(16) sum-product |
| dv/unit/ | unit testbenches, one folder each |
| dv/tb/ | top-level testbench |
| dv/tests/cases/ | codes and inputs written by the project |
| doc/ | specification: interface, algorithm, microarchitecture, design review, verification |
| sw/ | register header |
| syn/ | constraints and layout settings |
| tools/ | commands of the synthesis, layout, simulation and equivalence tools |

## Running

The checks that CI runs are

```
make lint test elab
```

`make test-NAME` runs one unit test in the simulator and `make vtest-NAME` in
Verilator. `make synth`, `make synth-ecn`, `make pnr` and `make equiv` run the
implementation flow; tools/README.rst lists the tools behind each target and
their versions. `.ci/run` installs the packages it needs and runs the checks.

## Measured results

The figures below were measured on this design with the make target named
beside each.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Reference frame interval, 10 iterations, next frame loading | at most 4,500 cycles | 2,451 cycles | `make test-top_throughput` |
| Fixed-point FER where the floating-point EMS has FER 1e-2 (1.802 dB), 3,000 frames | at most 2e-2 | 1.33e-2 (float EMS 1.07e-2) | `make model-fer` |
| CNP interval, dc = 8, stall case (GF(64), nm 32), mean and worst over 50 checks | nm+4 = 36 | 36, 36 | `make test-cnp` |
| CNP interval, dc = 8, duplicate-heavy inputs at nm 4, 12, 17, 20, 24, 32 in every field that allows them, worst over 50 checks | nm+4 | nm+4 in every case (8, 16, 21, 24, 28, 36) | `make test-cnp` |
| CNP interval, dc 4 to 7, duplicate-heavy inputs at nm 4 and 32, worst over 50 checks | nm+4 | 8 and 36 | `make test-cnp` |
| Elementary step alone, ASAP7 slow corner, 2.5 ns | slack ≥ 0 | +277 ps | `make synth-ecn` |
| One CNP lane, ASAP7 slow corner, 2.5 ns | slack ≥ 0 | −368 ps ideal clock, −68 ps by the layout estimate | `make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f` |
| One CNP lane, flops | no target figure | 59,976 (82,500 before the ring rework) | `make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f` |
| DMA, ASAP7 slow corner, 2.5 ns | slack ≥ 0 | +17 ps | `make synth SYN_TOP=bxb_dma SYN_F=rtl/bxb_dma.f` |
| Rate matcher, ASAP7 slow corner, 2.5 ns | slack ≥ 0 | +385 ps | `make synth SYN_TOP=bxb_ratemat SYN_F=rtl/bxb_ratemat.f` |

The full-size block has not been synthesized or laid out (`make synth`,
`make pnr`), so the 400 MHz target is not shown for it.

Every top-level test and unit test runs in the simulator at the full
configuration (16 lanes). Verilator runs every unit test and the
top-level tests on the reduced configuration `CFG_REDUCED` (4 lanes, every
other limit the same, so every job decodes to the same result); the
decoder-core test does not run in Verilator (see below).


## Known issues

The runs that fail today are listed in `dv/known_failures.txt`; `make test`
reports them apart from new failures.

- The decoder-core test does not run in Verilator: the C++ build of the
  16-lane decoder does not finish within the build machine's memory.
- The throughput test fails in Verilator, because the 4-lane build there runs
  at a quarter of the rate; the 16-lane figure above is measured in the
  simulator.
- One CNP lane misses 2.5 ns at the ASAP7 slow corner by 368 ps with an
  ideal clock (68 ps by the layout estimate), after one synthesis run of
  the new storage (`make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f`,
  about an hour on the shared machine). The worst paths are the output beat
  selection from `out_port` to `out_entries`, which crosses the lane
  boundary, and the reduction of the ten partial U minima in the decision
  unit (333 ps short).
- A CNP lane holds 59,976 flops, more than half of the 82,500 of the
  previous storage. The input rings (160 entries each, set by the credit
  loop) and the state of the 18 elementary steps are most of it
  (doc/microarchitecture.rst, section 2.3.8).
- The CNP unit test fails in Verilator: the run stops within the first
  1,000 cycles on the lane assertion that a new F_2 message starts at LDR 0,
  while the simulator passes the same test with every entry compared. The
  cause is not found yet. The same assertion stops the Verilator runs of the
  top-level tests `fields` and `dr3_short` on the reduced configuration;
  `ref_ebn0` passes there, and the other top-level Verilator runs were not
  run. The Verilator builds took 19 minutes (CNP testbench, 1.1 GB peak) and
  18 minutes (top level, 1.6 GB peak) on the shared machine.
- The CNP keeps nm+4 at dc = 8 in the CNP unit test in every case,
  including the stall case. At the scheduler the same rate follows from the
  measured CNP latency plus the scheduler's pipeline; it is computed, not
  measured there, and nm = 17 leaves 3 cycles of margin in the credit loop.
- GF(16) is rate-tested at nm 4, 12 and 16 only, because nm cannot exceed q.
- The encoder is not built: every code reads as not encodable, encode
  descriptors are refused, and the encoder tests of the design review do not
  exist.
- The coverage, formal and mutant targets are not built yet.
- The full-size block has not been synthesized, laid out or checked for
  equivalence. The VNU lane and the intrinsic unit met 2.5 ns only in the
  synthesis tool's layout estimate, with 49 ps and 0 ps to spare.
- The tag at the divide output does not carry the message's port, so the
  decoder-core test matches written messages to ports by content, which can
  hide a port mix-up inside one group.
- The offset table comes from a sweep of 200 frames per point over nm 4, 6,
  8, 12, 16, 20, 24, 28 and 32; other nm take the value of the nearest swept
  nm below.
- The load of the next frame was seen to finish inside the decode only for
  the reference code (throughput test). For other codes and nm it is not
  measured, and by count it cannot hold at an iteration limit of one or two
  for a 576-symbol code at nm 32, whose load takes about 1,150 cycles.
- `bxb_regs_jobs.sv` holds about 840 lines and should be split.
- The scheduler test harness repeats the wiring of the decoder core, and the
  DMA read and write engines repeat their burst bookkeeping.
- The register block writes one completion record at a time.

