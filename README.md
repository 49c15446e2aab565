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
- Min-max check nodes per decode job (descriptor flag `MIN_MAX`): each
  elementary step takes the maximum of its two LDRs instead of their sum, and
  gamma is the last LDR plus offset_mm(q, nm) from a second offset table.
  Variable nodes, schedule, memories and formats are shared with EMS, and jobs
  of both modes can follow each other back to back.
- Layered schedule with per-node hazard tracking, incremental syndrome, early
  stop, 1 to 32 iterations, CRC-32 over the information bytes.
- Puncturing, shortening (forced symbols) and HARQ soft combining into a
  separate 8-bit soft output buffer.
- Systematic encoder for block dual-diagonal codes whose first-parity
  circulant has one term, or two invertible terms, at one circulant row per
  cycle back to back. The encodable flag and the solve constants are derived
  in hardware at commit.
- Symbol soft output for iterative demapping (descriptor flag `SYM_OUT`):
  after its last iteration a decode job writes, per symbol, the count, gamma
  and first K entries of its extrinsic list E(n), the merge of its final
  check-to-variable messages without the intrinsic, in both modes. The lists
  are read out while the next frame decodes, and the load after it trails the
  readout symbol by symbol.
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
| dv/gls/ | shells that run the encoder unit test and top-level tests on synthesized netlists |
| doc/ | specification: interface, algorithm, microarchitecture, design review, verification, implementation and sign-off |
| sw/ | register header |
| syn/ | constraints, timing models of black boxes, synthesis report reader and layout settings |
| tools/ | commands of the synthesis, layout, simulation and equivalence tools |

## Running

CI runs one make call, so that every job shares the job slots of `nproc`:

```
make -k -j"$(nproc)" lint-bxb_top-bxb_top dec-rate-vectors tb-vectors-random tb-vectors dec-vectors codetab-vectors \
  enc-vectors vbuild-top_ref_ebn0 vbuild-cnp test-top_random lint mutants test elab coverage \
  formal-ecn-prove formal-rings-fetch formal-rings-cpl formal-rings-jobs
```

`.ci/run` installs the packages it needs and runs the checks. The order of
its jobs, the split of the seeds between the simulator and Verilator and the
time per kind of job are given in doc/implementation.rst, section 6. The
main targets are listed below.

| Target | Runs |
|---|---|
| `make test` | every seed of every test in its simulator, and the model tests; known failures are reported apart |
| `make test-NAME` | the simulator seeds of one unit or top-level test (`top_NAME`) |
| `make vtest-NAME` | the Verilator seeds of one test |
| `make prun-NAME-SEED`, `make vrun-NAME-SEED` | one seed in the simulator or in Verilator |
| `make coverage` | merges the line, branch and cover point counts of every Verilator run and checks them against the targets, file by file |
| `make formal` | every proof |
| `make mutants` | every mutant row, each on a copy of the RTL |
| `make synth` | synthesis of the three parts at 2.5 ns, ASAP7 slow corner |
| `make synth-units`, `make synth-ecn` | every unit alone, the elementary step alone |
| `make pnr` | every layout run, then the table of runs |
| `make pnr-NAME` | one layout run, with the proof of its routed netlist |
| `make pnr-table` | the table of the runs as they stand, without running them |
| `make equiv` | the proofs of the routed netlists, then those of the synthesized parts |
| `make gls-top` | `top_ref_ebn0` and `top_minmax` on the synthesized netlist of the block at 4 lanes |
| `make gls-enc` | the encoder unit test on the synthesized or routed encoder netlist |

The sign-off lays out the run list two runs at a time on two cores each:

```
make -j2 pnr PNR_CORES=2 SYN_THREADS=2 EQUIV_THREADS=2 EQUIV_RSS_GB=7
```

tools/README.rst lists the tools behind each target and their versions.

## Headline results

