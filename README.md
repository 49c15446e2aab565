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
| CNP acceptance interval at dc = 8 | nm+4 | 8 (nm 4), 24 (nm 20), 36 (nm 32) | `make test-cnp` |
| Elementary step alone, ASAP7 slow corner, 2.5 ns | slack ≥ 0 | +277 ps | `make synth-ecn` |
| One CNP lane, ASAP7 slow corner, 2.5 ns | slack ≥ 0 | −51 ps | `make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f` |
| DMA, ASAP7 slow corner, 2.5 ns | slack ≥ 0 | +17 ps | `make synth SYN_TOP=bxb_dma SYN_F=rtl/bxb_dma.f` |
| Rate matcher, ASAP7 slow corner, 2.5 ns | slack ≥ 0 | +385 ps | `make synth SYN_TOP=bxb_ratemat SYN_F=rtl/bxb_ratemat.f` |

The full-size block has not been synthesized or laid out (`make synth`,
`make pnr`), so the 400 MHz target is not shown for it.

The load and decode cycles of every test code at nm 4, 16 and 32 are listed
below, as measured by `make load-rate` in the simulator at the full
configuration with a fast memory. Each case sends two frames of one code and
nm at 10 fixed iterations to an idle decoder. The load runs from the first LLR
read address to the frame start, the decode from the frame start to the first
decision write address, and the frame interval from one frame start to the
next while the second frame loads. The load finishes inside the decode where
the interval does not exceed the decode. Lower iteration limits were not
measured.

| Code | Field | N | nm | Load (cycles) | Decode, 10 iterations (cycles) | Frame interval (cycles) | Load inside decode |
|---|---|---|---|---|---|---|---|
| gf16_z16_n64 | GF(16) | 64 | 4 | 85 | 854 | 850 | yes |
| gf16_z16_n64 | GF(16) | 64 | 16 | 97 | 1,160 | 1,156 | yes |
| gf16_z32_n384 | GF(16) | 384 | 4 | 403 | 2,185 | 2,181 | yes |
| gf16_z32_n384 | GF(16) | 384 | 16 | 415 | 3,101 | 3,097 | yes |
| gf16_dv3_z48_n384 | GF(16) | 384 | 4 | 403 | 2,554 | 2,550 | yes |
| gf16_dv3_z48_n384 | GF(16) | 384 | 16 | 417 | 4,084 | 4,080 | yes |
| gf64_dv3_z16_n192 | GF(64) | 192 | 4 | 213 | 2,774 | 2,770 | yes |
| gf64_dv3_z16_n192 | GF(64) | 192 | 16 | 223 | 3,572 | 3,568 | yes |
| gf64_dv3_z16_n192 | GF(64) | 192 | 32 | 415 | 4,888 | 4,884 | yes |
| ref_gf64_n384 | GF(64) | 384 | 4 | 404 | 1,499 | 1,495 | yes |
| ref_gf64_n384 | GF(64) | 384 | 16 | 416 | 2,454 | 2,450 | yes |
| ref_gf64_n384 | GF(64) | 384 | 32 | 801 | 4,380 | 4,376 | yes |
| gf64_mixed_z32_n384 | GF(64) | 384 | 4 | 403 | 2,602 | 2,598 | yes |
| gf64_mixed_z32_n384 | GF(64) | 384 | 16 | 415 | 3,633 | 3,629 | yes |
| gf64_mixed_z32_n384 | GF(64) | 384 | 32 | 800 | 5,307 | 5,303 | yes |
| gf256_z16_n128 | GF(256) | 128 | 4 | 149 | 1,644 | 1,640 | yes |
| gf256_z16_n128 | GF(256) | 128 | 16 | 159 | 2,175 | 2,171 | yes |
| gf256_z16_n128 | GF(256) | 128 | 32 | 288 | 3,031 | 3,027 | yes |
| gf256_z48_n576 | GF(256) | 576 | 4 | 597 | 2,227 | 2,223 | yes |
| gf256_z48_n576 | GF(256) | 576 | 16 | 609 | 3,158 | 3,154 | yes |
| gf256_z48_n576 | GF(256) | 576 | 32 | 1,184 | 4,710 | 4,706 | yes |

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
- One CNP lane misses 2.5 ns at the ASAP7 slow corner by 51 ps (decision
  unit compare, elementary-step head-row fanout).
- A CNP lane holds about 82,000 flops, because every entry ring keeps one
  check per credit (six); the intermediate rings need far fewer.
- When elementary steps stall on duplicate symbols, the CNP accepts the next
  check later than nm+4 cycles. No data is lost, because the scheduler
  issues against credits.
- The encoder is not built: every code reads as not encodable, encode
  descriptors are refused, and the encoder tests of the design review do not
  exist.
- The coverage, formal and mutant targets are not built yet.
- The full-size block has not been synthesized, laid out or checked for
  equivalence. The VNU lane and the intrinsic unit met 2.5 ns only in the
  synthesis tool's layout estimate, with 49 ps and 0 ps to spare.
- The offset table is swept at every field and nm with 500 paired frames per
  offset near FER 1e-2, which resolves a FER difference of about 1.3e-2 only.
  Neighbouring offsets closer than that are not told apart, and the package
  header marks the ones that are.
- The load of the next frame finishes inside a decode of 10 iterations for
  every test code at nm 4, 16 and 32 (`make load-rate`). Lower iteration
  limits were not measured. By count the load of a 576-symbol code at nm 32
  (1,184 cycles) is not hidden at an iteration limit of one or two.
- The register block writes one completion record at a time.
- The interrupt test fails: `irq` and `IRQ_STATUS.CPL` rise three cycles
  after the edge at which the interface specification counts a completion
  record's write response, for count and timer events alike
  (`make test-top_irq`). With that delay assumed, every other check of the
  test passes.
- Top-level runs at simulator seed 3 fail at the first clock edge, where
  design assertions (port active in reset, RAM address range) fire while
  `rst_n` is low from the random start. The third seed of the random test
  shows it.

