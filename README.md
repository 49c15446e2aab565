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
| dv/model/ | fixed-point model (Python, NumPy, galois 0.4), floating-point EMS, GF(16) sum-product, encoder |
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

`.ci/run` installs the packages it needs and runs one make call, so that
every job shares the job slots of `nproc`:

```
make -k -j"$(nproc)" lint-bxb_top-bxb_top dec-rate-vectors tb-vectors-random tb-vectors dec-vectors codetab-vectors \
  enc-vectors vbuild-top_ref_ebn0 vbuild-cnp test-top_random lint mutants test elab coverage \
  formal-ecn-prove formal-rings-fetch formal-rings-cpl formal-rings-jobs
```

The main targets are listed below. doc/implementation.rst, section 6, gives
the order of the CI jobs and their times, and tools/README.rst the tools
behind each target.

| Target | Runs |
|---|---|
| `make test`, `make test-NAME`, `make vtest-NAME` | every test, or the simulator or Verilator seeds of one; known failures are reported apart |
| `make prun-NAME-SEED`, `make vrun-NAME-SEED` | one seed in the simulator or in Verilator |
| `make coverage`, `make formal`, `make mutants` | line, branch and cover point targets; every proof; every mutant row on a copy of the RTL |
| `make synth`, `make synth-units` | the three synthesis parts at 2.5 ns, ASAP7 slow corner; every unit alone |
| `make pnr`, `make pnr-NAME`, `make pnr-table` | every layout run with the proof of its routed netlist, one run, the table of the runs |
| `make gls-top`, `make gls-enc` | gate-level tests of the block at 4 lanes and of the encoder, from X |

`make synth` and then `make pnr` run as they are from a clean checkout, one
job at a time, and fail on any bound that a part or a layout run misses
(doc/implementation.rst, sections 1 and 2.2). The sign-off lays out the run
list faster, three runs at a time on two cores each:

```
make -j3 pnr PNR_CORES=2 SYN_THREADS=2 EQUIV_THREADS=2 EQUIV_RSS_GB=6
```

## Headline results

Each figure below names the make target that measured it.
doc/implementation.rst, section 7, gives every result in full.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| RTL against the model, EMS and min-max, all fields | no mismatching frame | no mismatch in any top-level test | `make test` |
| Fixed-point EMS FER at float FER 1e-2 | at most 2e-2 | 1.33e-2 at 1.802 dB, met | `make model-fer` |
| Fixed-point min-max FER at float FER 1e-2, nm 16 | at most 2e-2 | 1.40e-2 at 2.018 dB, met | `make -f dv/model/model.mk model-fer-mm` |
| Reference frame interval, 10 iterations | at most 4,500 cycles | 2,479.8 cycles, met; 2,520.5 with symbol output at K = 16 | `make test-top_throughput`, `make test-top_sym_throughput` |
| CNP interval | nm+4 | nm+4 in every case, met | `make test-cnp`, `make test-dec_rate` |
| CNP credit loop, GF(64), dc 8, nm 17 | at most 126 cycles | 112 (EMS), 108 (min-max), met; the directed hunt exceeds it in 28 of 32 cases | `make prun-cnp_nm17-1`, `make prun-cnp_hunt-1` |
| Encoder codeword interval, reference code | at most 192 cycles | 68.0 cycles | `make enc-rate` |
| Netlist slack of the three parts, 2.5 ns | slack ≥ 0 | +47.5 ps (top), +31.8 ps (VNU lane), +98.6 ps (CNP lane), met | `make synth` |
| Netlist slack of every unit alone | slack ≥ 0 | +6.4 ps or more, met | `make synth-units` |
| Layout at both corners, composing port budgets, reset release timed | no negative setup, hold, recovery or removal slack, every net routed, no router DRC | 46 of 46 runs met; worst WC setup +20.1 ps, worst BC hold +1.7 ps | `make pnr`, `make pnr-table` |
| Equivalence of the routed netlists | proved | 46 of 46 proved | `make pnr` |
| Gate-level tests from X | pass, control outputs known after reset | `top_ref_ebn0`, `top_minmax` and the encoder (synthesized and routed) pass | `make gls-top`, `make gls-enc` |
| Mutants, 66 rows | every row killed or proved equivalent, at most two waived | not met: 57 killed, 5 proved equivalent, 2 waived (M05, M06), M52 and M75 survive | `make mutants` |
| Line and branch coverage, cover points | 90% in every RTL file, every point hit | met: 99.1% of lines, 99.0% of branches, every cover point hit | `make coverage` |
| CI time, two CPUs | at most 100 minutes | not met: 105 min 5 s on 29af7cb | `.ci/run` under `taskset -c 0,1` |