The figures below were measured on this design with the make target named
beside each. doc/implementation.rst, section 7, gives each in full.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| RTL against the model, EMS, all fields | no mismatching frame | no mismatch in any top-level test (`top_fields` 12 frames, `top_ref_ebn0` 21) | `make test-top_fields`, `make test-top_ref_ebn0` |
| RTL against the model, min-max, all fields | no mismatching frame | no mismatch in `top_minmax`, `top_mode_switch`, `top_random` and `dec_rate_mm` (562,176 lane messages) | `make test-top_minmax`, `make test-top_mode_switch`, `make test-top_random`, `make test-dec_rate_mm` |
| Fixed-point min-max FER at float FER 1e-2, nm 16 | at most 2e-2 | 1.40e-2 at 2.018 dB (float min-max 9.3e-3), met | `make -f dv/model/model.mk model-fer-mm` |
| Float EMS to min-max gap at FER 1e-2 | reported | 0.215 dB (2.018 dB against 1.802 dB) | `make -f dv/model/model.mk model-fer-mm` |
| CNP interval, min-max, rate and stall cases | nm+4 | nm+4 in every case, met; worst credit loop 106 against 126 (GF(64), nm 17) | `make test-cnp`, `make vtest-cnp`, `make vrun-cnp-2` |
| CNP credit loop, GF(64), dc 8, nm 17, per mode | at most 126 cycles | 112 (EMS) and 108 (min-max), met | `make prun-cnp_nm17-1` |
| Issue interval at the scheduler, min-max | nm+4 | nm+4 in every interval, met; issue to credit up to 143 against 216 | `make test-dec_rate_mm` |
| Reference frame interval, 10 iterations | at most 4,500 cycles | 2,479.8 cycles, 2,480.2 with the RTL before the symbol output on the same testbench and vectors | `make test-top_throughput` |
| Symbol output against the model, all fields, both modes | every entry, count and gamma | no mismatch in `top_sym_out` (11 jobs), `top_sym_small`, `top_sym_abort`, `top_sym_mix`, `top_random` and `dec` (448 records a seed) | `make test-top_sym_out`, `make test-top_sym_small`, `make test-dec` |
| Reference frame interval with symbol output, K = 16, 10 iterations | at most 4,500 cycles | 2,520.5 cycles, met | `make test-top_sym_throughput` |
| Load trailing a readout (reference code, K = 16) | measured | 576 cycles later start than behind a job without the flag; readout 0.98 beats a cycle | `make test-top_sym_mix` |
| Interval at K = nm = 32, N = 576, four iterations | measured | 2,928.5 cycles; readout 0.99 beats a cycle | `make test-top_sym_mix` |
| Fixed-point EMS FER at float FER 1e-2 | at most 2e-2 | 1.33e-2 at 1.802 dB (float EMS 1.07e-2), met | `make model-fer` |
| Encoder codeword interval, reference code | at most mb·Z = 192 cycles | 68.0 cycles | `make enc-rate` |
| CNP interval, dc = 8, stall case, mean and worst | nm+4 = 36 | 36, 36 | `make test-cnp` |
| CNP interval, dc = 8, duplicate-heavy, nm 4 to 32 | nm+4 | nm+4 in every case (8, 16, 21, 24, 28, 36) | `make test-cnp` |
| CNP interval, dc 4 to 7, duplicate-heavy | nm+4 | 8 and 36 | `make test-cnp` |
| CNP credit loop, directed hunt | at most the credits times nm+4 | not met in 28 of 32 cases; longest 230 against 216, 161 against 126 at nm 17 | `make prun-cnp_hunt-1` |
| CNP credit loop, GF(64), dc 8, nm 17, duplicate-heavy | at most 126 | 112 | `make prun-cnp_nm17-1` |
| Issue interval at the scheduler, dc = 8 | nm+4 | nm+4 in every interval of every case | `make test-dec_rate` |
| Issue interval at the scheduler, full-credit codes | nm+4 | nm+4 in every hazard-free interval (21, 36) | `make test-dec_rate` |
| Issue to credit at the scheduler | at most the credits times nm+4 | 65 to 122 cycles against 96 to 216 at dc = 8, met; the credits never fill | `make test-dec_rate` |
| Random regression | every job and codeword checked | passes, seed 3 in the simulator and seeds 1 and 2 in Verilator, 18 to 21 codewords a seed | `make test-top_random`, `make vtest-top_random`, `make vrun-top_random-2` |
| Netlist slack of every part, 2.5 ns | slack ≥ 0 | met on 3487533: +54.4 ps (top), +45.3 ps (VNU lane), +82.0 ps (CNP lane) | `make synth` |
| Netlist slack of every unit alone | slack ≥ 0 | +162.8 ps or more, met | `make synth-units`, `make synth-unit-bxb_codetab` |
| Elementary step alone | slack ≥ 0 | +517.2 ps, met | `make synth-ecn` |
| Flops behind a clock gate | | 1,112,839 of 1,265,179 (88.0%) on 3487533 | `make synth` |
| One CNP lane, flops | below 40,000, or the reason in the microarchitecture | 62,450, reason in the microarchitecture, section 2.3.8 | `make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f` |
| Mutants, 66 rows | every row killed or proved equivalent, at most two waived | not met: 57 killed, 6 proved equivalent, 2 waived (M05, M06), M52 survived | `make mutants`, `make mutant-M07`, `make mutant-M50` to `make mutant-M76`, `make mutant-proof-M49`, `make mutant-proof-M53`, `make mutant-proof-M60`, `make mutant-proof-M75` |
| Ring proofs | proved | proved, unbounded | `make formal-rings-fetch`, `make formal-rings-cpl`, `make formal-rings-jobs` |
| Elementary step proof, both modes, with the lag bound of each entry | proved | proved, unbounded, with the step's clock gates | `make formal-ecn-prove` |
| Line and branch coverage, cover points | 90% in every RTL file, every point hit | met on 3e6edf4: 99.0% of lines, 98.9% of branches, every cover point hit | `make coverage` |
| CI time, 8 cores | at most 30 minutes | 14 min 56 s on 3e6edf4 before the symbol output, met, passed, nothing else running; not measured since | `.ci/run` |
| CI time, two CPUs | at most 100 minutes | not met with the symbol output: passed in 105 min 5 s on 29af7cb (12,422 CPU-s); 56 min 33 s on 3e6edf4 before it | `.ci/run` under `taskset -c 0,1` |
| Layout at both corners | no negative setup or hold slack, every net routed, no router DRC | met in all 29 runs on 3487533 in one command; worst +192.0 ps WC setup, +1.1 ps BC hold | `make -j2 pnr` (command above), `make pnr-table` |
| Equivalence of the routed netlists | proved | met: all 29 proved on 3487533 | `make equiv`, `make equiv-NAME` |
| Equivalence of the synthesized parts (outside the release) | proved | not met: 12 of 15 jobs proved; CNP unit, boxed top and CNP lane part no answer | `make equiv-synth` |
| Gate-level test from X | passes, control outputs known after reset | met on 3487533: `top_ref_ebn0` and `top_minmax` at 4 lanes, encoder (87 codewords) synthesized and routed | `make gls-top`, `make gls-enc` |

