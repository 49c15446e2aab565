# Bixbyite-NBLDPC

Bixbyite-NBLDPC is a non-binary LDPC codec subsystem for quasi-cyclic codes
over GF(16), GF(64) and GF(256) of up to 576 symbols. It decodes with the
extended min-sum algorithm in a layered schedule on 16 lanes, encodes codes
whose parity part is block dual-diagonal, and is driven by descriptor rings
over AXI4-Lite with all data moved by one AXI4 master. Everything runs on one
core clock with one active-low asynchronous reset.

```
 AXI4-Lite ──► bxb_regs ──┬── decode jobs ──► bxb_load ──► bxb_dec ◄──┐
   irq ◄─────────┘  ▲     │                      (sched, msgmem, perm, │
                    │     │                       vnu, cnp, ecn)       │ rows
                    │     └── encode jobs ──► bxb_enc ◄────────────────┤
                    │ results                                    bxb_codetab
                    ▼
 AXI4 master ◄──► bxb_dma ◄──► bxb_ratemat ──► bxb_intrinsic ──► load half
                    ▲   descriptors, completions, LLRs, soft buffers,
                    └── information, codewords and decisions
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
- Systematic encoder for block dual-diagonal codes whose first-parity
  circulant has one term, or two invertible terms, at one circulant row per
  cycle back to back. The encodable flag and the solve constants are derived
  in hardware at commit.
- Two priority submission rings shared by decode and encode jobs, a
  completion ring in dispatch order, interrupt coalescing and per-job abort.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog RTL, one module per file, `.f` file lists per build |
| dv/model/ | fixed-point model (Python, NumPy, galois), floating-point EMS, GF(16) sum-product, encoder |
| dv/unit/ | unit testbenches, one folder each |
| dv/tb/ | top-level testbench and the galois codeword check |
| dv/tests/cases/ | codes and inputs written by the project |
| dv/mutants/ | mutant table (deliberate test bugs applied to copies of the RTL), draw script and runner |
| dv/formal/ | proofs of the rings and the elementary step, with their checkers |
| dv/coverage/ | coverage report script, exclusions and cover points |
| doc/ | specification: interface, algorithm, microarchitecture, design review, verification |
| sw/ | register header |
| syn/ | constraints, synthesis report reader and layout settings |
| tools/ | commands of the synthesis, layout, simulation and equivalence tools |

## Running

The checks that CI runs are

```
make lint test elab mutants coverage
make formal-ecn-bmc formal-rings-fetch formal-rings-cpl
```

`make test-NAME` runs one unit or top-level test (`top_NAME`) in the
simulator and `make vtest-NAME` in Verilator. The Verilator builds count line,
branch and cover point coverage, and `make coverage` merges the counts of
every Verilator run and checks them against the targets. `make formal` runs
every proof, and `make synth`, `make synth-ecn`,
`make pnr` and `make equiv` the implementation flow (see Synthesis below);
tools/README.rst lists the tools behind each target and their versions.
`.ci/run` installs the packages it needs and runs the checks.

## Measured results

The figures below were measured on this design with the make target named
beside each.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Reference frame interval, 10 iterations, next frame loading | at most 4,500 cycles | 2,457.5 cycles | `make test-top_throughput` |
| Fixed-point FER where the floating-point EMS has FER 1e-2, 3,000 frames | at most 2e-2 | 1.33e-2 at 1.802 dB (float EMS 1.07e-2), offset table of this release | `make model-fer` |
| Encoder codeword interval, reference code back to back, at the encoder's ports | at most mb·Z = 192 cycles | 68 cycles | `make test-enc` |
| Encoder codeword interval, reference code back to back, at the top's ports, no decode traffic | at most mb·Z = 192 cycles | 68.0 cycles | `make enc-rate` |
| Encoder alone, ASAP7 slow corner, 2.5 ns | slack ≥ 0 | +318 ps netlist, +140 ps estimate | `make synth SYN_TOP=bxb_enc SYN_F=rtl/bxb_enc.f` |
| CNP interval, dc = 8, stall case (GF(64), nm 32), mean and worst over 50 checks | nm+4 = 36 | 36, 36 | `make test-cnp` |
| CNP interval, dc = 8, duplicate-heavy inputs at nm 4, 12, 17, 20, 24, 32 in every field that allows them, worst over 50 checks | nm+4 | nm+4 in every case (8, 16, 21, 24, 28, 36) | `make test-cnp` |
| CNP interval, dc 4 to 7, duplicate-heavy inputs at nm 4 and 32, worst over 50 checks | nm+4 | 8 and 36 | `make test-cnp` |
| CNP interval at the scheduler, dc = 8, nm 4, 12, 17, 20, 24, 32 in every field that allows them, 63 intervals per case free of layer hazards | nm+4 | nm+4 in every interval of every case (8, 16, 21, 24, 28, 36) | `make test-dec_rate` |
| Issue to credit at the scheduler, dc = 8, same cases, at most four checks in flight | at most the credits times nm+4 | 62 to 119 cycles against 96 to 180; 91 (GF(64)) and 87 (GF(256)) against 105 at nm = 17 | `make test-dec_rate` |
| One CNP lane, ASAP7 slow corner, 2.5 ns | slack ≥ 0 | −223 ps netlist, +41 ps estimate | `make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f` |
| One CNP lane, flops | below 40,000, or the reason in the microarchitecture | 59,976 | `make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f` |
| Elementary step alone, ASAP7 slow corner, 2.5 ns | slack ≥ 0 | +277 ps | `make synth-ecn` |
| Full-size block, ASAP7 slow corner, 2.5 ns, netlist slack | slack ≥ 0 | −1,244 ps (code-table row RAM), see Synthesis | `make synth-part-bxb_top` |
| Full-size block, ASAP7 slow corner, 2.5 ns, layout estimate | slack ≥ 0 | +32 ps (CNP lane) | `make synth` |
| Mutants, 33 rows | every row killed, at most two waived | 29 killed, 3 proved equivalent, 1 waived | `make mutants` |
| Ring proofs (fetch and completion rings) | proved | proved, unbounded | `make formal` |
| Elementary step at GF(16), nm = 4: sorted, distinct, within nm+4 cycles | proved | bounded at depth 8 only | `make formal` |
| RTL line and branch coverage, with every cover point of the test plan | 90% each, every point hit | 96.4% of lines, 94.8% of branches, all 22 points hit | `make coverage` |

The full-size block has not been laid out (`make pnr`), so the 400 MHz
target is not shown for it after routing. The encoder figure was taken before
the synthesis script gained its per-unit reports.

The load and decode cycles of every test code at nm 4, 16 and 32 are listed
below, as measured by `make load-rate` in the simulator at the full
configuration with a fast memory and the reset offset table. Each case
sends two frames of one code and nm at 10 fixed iterations to an idle
decoder. The load runs from the first LLR read address to the frame start,
the decode from the frame start to the first decision write address, and the
frame interval from one frame start to the next while the second frame
loads. The load finishes inside the decode where the interval does not
exceed the decode. Lower iteration limits were not measured.

| Code | Field | N | nm | Load (cycles) | Decode, 10 iterations (cycles) | Frame interval (cycles) | Load inside decode |
|---|---|---|---|---|---|---|---|
| gf16_z16_n64 | GF(16) | 64 | 4 | 84 | 915 | 911 | yes |
| gf16_z16_n64 | GF(16) | 64 | 16 | 95 | 1,220 | 1,216 | yes |
| gf16_z32_n384 | GF(16) | 384 | 4 | 403 | 2,307 | 2,303 | yes |
| gf16_z32_n384 | GF(16) | 384 | 16 | 417 | 3,223 | 3,219 | yes |
| gf16_dv3_z48_n384 | GF(16) | 384 | 4 | 404 | 2,672 | 2,668 | yes |
| gf16_dv3_z48_n384 | GF(16) | 384 | 16 | 415 | 4,204 | 4,200 | yes |
| gf64_dv3_z16_n192 | GF(64) | 192 | 4 | 211 | 2,958 | 2,954 | yes |
| gf64_dv3_z16_n192 | GF(64) | 192 | 16 | 224 | 3,752 | 3,748 | yes |
| gf64_dv3_z16_n192 | GF(64) | 192 | 32 | 415 | 5,071 | 5,067 | yes |
| ref_gf64_n384 | GF(64) | 384 | 4 | 404 | 1,588 | 1,584 | yes |
| ref_gf64_n384 | GF(64) | 384 | 16 | 416 | 2,462 | 2,458 | yes |
| ref_gf64_n384 | GF(64) | 384 | 32 | 799 | 4,383 | 4,379 | yes |
| gf64_mixed_z32_n384 | GF(64) | 384 | 4 | 403 | 2,721 | 2,717 | yes |
| gf64_mixed_z32_n384 | GF(64) | 384 | 16 | 416 | 3,755 | 3,751 | yes |
| gf64_mixed_z32_n384 | GF(64) | 384 | 32 | 799 | 5,435 | 5,431 | yes |
| gf256_z16_n128 | GF(256) | 128 | 4 | 147 | 1,764 | 1,760 | yes |
| gf256_z16_n128 | GF(256) | 128 | 16 | 159 | 2,296 | 2,292 | yes |
| gf256_z16_n128 | GF(256) | 128 | 32 | 289 | 3,151 | 3,147 | yes |
| gf256_z48_n576 | GF(256) | 576 | 4 | 597 | 2,317 | 2,313 | yes |
| gf256_z48_n576 | GF(256) | 576 | 16 | 607 | 3,253 | 3,249 | yes |
| gf256_z48_n576 | GF(256) | 576 | 32 | 1,183 | 4,808 | 4,804 | yes |

Every top-level test and unit test runs in the simulator at the full
configuration (16 lanes). Verilator runs every unit test and the top-level
tests on the reduced configuration `CFG_REDUCED` (4 lanes, every other limit
the same, so every job decodes to the same result); the decoder-core tests
(`dec` and `dec_rate`) do not run in Verilator (see below).

## Synthesis

`make synth` synthesizes the default configuration (16 lanes, nm 32, 16
codes) with the ASAP7 slow-corner RVT libraries against the 2.5 ns clock and
port budgets of `syn/bxb.sdc`. Arrays that the RAM wrapper maps to macros
enter as the platform's fakeram and fakeregfile macros. The SDC holds no
timing exception other than the false path from the asynchronous reset.

The whole block does not fit one synthesis run on the build machine. With
the previous CNP storage, a run of the whole block stopped out of memory at
its 11 GiB limit after 8 minutes of word-level optimization, with 42% of its
gates in the 416 copies of the CNP entry ring. The entry-addressed rings hold
fewer flops but more read logic (619,303 cells per lane against 426,757), and
the whole block was not tried again with them. `make synth` therefore runs three
parts from the same file list and SDC, listed below.

| Part | Contents |
|---|---|
| `bxb_top` | every unit, with the 16 VNU lanes and the 16 CNP lanes as black boxes |
| `bxb_vnu_lane` | one VNU lane, counted 16 times |
| `bxb_cnp_lane` | one CNP lane, counted 16 times |

The lanes of each unit are identical and take only their own inputs, so a
lane run stands for all 16. Ports of a black box are timed in the top run
against fixed budgets (outputs valid at 0.4 of the period, inputs due at 0.6)
and in the lane run against the SDC's port budgets. `make synth SYN_WHOLE=1`
synthesizes the whole block in one run, for use once the CNP storage is
reduced. `syn/syn_report.py` reads the reports in `build/syn/parts` and
prints the tables below, the macros and the 20 worst paths.

Two slacks are given. The netlist slack is the worst setup slack of the
synthesized netlist with ideal clocks and wire loads by fan-out. Synthesis
leaves the buffering of wide nets and the sizing of cells on late paths to
layout, so this figure is pessimistic where one cell drives many pins. The
estimate adds wires, clock tree and port buffers as synthesis expects layout
to build them; synthesis trades the time left over against area, so a met
estimate lies only a few tens of picoseconds above zero. The router's timing
at both corners remains the sign-off. `make synth` fails on a negative
netlist slack.

### Area and flops

The table below gives each unit's own cells (a kept unit inside another is
listed apart), measured with `make synth`.

| Unit | Cells | Flops | Area (µm²) | Macros |
|---|---:|---:|---:|---|
| bxb_regs | 18,858 | 4,732 | 3,040.6 | |
| bxb_codetab | 23,455 | 4,428 | 15,074.0 | 42 fakeregfile_128x64 |
| bxb_load | 487 | 136 | 81.0 | |
| bxb_ratemat | 8,107 | 1,383 | 1,087.4 | |
| bxb_dma | 16,092 | 3,710 | 3,085.0 | 3 fakeregfile_128x64 |
| bxb_intrinsic | 105,313 | 23,361 | 16,029.7 | |
| bxb_sched | 114,209 | 16,761 | 16,446.4 | |
| bxb_msgmem | 297,090 | 73,937 | 122,076.2 | 128 fakeregfile_128x64, 192 fakeregfile_64x64 |
| bxb_perm | 187,731 | 28,821 | 25,636.2 | |
| bxb_vnu, tag line | 516 | 250 | 84.7 | |
| bxb_vnu, 16 lanes | 1,934,160 | 146,832 | 233,707.6 | |
| bxb_cnp, outside the lanes | 12,975 | 4,127 | 1,943.0 | |
| bxb_cnp, 16 lanes | 9,908,848 | 959,616 | 1,307,118.9 | |
| bxb_dec, the encoder and bxb_top glue | 59,989 | 9,554 | 9,375.0 | 4 fakeregfile_128x64 |
| Total | 12,687,083 | 1,277,481 | 1,754,690.6 | 369 macros |

The rows of the units in the top run were measured again with `make
synth-part-bxb_top` after the code-table read address was registered. The
bxb_codetab row was measured with the same target after the window write was
registered as well. The
encoder, which is not a kept unit, now sits in the glue row. `make
synth-part-bxb_vnu_lane` gave the VNU lane figures above again, unchanged. The
CNP lane rows come from `make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f`
on the entry-addressed rings (619,303 cells, 59,976 flops and 81,694.9 µm² per
lane, counted 16 times).

### Timing

The worst slack of each part, measured with `make synth`, is given below.

| Part | Netlist slack (ps) | Estimate (ps) | Worst netlist path |
|---|---:|---:|---|
| bxb_top | −1,244.2 | +88.5 | `u_dec/u_path.u_sched/u_table.sweep` to the read address of the code-table row macros |
| bxb_vnu_lane | −375.3 | +38.1 | `u_union_net.g_level[6]` to `u_union_net.g_level[11]` (union network) |
| bxb_cnp_lane | −223.1 | +41.0 | `g_ring[3].u_ring.sym_q` to `g_dec[3].u_dec.part_u[4]` (decision unit group minima) |

The bxb_top row was measured with `make synth-part-bxb_top` with
`SYN_THREADS=2`. The code-table window read address leaves registers, and the
window write is registered inside the RAM wrapper, with one copy of the write
address and data for every eight macros (microarchitecture, section 7.5). No
path to a window macro is among the 20 worst netlist paths of the top run.
Before the write change, all 20 started at `u_regs/ct_sel_code[1]` and ended
on `waddr_in[6]` of window macros, at −2,402.4 ps, on one unbuffered net.

The 20 worst paths now end on the other code-table RAM, which holds the row
records (`u_rows`, 18 macros). Eighteen start at
`u_dec/u_path.u_sched/u_table.sweep` and end on `raddr_in[6]`, at
−1,244.2 ps. The row address is formed by an adder from the decoder's request
and reaches the 18 macros on one net with a slew of 2.6 ns. The other two end
on `waddr_in[5]` of the same RAM, at −1,172.7 ps. The worst estimated path of
the top run is from `u_msgmem/out_rd_sym[117]` to the output CRC of the
scheduler (`u_out.crc[23]`), at +88.5 ps.

Each unit was also synthesized alone with `make synth SYN_TOP=UNIT
SYN_F=rtl/bxb_top.f`, which times its ports against the SDC's budgets. The
table below gives the figures before and after the timing changes of this
release.

| Unit | Before (netlist / estimate, ps) | After (netlist / estimate, ps) | Worst netlist path after |
|---|---|---|---|
| bxb_vnu_lane | −392.2 / +6.6 | −375.3 / +38.1 | `u_union_net.g_level[6]` to `u_union_net.g_level[11]` (union network) |
| bxb_intrinsic | −203.3 / +19 | −71.2 / +3 | frontier loop, `frontier[0]` to `frontier[14]` |
| bxb_sched | −499.8 / −231 | −452.2 / −197 | output-stage CRC from the `out_rd_sym` port |
| bxb_dma | +5.2 / +103 | unchanged | 64-bit burst address, `addr[12]` to `addr[63]` |
| bxb_perm | +1.3 / +50 | unchanged | `div_in_h` port to the divide matrix |
| bxb_msgmem | +80.9 / +140 | unchanged | `half` port to the channel records |
| bxb_ratemat | +385.5 / +327 | unchanged | `u_llr.count` to `u_llr.window` |
| bxb_load | +746.9 / +657 | unchanged | `dec_result` port to `result` port |
| bxb_regs with bxb_codetab | −4,188.0 / +9 | not run again | code-table macro read address, before it was registered |

The VNU sorting networks are registered every five comparator levels instead
of seven, which raises the VNU latency from 8 to 10 cycles. The intrinsic
search keeps the magnitudes at the top bit and the next one in each frontier
set, so its loop holds no lookup. The scheduler splits the port placement
at its stage register (the division by three moves after it) and keeps a
local copy of the circulant size, which takes its placement paths from
−111 ps to +479 ps in the estimate. In the top run the scheduler's CRC path
starts at the message memory's output register and meets the estimate; alone
it misses only through the SDC's input budget.

## Known issues

The runs that fail today are listed in `dv/known_failures.txt`; `make test`
reports them apart from new failures.

- The decoder-core tests (`dec` and `dec_rate`) do not run in Verilator.
  Verilator writes the scheduled code of every module instance apart, so its
  C++ grows with the lane count. Verilating the 16-lane core of the `dec`
  test (`make vbuild-dec` with `dec_VREFUSE` taken out) took 20 minutes at a
  peak of about 3.7 GB and wrote 418 MB of C++ in 626 files. The verilator
  process holds that memory while the C++ compiles, and the compile was
  stopped unfinished on the shared machine, so its own peak is not known.
- The throughput test fails in Verilator, because the 4-lane build there runs
  at a quarter of the rate; the 16-lane figure above is measured in the
  simulator.
- One CNP lane on the entry-addressed rings misses 2.5 ns at the ASAP7 slow
  corner by 223 ps in the synthesized netlist with an ideal clock, and meets
  it by 41 ps in the layout estimate (`make synth SYN_TOP=bxb_cnp_lane
  SYN_F=rtl/bxb_cnp.f`, which fails on the negative netlist slack). This is
  the second and last synthesis run of the lane. The worst netlist paths run
  from the U ring symbols (`g_ring[3].u_ring.sym_q`) to the 16-entry group
  minima of a decision unit (`g_dec[3].u_dec.part_u`, 223 ps short) and from
  the check-table input `slot_mode` into the frontier of an elementary step
  (`g_step[8].u_ecn.bubble`, 203 ps short). The latest path of the estimate
  runs from `slot_base` through the output beat read to `out_entries`. The
  lane outputs still depend combinationally on its inputs `out_slot`,
  `out_port` and `out_beat`.
- A CNP lane holds 59,976 flops, more than half of the 82,500 of the
  previous storage and above 40,000. The input rings (160 entries each, set
  by the credit loop) and the state of the 18 elementary steps are most of
  it (microarchitecture, section 2.3.8).
- The CNP keeps nm+4 at dc = 8 in the CNP unit test in every case,
  including the stall case, and the scheduler issues a check every nm+4
  cycles at dc = 8 wherever no layer hazard holds it (`make test-dec_rate`).
  In the rate codes of that test a layer hazard holds the scheduler twice
  per iteration, so at most four checks were in flight there and the
  credits never held an issue. A CNP slowed at its outputs leaves those
  intervals at nm+4 and is found there only by the test's issue-to-credit
  budget check. The credit loop at full occupancy (five checks at nm ≥ 17,
  3 cycles of margin at nm = 17) is computed from the CNP latency, not
  measured at the scheduler. GF(16) is rate-tested at nm 4, 12 and 16 in
  the CNP test and at nm 4 and 12 at the scheduler, because nm cannot
  exceed q.
- The Verilator model of the CNP testbench is large (76 MB of C++ in 130
  files at 4 lanes) and 90 % of its build is the C++ compile. The table
  below gives the build settings that were tried, each given to the build
  through `cnp_VOPTS` and measured once with `make vbuild-cnp` on the shared
  machine (load average 15 to 35), with the CPU time of seed 1 of the test.
  Keeping the lane modules and the elementary step apart from their parents
  (`no_inline`) changes nothing, because they are not inlined. A
  hierarchical build (`hier_block` on the lanes) still elaborated the lanes
  into the top model. The CNP unit test is now built at `-O1`, which takes
  27 % less CPU time to build and runs faster. The top-level testbench build
  was not measured and keeps the default settings.

  | Setting | Build wall time | Build CPU time | Peak of one process | Run CPU time |
  |---|---:|---:|---:|---:|
  | default (`-Os`, 2 compile units) | 11:04 | 838 s | 1.13 GB | 45 to 47 s |
  | `--output-groups 0` (one compile unit per file) | stopped after 5 minutes with 7 of 133 objects built | | | |
  | `-MAKEFLAGS OPT_FAST=-O0` | 4:13 | 238 s | 1.14 GB | 298 s |
  | `-MAKEFLAGS OPT_FAST=-O1` (now the setting of this test) | 10:41 | 612 s | 1.18 GB | 37 s |
- Verilator 5.052 keeps one past value for every generate copy of `$rose`
  on a signal local to the loop, so the CNP lane's message check takes its
  rise from a register instead. No other `$rose`, `$past`, `$stable` or
  `$changed` of the RTL or the testbenches sits inside a generate loop.
- The whole block does not fit one synthesis run on the build machine, so
  `make synth` runs it in three parts (see Synthesis). It has not been laid
  out or checked for equivalence at full size.
- Every part meets 2.5 ns in the layout estimate of synthesis, but the
  synthesized netlist misses it with ideal clocks: by 1,244 ps on the read
  address of the code-table row RAM, which reaches 18 macros on one
  unbuffered net (`make synth-part-bxb_top`). The window RAM of the code
  table, which missed by 2,600 ps on its read address and then by 2,402 ps on
  its write address, now takes both from registers. The netlist also misses by
  375 ps in the VNU lane (union network, five comparator levels of 18-bit
  keys, unsized cells) and by 223 ps in the CNP lane. Alone, the intrinsic
  unit misses by 71 ps (frontier loop) and the scheduler by 452 ps, through
  the SDC's input budget on the message memory's registered output.
- The message memory holds 73,937 flops: the channel records (2 × 36 × 49
  bits per bank, 56,448 in all) and the decisions (2 × 36 × 8 bits per bank,
  9,216 in all) are flop arrays beside the RAM wrapper, and the channel
  records are read and written like a 1R1W RAM.
- Many ports between units are combinational on both sides: the valid and
  ready signals between the DMA, the rate matcher, the load stage, the
  registers and the decoder, the code-table response into the decoder, and
  inside the decoder the divide coefficient and rotation from the scheduler
  into the permutation unit (`div_h`, `div_rot`). None of them appears among
  the worst paths of the top run, whose estimate is +61 ps at worst, so no
  register was added. The divide coefficient path is the closest: the
  permutation unit alone meets 2.5 ns by 1.3 ps from `div_in_h` with the
  SDC's input budget.
- A code whose first parity column has three blocks of distinct shifts is
  not encodable, even when its first-parity circulant is invertible
  (interface specification, section 5.5).
- The offset table is swept at every field and nm with 500 paired frames per
  offset near FER 1e-2, which resolves a FER difference of about 1.3e-2 only.
  Neighbouring offsets closer than that are not told apart, some points ended
  well below FER 1e-2 where offsets tie and the smaller wins, and the GF(16)
  entries vary from one nm to the next by more than the curve would suggest.
  The package header lists every point with its errors.
- At an iteration limit of one or two, the load of a 576-symbol code at
  nm 32 (1,183 cycles in `make load-rate`) is by count longer than the
  decode, so it is not hidden. Such limits were not measured.
- The elementary-step proof (sorted and distinct outputs within nm+4 cycles
  at GF(16) and nm = 4) is only bounded: a bounded run reaches depth 8, short
  of the end of a check at about 10 cycles, and the unbounded engine timed
  out at 180 s with 3 of 12 properties proved. `make formal` therefore
  fails, and CI runs the bounded elementary-step check and the two ring
  proofs. The ring proofs do not cover the job table between fetch and
  completion. A ring clear in them keeps the ring size.
- `make coverage` merges the Verilator runs of `make test`, whose builds
  carry the coverage counters, so every Verilator build is slower (the
  top-level testbench build is the longest step of CI). The decoder-core
  tests have no Verilator build and take no part, and the known failure
  `top_throughput/verilator-1` stops on its error without writing counts.
  `bxb_vnu_sortnet.sv` (20% of lines) and `bxb_cnp_lane.sv` (57%) stay
  below 90%, and no test or exclusion was added for them (verification,
  section 10.2).
- The interrupt test does not take the edge at which a register write is
  performed from the interface specification (section 9.1). It learns it
  from the writes whose edge `irq` shows and places the other writes there,
  which decides whether a W1C met a setting event at the same edge
  (verification, section 2.1).
- The wrapper property `p_host_reuse` of the ring proofs exists only in the
  proof, because the wrapper does not run in the simulator.
- The reset synchronizer's simulation model follows `rst_n` until the first
  assertion or clock edge, so that units started from a random state see a
  reset edge; synthesis takes the plain last stage.
- Mutant M06 is waived (every CNP lane loads its last flag from the same
  signal in the same cycle); the three equivalence proofs run outside CI.
- The register block writes one completion record at a time.