## Release status

This is release 1.0 with the symbol soft output (`VERSION` 0x00010002). It
is signed off again on the RTL and layout settings of commit 2cfd8ee.
`make synth` meets 2.5 ns in all three parts, `make pnr` lays out all 46
runs within every bound at both corners and proves every routed netlist,
`make gls-top` and `make gls-enc` pass from X, and
CI passes (44 min 1 s on eight cores, beside layout runs).
doc/implementation.rst, section 9, lists the steps and how the layout was
run. Every feature of the requirements' first list, the min-max mode and
the symbol soft output are built, and no data corruption or hang is known.

## Known issues

The runs that fail today are listed in `dv/known_failures.txt`, and `make
test` reports them apart from new failures. doc/implementation.rst, section
8, gives each issue below in full.

- The decoder-core tests (`dec`, `dec_rate`) do not run in Verilator, because the C++ of the 16-lane core grows with the lanes and its compile did not finish.
- The throughput test fails in Verilator, because the 4-lane build there runs at a quarter of the rate. The 16-lane figure is measured in the simulator.
- The top-level testbench holds the synchronized reset high for its first nanosecond, because a flop whose reset starts low sees no edge in simulation.
- The synthesis parts meet 2.5 ns in the netlist (+47.5 ps top) while their layout estimates miss (−109.8 ps top), and the slack moves by tens of picoseconds with unrelated edits.
- The code-table response into the scheduler is logic on both sides of its border. It meets with its own border time, but bxb_dec alone misses by 166.8 ps if synthesis aims at 0.80 instead of 0.85, and no register was added there.
- `cnp_nm17` passes (112 cycles against 126) but stays out of `make test`, because its Verilator run, at three to four times its simulator time, would lengthen CI.
- The CNP unit test runs four lanes, so the 16-lane CNP is measured only through the issue-to-credit time of `make test-dec_rate` and `make test-dec_rate_mm`.
- The start values of the elementary step match in both modes, so only its proof sees their mode select, and only simulation checks the order of its entries.
- The gamma-31 rule for a message holding all q symbols cannot be observed, because such a message leaves no symbol that takes its gamma.
- No proof covers the offset bank choice or the min-max bit of a job, because the job-table proof leaves both offset tables free.
- The min-max offset table comes from 500 paired frames per offset, which resolves a FER difference of about 1.3e-2 only.
- The block is not laid out whole. bxb_top, bxb_dec, bxb_dec_path, bxb_vnu, bxb_cnp and bxb_cnp_lane lie in no run, because they hold instances and wiring only.
- The wrappers of the CNP lane's parameter sets (`syn/layout/bxb_lay_cnp_*`) repeat the lane's parameters by hand, so a change of the lane must be carried into them.
- The tie cells and buffers that synthesis puts on those levels and the wires between layout runs are timed only in synthesis, with wire loads by fan-out.
- The unit runs of bxb_dec, bxb_vnu and bxb_cnp leave their lane pins untimed, because those ports share the pins' border times, and only the top part of `make synth` times them.
- No netlist of the whole CNP lane is proved, and the lane part proof gave no answer.
- Proofs that hold clock gates run without the rule against pulses on clocks and resets, because the boxed gates give the checker several clocks.
- The vnu_lane and regs runs meet fast-corner hold only with hold repair margins of 15 and 5 ps, set per run because a 15 ps margin for every run left codetab with 1,296 router violations.
- The synthesized top part is proved on a proof-only run that keeps the units' ports and is not judged on slack, so the netlist of `make synth` is not the one proved.
- The elaboration check still flags reads whose index is wider than its array, so the proofs hold only while the tests keep those indices in range.
- Mutant M52 survives. It looks equivalent (it swaps the two readers of each ring), but its proof did not close in 14 minutes.
- Mutant M75 survives the `dec` test. It looks equivalent (it changes the count of an absent V1, which the VNU lane never reads), but its proof also passes on a copy with the change of M07, which `dec` kills, so the proof cannot see a change of the request fields and the row is not counted as equivalent.
- M49 is proved equivalent only under the bound that the window register of `bxb_cnp_dec` lies inside the U ring, which only simulation checks.
- The gate-level test of the block runs at 4 lanes (three `ref_ebn0` frames and the nine `minmax` jobs), because the 16-lane netlist would need about 13 to 14 GB.
- Verilator 5.052 counts no `if` arm that ends in a `return` inside a function, so three such arms are excluded from coverage with their other arm.
- Synthesis defines `SYNTHESIS`, so every parameter check now stands outside `ifndef SYNTHESIS`. A slang run of the testbench list stops on `dv/formal/bxb_regs_bind.sv`.
- A CNP lane holds 62,450 flops, above 40,000, because of its 192-entry input rings and the state of its 18 elementary steps.
- The CNP ring clock gates cover a row of 16 entries, because with one gate per entry the simulator failed internally and `make test-dec_rate` timed out.
- The VNU lane meets 2.5 ns only with synthesis aimed at 0.85 of the period, because a deeper pipeline would break the credit loop at nm 17.
- The credits never fill in the test codes of `make test-dec_rate` and `make test-dec_rate_mm`, so the interval at full credits is not measured in the decoder.
- Mutants M05 and M06 are waived, because their equivalence proofs do not close (M06 runs out of memory on one of its 186 partitions).
- `make formal-ecn-bmc` stays out of CI, the proofs read the clock gate model and not the ASAP7 cell, and the ring proofs are safety proofs only.
- The DMA read FIFO, the job queue memory, the fetch buffers of the register file and the scheduler's code tables are left on the free-running clock.
- A code whose first parity column has three blocks of distinct shifts is not encodable, even when its first-parity circulant is invertible.
- The EMS offset table is swept with 500 paired frames per offset, which resolves a FER difference of about 1.3e-2 only.
- At an iteration limit of one or two, the load of a 576-symbol code at nm 32 (1,183 cycles) is not hidden, and such limits were not measured.
- Verilator 5.052 keeps one past value for every generate copy of `$rose`, so the CNP lane's message check takes its rise from a register.
- The interrupt test learns the edge at which a register write is performed from `irq`, instead of taking it from the interface specification.
- A `random` run can exceed the 20-minute run limit of the make target on a heavily loaded machine (one run took 22 minutes).
- `random` at seed 103, outside its seed list, fails its own check that limits 1 and 32 were both decoded, because its stimulus spent every limit-1 job on errors and aborts.
- The register block writes one completion record at a time.
- CI on two CPUs takes 105 min 5 s with the symbol output, above its 100 minutes, after two attempts (doc/implementation.rst, section 6.5).
- A job without `SYM_OUT` whose load trails the readout of a flagged job starts 576 cycles later than behind a job without the flag (reference code, K = 16).
- A job with `HARQ_OUT` does not trail a readout of its half but waits for its end (`top_sym_mix` places one there).
- An abort of a flagged job between its stop and its soft pass gives `ABORTED`, while one of an unflagged job after its stop is ignored.
- The readout request reaches the intrinsic RAMs without a register, and the wire between its two layout runs is timed only in synthesis.
- The release of an aborted load can wait until the readout passes the symbol held at its trailing gate.
- An abort in the cycle in which its job changes place cannot be aimed from the ports for decode jobs. `abort_enc` covers encode jobs.
- The credits do not cover the credit loop on every input. The hunt exceeds the budget in 28 of 32 cases, and both of its runs are known failures.
- The lane's `in_base` (the control's `beat_base`) is read only by the lanes' assertions, so synthesis removes it.
- The DR-53 lag bound is proved for one step at GF(16) and nm 4, not for the chain of steps, whose bound is argued in the microarchitecture.
- `bxb_dma_split.sv` still casts its burst length with a literal width (`4'(run - 1'b1)`), because mutant M09 is written on that text.
- The memory model never returns EXOKAY, so the DMA's handling of it was read, not simulated.
- The `regs` test compares the offset table with the same constant that the design loads, so only its placement and reset load are checked.