## Release status

This is release 1.0. It is signed off on commit 3487533: `make synth`
meets 2.5 ns in every part, `make pnr` routes all 29 runs clean at both
corners with no negative slack, `make equiv` proves every routed netlist,
and `make gls-top` and `make gls-enc` pass from X. CI passed in 56 min 33 s
on two CPUs and 14 min 56 s on eight cores. The steps and their figures
are listed in doc/implementation.rst, section 9. The release has every
feature listed above but the symbol soft output, and no data corruption or
hang is known.

The symbol soft output follows release 1.0 and raises `VERSION` to
0x00010002 (minor version 2). It passes every top-level and unit test and
its mutant rows, every changed unit meets 2.5 ns alone, and the layout runs
of its changed modules route clean at both corners with their netlists
proved (doc/implementation.rst, sections 1.3 and 2.3). Its mutant rows are
killed or proved equivalent, and coverage stays at its targets. CI passes
but takes 105 min 5 s on two CPUs, above its 100 minutes. The whole block
was not synthesized again, and the gate-level tests were not run on it.

## Known issues

The runs that fail today are listed in `dv/known_failures.txt`, and `make
test` reports them apart from new failures. doc/implementation.rst, section
8, gives each issue below in full.

- The decoder-core tests (`dec`, `dec_rate`) do not run in Verilator, because the C++ of the 16-lane core grows with the lanes and its compile did not finish.
- The throughput test fails in Verilator, because the 4-lane build there runs at a quarter of the rate. The 16-lane figure is measured in the simulator.
- The top-level testbench holds the synchronized reset high for its first nanosecond, because a flop whose reset starts low sees no edge in simulation.
- The top synthesis part meets 2.5 ns by 54.4 ps on 3487533, and its slack moves by tens of picoseconds with unrelated edits.
- `cnp_nm17` passes (112 cycles against 126) but stays out of `make test`, because its Verilator run, at three to four times its simulator time, would lengthen CI.
- The CNP unit test runs four lanes, so the 16-lane CNP is measured only through the issue-to-credit time of `make test-dec_rate` and `make test-dec_rate_mm`.
- The start values of the elementary step match in both modes, so only its proof sees their mode select, and only simulation checks the order of its entries.
- The gamma-31 rule for a message holding all q symbols cannot be observed, because such a message leaves no symbol that takes its gamma.
- No proof covers the offset bank choice or the min-max bit of a job, because the job-table proof leaves both offset tables free.
- The min-max offset table comes from 500 paired frames per offset, which resolves a FER difference of about 1.3e-2 only.
- The block is not laid out whole. bxb_top, bxb_dec, bxb_dec_path, bxb_vnu, bxb_cnp and bxb_cnp_lane lie in no run, because they hold instances, wiring and a few gates only.
- The gates of those levels and the wires between layout runs are timed only in synthesis, with wire loads by fan-out.
- The unit runs of bxb_dec, bxb_vnu and bxb_cnp leave their lane pins untimed, because those ports share the pins' border times, and only the top part of `make synth` times them.
- No netlist of the whole CNP lane is proved. The front end is laid out at 3 of its 18 parameter sets, and the lane part proof gave no answer.
- Proofs that hold clock gates run without the rule against pulses on clocks and resets, because the boxed gates give the checker several clocks.
- The perm run misses fast-corner hold by FIGURE with its 15 ps hold repair margin (7.4 ps at 25 ps), because its clock tree outruns the input hold budget and its late inputs leave hold buffers little setup time.
- The vnu_lane and regs runs meet fast-corner hold only with hold repair margins of 15 and 5 ps, set per run because a 15 ps margin for every run left codetab with 1,296 router violations.
- The synthesized top part is proved on a proof-only run that keeps the units' ports and is not judged on slack, so the netlist of `make synth` is not the one proved.
- The elaboration check still flags reads whose index is wider than its array, so the proofs hold only while the tests keep those indices in range.
- Mutant M52 survives. It looks equivalent (it swaps the two readers of each ring), but its proof did not close in 14 minutes.
- M49 is proved equivalent only under the bound that the window register of `bxb_cnp_dec` lies inside the U ring, which only simulation checks.
- The gate-level test of the block runs at 4 lanes (three `ref_ebn0` frames and the nine `minmax` jobs), because the 16-lane netlist would need about 13 to 14 GB.
- Verilator 5.052 counts no `if` arm that ends in a `return` inside a function, so three such arms are excluded from coverage with their other arm.
- Synthesis defines `SYNTHESIS`, so every parameter check now stands outside `ifndef SYNTHESIS`. A slang run of the testbench list stops on `dv/formal/bxb_regs_bind.sv`.
- A CNP lane holds 62,450 flops, above 40,000, because of its 192-entry input rings and the state of its 18 elementary steps.
- The CNP ring clock gates cover a row of 16 entries, because with one gate per entry the simulator failed internally and `make test-dec_rate` timed out.
- The VNU lane meets 2.5 ns only with synthesis aimed at 0.85 of the period, because a deeper pipeline would break the credit loop at nm 17.
- The credits never fill in the test codes of `make test-dec_rate` and `make test-dec_rate_mm`, so the interval at full credits is not measured in the decoder.
- Mutants M05 and M06 are waived, because their equivalence proofs do not close (M06 runs out of memory on one of its 186 partitions). The proof of M75 closed in 28 of its 30 minutes on a loaded machine.
- `make formal-ecn-bmc` stays out of CI, the proofs read the clock gate model and not the ASAP7 cell, and the ring proofs are safety proofs only.
- The DMA read FIFO, the job queue memory, the fetch buffers of the register file and the scheduler's code tables are left on the free-running clock.
- A code whose first parity column has three blocks of distinct shifts is not encodable, even when its first-parity circulant is invertible.
- The EMS offset table is swept with 500 paired frames per offset, which resolves a FER difference of about 1.3e-2 only.
- At an iteration limit of one or two, the load of a 576-symbol code at nm 32 (1,183 cycles) is not hidden, and such limits were not measured.
- Verilator 5.052 keeps one past value for every generate copy of `$rose`, so the CNP lane's message check takes its rise from a register.
- The interrupt test learns the edge at which a register write is performed from `irq`, instead of taking it from the interface specification.
- A `random` run can exceed the 20-minute run limit of the make target on a heavily loaded machine (one run took 22 minutes).
- The register block writes one completion record at a time.
- CI on two CPUs takes 105 min 5 s with the symbol output, above its 100 minutes, after two attempts (doc/implementation.rst, section 6.5).
- A job without `SYM_OUT` whose load trails the readout of a flagged job starts 576 cycles later than behind a job without the flag (reference code, K = 16).
- A job with `HARQ_OUT` does not trail a readout of its half but waits for its end (`top_sym_mix` places one there).
- An abort of a flagged job between its stop and its soft pass gives `ABORTED`, while one of an unflagged job after its stop is ignored.
- A job aborted after the rate matcher finished, while the intrinsic unit drains its load, can report `SOFT_OUT_FULL` 1 against interface section 3.2, and no test aims an abort there.
- The readout request reaches the intrinsic RAMs without a register, and the wire between its two layout runs is timed only in synthesis.
- The release of an aborted load can wait until the readout passes the symbol held at its trailing gate.
- An abort in the cycle in which its job changes place cannot be aimed from the ports for decode jobs. `abort_enc` covers encode jobs.
- The credits do not cover the credit loop on every input. The hunt exceeds the budget in 28 of 32 cases, and both of its runs are known failures.
- The lane's `in_base` (the control's `beat_base`) is read only by the lanes' assertions, so synthesis removes it.
- The DR-53 lag bound is proved for one step at GF(16) and nm 4, not for the chain of steps, whose bound is argued in the microarchitecture.
- `bxb_dma_split.sv` still casts its burst length with a literal width (`4'(run - 1'b1)`), because mutant M09 is written on that text.
- The memory model never returns EXOKAY, so the DMA's handling of it was read, not simulated.
- The `regs` test compares the offset table with the same constant that the design loads, so only its placement and reset load are checked.
