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
| dv/gls/ | shell that runs the encoder unit test on the synthesized netlist |
| doc/ | specification: interface, algorithm, microarchitecture, design review, verification |
| sw/ | register header |
| syn/ | constraints, synthesis report reader and layout settings |
| tools/ | commands of the synthesis, layout, simulation and equivalence tools |

## Running

CI runs one make call, so that every job shares the job slots of `nproc`:

```
make -k -j"$(nproc)" lint-bxb_top-bxb_top dec-rate-vectors tb-vectors-random tb-vectors dec-vectors codetab-vectors \
  enc-vectors vbuild-top_ref_ebn0 vbuild-cnp test-top_random lint mutants test elab coverage \
  formal-ecn-prove formal-rings-fetch formal-rings-cpl formal-rings-jobs
```

The `bxb_top` lint, which peaks at about 6.5 GB, starts first beside the
test vectors (at most 1 GB), whose generation takes longer. On two CPUs it
therefore does not run beside a large Verilator build, whose verilation and
compile jobs take up to 2.8 GB each. The two largest builds follow, then the
mutants, and the test runs come last, so that the run ends on short jobs and
both CPUs stay busy to the end.

CI leaves out three runs that other targets cover:

- `make lint` lints the shipped build, `bxb_top`, in full with Verilator and
  slang, but not the `bxb_cnp` and `bxb_dec` builds alone. The `bxb_top` lint
  reads their modules at the same configuration (`CFG_DEFAULT`). Only the tag
  type of `bxb_cnp` differs, an 8-bit vector in its own build and the
  decoder's group tag in `bxb_top`. `make lint-bxb_cnp-bxb_cnp` and `make
  lint-bxb_dec-bxb_dec` still lint them alone.
- `make formal-ecn-bmc` is not run. It reads the same files with the same
  script, assumptions and assertions as `make formal-ecn-prove`, which proves
  every one of them unbounded by induction, so the 16-step check finds
  nothing that the proof does not. `make formal` runs both.
- Each seed of a test runs in one simulator only, and every test runs in
  both. Verilator runs every seed of a top-level test but the last, and the
  first seed of a unit test unless the test names others (`NAME_VSEEDS`).
  The simulator runs the remaining seeds, and a test of one seed runs in
  both. Only the Verilator runs count coverage.

The split of the seeds is listed below. The `dec` test runs every seed in
both, because the simulator alone builds its 16-lane core and its Verilator
runs are known failures.

| Test | Simulator | Verilator |
|---|---|---|
| `top_random` | 3 | 1, 2 |
| `top_bus_errors`, `top_reset`, `top_abort`, `top_irq` | 2 | 1 |
| the other nineteen top-level tests | 1 | 1 |
| `cnp` | 1, 2 | 3 |
| `ecn` | 1, 3 | 2 |
| `enc` | 2 | 1 |
| `enc_smoke` | 2 to 5 | 1 |
| `prim_rst_sync` | 2 to 8 | 1 |
| `dec` | 1, 2, 3 | 1, 2, 3 (not built) |
| `dec_rate` | 1 | 1 (not built) |
| the other 25 unit tests | 2, 3 | 1 |

The Verilator seeds of the unit tests were chosen from the counts of every
seed of two earlier runs, one of them on this RTL. Merged, the counts of the
seeds above gave the same line, branch and cover point counts in every file as
those of all seeds. Seed 1 of `ecn` misses a branch that seed 2 takes. Seed 3
of `cnp` covers all that seeds 1 and 2 do, and a `cnp` seed runs three to four
times as long in Verilator as in the simulator.

Verilator compiles the C++ of the unit test builds at -O0, and that of the
CNP unit test and the shared top-level build at -O1 (`VERILATOR_VMAKE` and
`NAME_VMAKE`), in `nproc` files of each kind (`VERILATOR_GROUPS`), as measured in
doc/verification.rst, section 10.3.

`make test-NAME` runs the simulator seeds of one unit or top-level test
(`top_NAME`) and `make vtest-NAME` its Verilator seeds. `make prun-NAME-SEED`
and `make vrun-NAME-SEED` run any one seed in either. The Verilator builds
count line, branch and cover point coverage, and `make coverage` merges the
counts of every Verilator run and checks them against the targets, file by
file. `make formal` runs every proof. The implementation flow is `make synth`
(the three parts below), `make synth-units` (every unit alone), `make
synth-ecn`, `make pnr`, `make equiv` and `make gls-enc` (see Synthesis and
Layout below). tools/README.rst lists the tools behind each target and their
versions. `.ci/run` installs the packages it needs and runs the checks.

## Measured results

The figures below were measured on this design with the make target named
beside each.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| RTL against the fixed-point model on every message entry, decision and iteration count, all three fields | no mismatching frame | no mismatch in any top-level test; `top_fields` compares 12 frames over GF(16), GF(64) and GF(256) (1,464 VNU-output and 1,464 message-write port messages), `top_ref_ebn0` 21 frames (3,420 each) | `make test-top_fields`, `make test-top_ref_ebn0` |
| RTL against the fixed-point model in min-max mode on every message entry, decision and iteration count, all three fields | no mismatching frame | no mismatch: `top_minmax` (six min-max jobs over GF(16) at nm = q and with offset_mm 15 and saturated LDRs, GF(64) with a written offset_mm, GF(256) at nm 32), `top_mode_switch` (nine jobs alternating EMS and min-max back to back, the next frame loading), `top_random` with the mode drawn per decode job, and `dec_rate_mm` (562,176 lane messages) | `make test-top_minmax`, `make test-top_mode_switch`, `make test-top_random`, `make test-dec_rate_mm` |
| Fixed-point min-max FER where the floating-point min-max has FER 1e-2, reference code, nm 16, 3,000 frames | at most 2e-2 | 1.40e-2 at 2.018 dB (float min-max 9.3e-3), offset_mm 3 from the full sweep | `make -f dv/model/model.mk model-fer-mm` |
| Gap between the floating-point EMS and min-max curves at FER 1e-2, reference code | reported | min-max needs 0.215 dB more (2.018 dB against 1.802 dB) | `make -f dv/model/model.mk model-fer-mm` |
| CNP interval in min-max mode, every rate case of the CNP test and the min-max stall case (four symbols of a two-dimensional subspace at LDRs 0 to 3, GF(64), nm 32) | nm+4 | nm+4 in every case on seeds 1 to 3; the stall case does not stall the CNP (36 cycles, credit loop 159 against 216); worst credit loop 106 against 126 at GF(64), nm 17 (seed 2 in Verilator run as well, on 9ad9760) | `make test-cnp`, `make vtest-cnp`, `make vrun-cnp-2` |
| CNP credit loop at GF(64), dc 8, nm 17, 24 repeats of 50 checks per mode | at most 6 × 21 = 126 cycles | 112 cycles (EMS) and 108 (min-max) on 9ad9760 | `make prun-cnp_nm17-1` |
| Issue interval at the scheduler in min-max mode, dc = 8 and the full-credit codes | nm+4 | nm+4 in every counted interval; issue to credit up to 143 cycles against 216 (GF(64), nm 32) on 9ad9760; the credits never fill | `make test-dec_rate_mm` |
| Reference frame interval, 10 iterations, next frame loading | at most 4,500 cycles | 2,458.3 cycles | `make test-top_throughput` |
| Fixed-point FER where the floating-point EMS has FER 1e-2, 3,000 frames | at most 2e-2 | 1.33e-2 at 1.802 dB (float EMS 1.07e-2), offset table of this release | `make model-fer` |
| Encoder codeword interval, reference code back to back, at the top's ports, no decode traffic | at most mb·Z = 192 cycles | 68.0 cycles | `make enc-rate` |
| CNP interval, dc = 8, stall case (GF(64), nm 32), mean and worst over 50 checks | nm+4 = 36 | 36, 36 | `make test-cnp` |
| CNP interval, dc = 8, duplicate-heavy inputs at nm 4, 12, 17, 20, 24, 32 in every field that allows them, worst over 50 checks | nm+4 | nm+4 in every case (8, 16, 21, 24, 28, 36) | `make test-cnp` |
| CNP interval, dc 4 to 7, duplicate-heavy inputs at nm 4 and 32, worst over 50 checks | nm+4 | 8 and 36 | `make test-cnp` |
| CNP credit loop, directed hunt at nm 17 to 20, 24 and 32, dc 6 to 8, both modes, eight input kinds, 7,168 checks | at most the credits times nm+4 | not met in 28 of 32 cases: longest loop 230 against 216 (EMS, GF(256), nm 32), 161 against 126 at nm 17 (stall kind); the kinds of the rate cases within budget; the min-max cases at nm 24 and 32 met | `make prun-cnp_hunt-1` |
| CNP credit loop, GF(64), dc 8, nm 17, duplicate-heavy, 24 repeats per mode | at most 126 | 112 | `make prun-cnp_nm17-1` |
| Issue interval at the scheduler, dc = 8, nm 4, 12, 17, 20, 24, 32 in every field that allows them, 63 hazard-free intervals per case | nm+4 | nm+4 in every interval of every case | `make test-dec_rate` |
| Issue interval at the scheduler, full-credit codes (dc 6 and 7, Z = 16), nm 17 and 32, GF(64) and GF(256) | nm+4 | nm+4 in every hazard-free interval (21, 36) | `make test-dec_rate` |
| Issue to credit at the scheduler | at most the credits times nm+4 | 65 to 122 cycles against 96 to 216 at dc = 8; at most five checks in flight (GF(64), nm 17, dc 7) with 92 cycles against 126; the six credits never fill (on 9ad9760) | `make test-dec_rate` |
| Random regression with decode and encode jobs, aborts, bus errors and code swaps | every job and codeword checked | seed 3 passes in the simulator and seeds 1 and 2 in Verilator, as CI splits them (seeds 1 and 2 passed in the simulator and seed 3 in Verilator in earlier runs of this release), 18 to 21 codewords per seed, each checked by galois | `make test-top_random`, `make vtest-top_random`, `make vrun-top_random-2` |
| Full-size block, ASAP7 slow corner, 2.5 ns, netlist slack of every part | slack ≥ 0 | +54.4 ps (top, on c4714dc; −121.2 ps on d26d2eb on a path of the DMA read unit from `drain_ptr` through the drain arbiter to `issued`, before the last-beat test of each client was formed beside its request; +60.2 ps on 30ac7af and +12.2 ps on f823861, with the merged terms of the code-table solve registered ahead of their logs, against −19.0 ps on f38bd56), +45.3 ps (VNU lane) and +124.2 ps (CNP lane with the 192-entry input rings on 9ad9760, +6.2 ps layout estimate; +124.8 ps and +22.9 ps with 160 entries) with the min-max mode; before the min-max mode +68.5 ps (top, on 95f499b), +77.8 ps (VNU lane) and +54.7 ps (CNP lane) | `make synth-part-bxb_top`, `make synth-part-bxb_vnu_lane`, `make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f` |
| Every unit alone, ASAP7 slow corner, 2.5 ns, netlist slack with the SDC's port budgets | slack ≥ 0 | +162.8 ps or more in every unit (table below), bxb_codetab measured again on f823861 | `make synth-units`, `make synth-unit-bxb_codetab` |
| Elementary step alone, ASAP7 slow corner, 2.5 ns | slack ≥ 0 | +517.2 ps with the min-max mode (+512.0 ps before it) | `make synth-ecn` |
| Flops behind a clock gate, whole block | | 1,059,244 of 1,207,228 (87.7%) | `make synth` |
| One CNP lane, flops | below 40,000, or the reason in the microarchitecture | 62,450 with the 192-entry input rings (`make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f` on 9ad9760); 59,078 before (`make synth-part-bxb_cnp_lane`) | `make synth SYN_TOP=bxb_cnp_lane SYN_F=rtl/bxb_cnp.f` |
| Mutants, 51 rows | every row killed or proved equivalent, at most two waived | not met: 43 killed, 3 proved equivalent, 2 waived, 3 survived (M52, M53, M60, known issues); M50 to M61 drawn over the lines changed since 5959d5a; M42 to M47 over the min-max lines on a03f6c5; M41 and M48 removed because they do not build, and their replacement M49 proved equivalent under the bound of the U window | `make mutants`, `make mutant-M50` to `make mutant-M61`, `make mutant-proof-M49` |
| Ring proofs (fetch and completion rings, and the job table between them) | proved | proved, unbounded | `make formal-rings-fetch`, `make formal-rings-cpl`, `make formal-rings-jobs` |
| Elementary step at GF(16), nm = 4, EMS and min-max checks in any order: sorted, distinct, within nm+4 cycles, each entry the value of one pair, entry k of a check loaded in cycle S written by S + 2 + k + d + w (d duplicates, w cycles without an extraction, each a wait for an operand entry) | proved | proved, unbounded (induction), with the step's clock gates, 17 to 28 s | `make formal-ecn-prove` |
| RTL line and branch coverage, with every cover point of the test plan | 90% of lines and of branches in every RTL file, every point hit | 99.0% of lines (3,711 of 3,749) and 98.9% of branches (1,163 of 1,176) on commit b347b37; every file at 90% or more (lowest: `bxb_ratemat.sv` 91.0% of lines, `bxb_codetab_enc.sv` 91.7% of branches), `bxb_cnp_ctl.sv`, `bxb_vnu_tags.sv`, `bxb_regs.sv` and `bxb_regs_jobs.sv` at 100%; all 22 cover points hit; 408 lines and branches excluded with their reasons, most of them assertion code under `ifndef SYNTHESIS`, which grew with the checks of this release | `make coverage` in `.ci/run` |
| CI time, 8 cores | at most 30 minutes | 29 min 21 s (met) on a fresh clone of 78692ea with an empty HOME, two simulator runs of another checkout beside it for its last ten minutes; every check passed but `top_random` seed 3, which failed on a testbench count of unwritten codeword bytes that included model bytes equal to the canary (fixed after that run); before it 36 min 30 s (not met) on commit 8b87beb with the min-max tests, one Verilator build of another checkout running beside it; every test, proof, lint and mutant passed there, and coverage failed only on an exclusion whose line had moved down by one (fixed in 209a642, the report on the same counts then passes); before the min-max mode 22 min 14 s (met), passed, on commit b347b37 with nothing else running; 39 min 25 s before the cuts | `.ci/run` |
| CI time, two CPUs | at most 100 minutes | 78 min 40 s (met), passed, on commit 89de4ab, with cores 2 to 7 loaded by layout runs and other simulations throughout (load average 5 to 33); 104 min 57 s on commit 54017c8 before the unit seed split, and part of the gain is the machine (table below) | `.ci/run` under `taskset -c 0,1` |
| Layout at both corners, every net routed, no router DRC violation | no negative setup or hold slack at WC and BC | 29 runs: 25 on dfd3655, of which the 13 that the min-max mode reaches were made again on 4919bdd, 2fed4f0 and a03f6c5, and the four CNP lane leaf runs cnp_front, cnp_front_fwd, cnp_front_merge and cnp_beat on bf15c58, 1be2f11 and 4b09a1a (tables below): every net routed and no router DRC violation in any run; every run meets setup and hold at both corners, perm with its 15 ps hold margin (BC hold +10.9 ps). The whole CNP lane (run cnp_lane, 432,472 cells on 2fed4f0, +526.1 / +33.4 ps WC and +1,160.9 / +3.2 ps BC) left the list when its logic moved into leaves | `make pnr`, `make pnr-NAME` |
| Equivalence of every routed netlist and of the synthesized netlist of every part | proved | Every routed netlist of the 29 runs proved: 25 on dfd3655 and again on the commits that made them again, and cnp_front, cnp_front_fwd, cnp_front_merge and cnp_beat in 32, 37, 14 and 12 s. The routed whole lane (run cnp_lane, no longer in the list) gave no answer in 1,182 s, twice. Of the parts on dfd3655, the VNU lane proved and the CNP lane no answer (not run again after the split); the top part, proved unit by unit, 8 of 13 jobs proved and 5 no answer (listed in the known issues) | `make equiv`, `make equiv-NAME`, `make equiv-synth`, `make equiv-part-bxb_top` |
| Gate-level test of the synthesized netlist, from X | passes, control outputs known after reset | On dfd3655 and again on 95f499b, `top_ref_ebn0` passes on the netlist of the whole block at CFG_REDUCED (4 lanes, 2,354,662 cells on dfd3655) on 3 frames, with every control output known on all 9,465 cycles after reset; the encoder unit test passes on the synthesized and on the routed encoder netlist (82 codewords, outputs known on 11,713 cycles); the 16-lane block was not simulated | `make gls-top`, `make gls-enc` |

The encoder, CNP and VNU figures of the unit tests were measured again after
the changes of this release and are unchanged. The block is not marked release
1.0, because it does not pass the layout sign-off a release needs. `make pnr`
and `make equiv` were run through the whole run list on dfd3655 (the layout
half as its per-run targets, see Layout, equivalence and gate level), with
`make gls-top` and `make gls-enc`. Every module with logic lies in a layout
run and every run meets timing at both corners with every net routed and no
router DRC violation, but the synthesized CNP lane part and five jobs of the
top part are not proved equal to their RTL. The routed CNP lane is signed
off module by module. The register block and the
load stage changed after dfd3655 (DR-39 to DR-41), and their runs and the
gate-level test of the block were made again on the RTL of 95f499b. The
min-max mode then changed 14 layout runs, which were made again on 4919bdd,
2fed4f0 and a03f6c5. The gate-level test and the proofs of the synthesized
parts were not run again on that RTL. No data corruption or hang is known. The
`VERSION` register reads 0x00010001, minor version 1 for the min-max mode.

The closure changes that followed (192-entry CNP input rings, registered
paths across the CNP control, the split of the CNP lane into leaf modules,
one more state of the code-table solve, the encode abort with the offer and
the reads kept inside their arrays) were laid out again only where the
change was made for the layout: cnp_ctl on 9ad9760, cnp_beat on ceea675 and
the three front-end runs. The RTL or the shared package of every other run
changed after its run. In dma, codetab, regs, enc, cnp_dec, cnp_port,
msgmem and the scheduler runs the logic changed. In load, ratemat, ecn,
vnu_sortnet, vnu_tags, rst_sync, cnp_ring, intrinsic, perm and vnu_lane only
parameter checks moved out of the simulation-only sections. Those runs and
their proofs, the gate-level tests and the proofs of the synthesized parts
were not made again on this RTL.

`.ci/run` on a fresh clone held to cores 0 and 1 (`taskset -c 0,1`, so `nproc`
gave 2) with an empty HOME passed in 78 min 40 s on commit 89de4ab. Its 134
test runs and the model tests passed beside the 5 listed known failures, with
coverage at its targets, four proofs and 29 killed mutants, in 8,781 s of user
and 271 s of system processor time (191% of two CPUs). Its processes peaked at
about 7.3 GB, sampled while the `bxb_top` lint (6.7 GB) ran beside the test
vectors. The processor time per kind of job is listed below, beside that of
the run of commit 54017c8, before the unit seed split and the earlier start of
the mutants. Jobs that did not change between the two runs (top-level runs and
builds, vectors, lints, mutants) took 10 to 25% less time in the second, so
the load of the other cores, not only the split, accounts for the difference.

| Jobs | Commit 54017c8, two CPUs | Commit 89de4ab, two CPUs | Commit b347b37, eight cores |
|---|---|---|---|
| Lints, `bxb_top` in full with Verilator and slang, and the unit builds | 727 s | 666 s | 615 s |
| Verilator builds, top level (verilation and compile at -O1) | 1,596 s | 1,279 s | 1,240 s |
| Verilator builds, CNP unit test (-O1) | 1,002 s | 776 s | 696 s |
| Verilator builds, other unit tests (-O0) | 903 s | 802 s | 968 s |
| Simulator compiles and runs, top level | 2,119 s (17 runs) | 1,766 s (17 runs) | 2,352 s (20 runs) |
| Simulator compiles and runs, unit tests | 705 s (100 runs) | 502 s (70 runs) | 697 s (70 runs) |
| Verilator runs, top level | 2,018 s (18 runs) | 1,511 s (18 runs) | 1,369 s (21 runs) |
| Verilator runs, unit tests | 619 s (100 runs) | 180 s (34 runs) | 227 s (34 runs) |
| Test vectors | 1,020 s | 917 s | 852 s |
| Mutants (29 rows simulated) | 546 s | 445 s | 570 s |
| Proofs (four) | 79 s | 75 s | 75 s |
| Elaboration and model tests | 103 s | 97 s | 96 s |
| Coverage | 3 s | 2 s | 2 s |
| All make jobs | 11,441 s | 9,017 s | 9,759 s |

On eight cores, with nothing else running on the machine, `.ci/run` on a
fresh clone of commit b347b37 with an empty HOME passed in 22 min 14 s, in
9,377 s of user and 416 s of system processor time. Its 141 test runs and
the model tests passed beside the 5 listed known failures, with coverage at
its targets, four proofs and 29 killed mutants, and its processes peaked at
about 14.3 GB. That commit holds three top-level tests more than 89de4ab
(`abort_late`, `abort_queued` and `regs`) and the register and load fixes,
and its two-CPU time was not measured.

The load and decode cycles of every test code at nm 4, 16 and 32 are listed
below, as measured by `make load-rate` in the simulator at the full
configuration with a fast memory and the reset offset table. Each case
sends two frames of one code and nm at 10 fixed iterations to an idle
decoder. The table was measured before the code-table row responses took a
second cycle, which makes every frame start one cycle later, and was not
measured again. The load runs from the first LLR read address to the frame start,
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
enter as the platform's fakeram and fakeregfile macros, and the clock gate
wrapper enters as the platform's integrated clock gate cell. The SDC holds no
timing exception other than the false path from the asynchronous reset, and
the checks of the clock gates stay on.

Synthesis aims at 0.85 of the period. The netlist slack, with ideal clocks
and wire loads by fan-out, lies 250 to 420 ps below the layout estimate on
wide datapaths, and synthesis stopped improving a path once the estimate met
the period. With the aim the VNU lane went from −375 ps to +124 ps before any
change of its RTL.

The whole block does not fit one synthesis run on the build machine (a run
with the previous CNP storage stopped out of memory at 11 GiB), so `make
synth` runs three parts from the same file list and SDC.

| Part | Contents |
|---|---|
| `bxb_top` | every unit, with the 16 VNU lanes and the 16 CNP lanes as black boxes |
| `bxb_vnu_lane` | one VNU lane, counted 16 times |
| `bxb_cnp_lane` | one CNP lane, counted 16 times |

The lanes of each unit are identical and take only their own inputs, so a
lane run stands for all 16. Ports of a black box are timed in the top run
against fixed budgets (outputs valid at 0.4 of the period, inputs due at 0.6)
and in the lane run against the SDC's port budgets. `make synth SYN_WHOLE=1`
synthesizes the whole block in one run. `syn/syn_report.py` reads the reports
and prints the tables below, the macros and the 20 worst paths. It counts a
flop as gated where its clock pin is driven through a clock gate cell in the
netlist.

The netlist slack is the worst setup slack of the synthesized netlist with
ideal clocks and wire loads by fan-out. The estimate adds wires, clock tree
and port buffers as synthesis expects layout to build them. The router's
timing at both corners remains the sign-off. `make synth` and `make
synth-units` fail on a negative netlist slack.

### Parts

The figures of the three parts, measured with `make synth`, are given below.

| Part | Copies | Cells | Flops | Area (µm²) | Netlist slack (ps) | Estimate (ps) | Gated flops |
|---|---:|---:|---:|---:|---:|---:|---:|
| bxb_top | 1 | 587,245 | 114,124 | 187,574.5 | +38.2 | +18.5 | 79,852 (70.0%) |
| bxb_vnu_lane | 16 | 118,739 each | 9,241 each | 14,487.5 each | +77.8 | +3.8 | 99.8% |
| bxb_cnp_lane | 16 | 385,337 each | 59,078 each | 52,688.1 each | +54.7 | +8.7 | 88.0% |
| Total | | 8,652,461 | 1,207,228 | 1,262,383.6 | | | 1,059,244 (87.7%) |

The worst path of the top part runs in the DMA read unit (`u_dma/u_rd.drain_ptr`
to `u_rd.issued`), that of the VNU lane in the union network
(`u_union_net.g_level[6]` to `g_level[11]`) and that of the CNP lane from the
decision window of a port to its group minima (`u_dec.window` to
`u_dec.part_u`). The block holds 369 macros: 160 fakeregfile_128x64 and 192
fakeregfile_64x64 in the message memory, 42 in the code table, 3 in the DMA
and 4 in the encoder.

Gating the CNP lane's ring rows and elementary-step banks took the lane from
385,532 cells and 52,968.9 µm² (the same RTL with load enables in place of the
gates) to 385,337 cells and 52,688.1 µm². Before this release the lane held
619,303 cells and 81,694.9 µm² at −223.1 ps. The CNP ring gates cover one row
of 16 entries, the unit of one ring write, with a load enable per entry behind
the gate.

### Units alone

Each unit synthesized alone from `rtl/bxb_top.f`, with its lanes as black
boxes where it has them, times its ports against the SDC's budgets. The
figures, measured with `make synth-units`, are given below. The bxb_cnp row
was measured again with `make synth-unit-bxb_cnp` after the input beat
registers and the registered output choice (commit 9ad9760).

| Unit | Cells | Flops | Gated flops | Netlist slack (ps) |
|---|---:|---:|---:|---:|
| bxb_regs (with bxb_codetab) | 46,816 | 11,020 | 3,725 (33.8%) | +268.3 |
| bxb_codetab | 30,341 | 6,315 | 2,528 (40.0%) | +162.8 |
| bxb_load | 1,595 | 374 | 0 | +746.9 |
| bxb_ratemat | 8,420 | 1,432 | 893 (62.4%) | +341.1 |
| bxb_intrinsic | 102,354 | 23,889 | 21,008 (87.9%) | +368.1 |
| bxb_dma | 16,218 | 3,890 | 741 (19.0%) | +346.9 |
| bxb_dec (lanes boxed) | 352,722 | 64,439 | 53,456 (83.0%) | +197.5 |
| bxb_sched | 116,511 | 17,548 | 8,736 (49.8%) | +319.2 |
| bxb_msgmem | 66,213 | 18,049 | 16,128 (89.4%) | +382.8 |
| bxb_perm | 166,690 | 28,868 | 28,862 (100.0%) | +236.1 |
| bxb_vnu (lanes boxed) | 68 | 20 | 10 | +1,607.7 |
| bxb_cnp (lanes boxed) | 12,998 | 4,066 | 0 | +623.6 |
| bxb_enc | 51,693 | 9,439 | 0 | +266.4 |

The bxb_codetab row was measured again on f823861 with `make
synth-unit-bxb_codetab`, after its solve gained a state. The same run on the
RTL before that change gave 30,309 cells and +278.2 ps. The worst path of the
unit moved to the products step of the solve (`product_index` to `product`),
whose logic did not change. The other rows, bxb_regs among them, which holds
the code table, were not measured again.

The bxb_sched and bxb_msgmem rows were measured again after their column
table, CRC shift, count and written flag reads were kept inside the arrays
(`make synth-unit-bxb_sched`, `make synth-unit-bxb_msgmem`). Synthesized the
same way, the RTL before that change gave 116,675 cells and a slack of +321.6
ps for bxb_sched, and 66,353 cells and a slack of +431.0 ps for bxb_msgmem.
The worst path of bxb_msgmem runs through the decode select to the read
address of a decision RAM (from `half` before the change and from `wr_valid`
after it), logic that the change left alone. The 48 ps it lost lie in the
buffering and mapping of that select. No equivalence proof was run on this
change. The change before it kept the row table and edge select reads inside
the arrays.
It raised bxb_sched from 116,356 cells and +282.6 ps and bxb_msgmem from
65,265 cells and +275.5 ps, and left bxb_dma unchanged. Its netlists of
bxb_dma, bxb_sched_issue, bxb_sched_write, bxb_sched_frame and
bxb_sched_hazard were proved equal to the RTL before it by hand with the
equivalence checker (`tools/equiv.sh`), with undefined values of that RTL left
free.

Every unit meets its port budgets alone, so no register was added between
units where a path is combinational on both sides (the handshakes between the
DMA, the rate matcher, the load stage, the registers and the decoder, the
code-table response into the decoder, and `div_h` and `div_rot` into the
permutation unit).

The timing changes of this release are listed below.

| Path before | Change |
|---|---|
| DMA read drain, `drain_ptr` through the ring read, the drain arbiter, the granted slot and its last-beat compare to `issued`, −121.2 ps in the top part on d26d2eb | the last-beat compare of each client's head burst formed beside its drain request, so only the one-hot grant follows the arbiter |
| Code-table solve, `first_shift` through the merge of equal shifts and the log to `log_b`, −19.0 ps in the top part | merged terms registered at the end of `ENC_MERGE` and their logs taken in a new state, `ENC_LOG`, one more solve cycle per commit |
| Code-table row RAM address, −1,244 ps | read and write registered inside the RAM wrapper, one copy per tile row of 6 macros, the adder ahead of the register; row responses come two cycles after the request |
| VNU union network, −375 ps | sort keys without their valid bit; stage plan and latency 10 kept |
| CNP decision group minima, −223 ps | the U minimum is taken over the 32-entry window that holds the block |
| CNP `slot_mode` into a step's frontier, −203 ps | each step looks up its next check a cycle early |
| CNP outputs combinational on `out_slot`, `out_port`, `out_beat` | the output beat is registered in the lane |
| CNP lanes' ready flops through the port choice to `sel_port` and `out_load` of all 16 lanes, one cycle | readiness registered in the control for every slot, and the port chosen one cycle ahead into select registers (+2 cycles of CNP latency) |
| CNP inputs through the `new_ubase` adder to the U-ring row enables of all 16 lanes, one cycle | the beat record and each lane's beat registered once, the bases loaded on arrival (+1 cycle) |
| Scheduler output CRC from `out_rd_sym`, −452 ps | the data share of the CRC is formed ahead of a stage register through parity masks, and the loop only shifts the old value |
| Intrinsic frontier loop, −71 ps | the child sums of the next head are registered and the bit order is sorted by ranks |
| Message memory, 73,937 flops | channel records in the intrinsic RAM word, decisions in gated RAM wrappers (18,049 flops) |

## Layout, equivalence and gate level

The layout runs are listed in `syn/pnr_runs.mk`, one block each. `make
pnr-NAME` synthesizes the run's top, lays it out with the stock flow from
`syn/config.mk` and `syn/bxb.sdc`, proves the routed netlist equal to its RTL
and prints the run's row. `make pnr` runs every run and prints the table,
and `syn/pnr_summary.py` fails on a missing report, figure or verdict. A run
at a reduced size reads a wrapper from `syn/layout/` that only sets the
unit's configuration to `CFG_LAYOUT` (4 lanes, nm up to 16, every other limit
as in `CFG_DEFAULT`). `make elab-layout` elaborates every wrapper.

On dfd3655, `make -j2 pnr PNR_CORES=2 SYN_THREADS=2` failed in all 26 runs
and ended after 7.4 min with no routed netlist. The stock flow's own make
shared the job slots of the top make, found no rule for `2_1_floorplan.sdc`
(a file that its floorplan step writes) and stopped after the floorplan. The
flow's make now runs one step at a time (`tools/tools.mk`), and `make -j2
pnr-rst_sync`, which failed the same way before, passed on 28c33d1. The
whole list was not run again under `-j`.

The whole block is not laid out in one run. It does not fit one synthesis
run, and a unit that holds a CNP lane is far past 40,000 cells at any
configuration, because the lane's 192-entry input rings are set by the
credit loop and do not shrink with the lanes or nm. The CNP lane holds
instances and wiring only and is laid out as its modules (decision unit,
ring, port, elementary step, step front end and beat leaf), the scheduler as
its seven
submodules (it holds 101,481 cells even at `CFG_LAYOUT`), and the
intrinsic, permutation, message-memory and VNU-lane units at `CFG_LAYOUT`.
After macro placement, M5 is blocked over a strip
along the pin edge of every register-file macro, 0.1 µm wider than the pin
column on each side (`syn/pnr_macro_pins.tcl`), and the router reaches the
pins along M4. The macro's own M4 rails end 0.024 µm past its pins, and the
M4 pad of a via dropped onto a pin from M5 would come closer to a rail than
the spacing rule allows.

The rows of the table below that name dfd3655 come from one pass of `make pnr`
and `make equiv` over the whole run list on that commit. Because of the `-j`
fault above, the layout half was run as `make pnr-NAME PNR_CORES=2
SYN_THREADS=2 EQUIV_THREADS=2` for each run in the order of `make pnr`, two
runs at a time on two cores each, followed by `make pnr-table`. That pass took
75.2 min. The routed half of `make equiv` was then run once over the same list
(every `equiv-NAME` target under `make -k -j2 EQUIV_THREADS=2`, on four cores,
in 19.8 min) and gave the same verdicts as the proofs inside the layout runs.
The proof times in the table are those of this second proof.

After dfd3655 the register block and the load stage changed
(`bxb_regs.sv`, `bxb_regs_cpl.sv`, `bxb_regs_jobs.sv` and `bxb_load.sv`,
design review DR-39 to DR-41). Every other RTL change after it adds
assertions or elaboration checks only, and each such file gives the same
text as on dfd3655 when preprocessed with `SYNTHESIS` defined. The regs and
load runs were therefore made again on 95f499b, whose RTL is that of the
last commit, with `make pnr-regs` and `make pnr-load` (`PNR_CORES=2
SYN_THREADS=2`), and `make gls-top` and `make synth-part-bxb_top` were run
again on the same RTL. Both runs have since been made again for the min-max
mode (below). The results of the two targets on 95f499b are listed below.
The synthesized proofs and the gate-level table at the end of this section
come from dfd3655.

| Target | Result on 95f499b |
|---|---|
| `make gls-top` | PASS, control outputs known on 9,465 of 9,465 cycles, 726 s (simulation 356 s at 3.6 GB) |
| `make synth-part-bxb_top` | 588,392 cells, 114,107 registers, slack +68.5 ps (ideal clock) |

The min-max check-node mode changed the RTL after commit edf99cf. To find
the runs it reaches, the top of every run was synthesized from edf99cf and
from 2fed4f0, the merge that completed the mode (`make synth SYN_TOP=TOP
SYN_F=LIST`, with the run's wrapper where it has one), and the two netlists
were compared. Twelve runs gave the same netlist to the byte (dma, codetab,
enc, vnu_sortnet, cnp_ring, sched_out, sched_hazard, sched_table, perm,
msgmem, vnu_tags and rst_sync), so their rows of dfd3655 stand. The netlists
of the other 14 changed as listed below. A struct that grew by the mode bit
changes the netlist even where the module never reads that bit, because the
bits above it move, and those runs were made again as well.

| Run | Change of the netlist since edf99cf |
|---|---|
| load | minmax bit of the job registered into the intrinsic mode, 376 registers against 375 |
| ratemat | job port one bit wider and the bit unread, 8,440 cells against 8,420 |
| regs | second offset bank (`OFFSET_MM`) and the job's minmax bit, 11,372 registers against 11,016, and on a03f6c5 new reset values of that bank |
| ecn | min-max pair value, 802 registers against 801 |
| cnp_dec | gamma addend of the check's mode, 230 registers against 229 |
| cnp_port | mode bit passed to the decision unit, 347 registers against 346 |
| cnp_ctl | mode bit held in the slot mode table, 727 registers against 715 |
| cnp_lane | the changed step, decision unit and port inside it, and the next check's mode bit registered in the lane, 59,122 registers against 59,078 |
| sched_frame | mode bit held in the frame configuration, 126 registers against 125 |
| sched_write, sched_issue, sched_synd | frame configuration port one bit wider and the bit unread, 4,404, 10,456 and 59,262 cells against 4,399, 10,527 and 59,243 |
| intrinsic | mode port one bit wider and the bit unread, 18,606 cells against 18,653 |
| vnu_lane | gamma addend of the mode, 4,097 registers against 4,096 |

Each of the 14 runs was made with `make pnr-NAME PNR_CORES=2 SYN_THREADS=2
EQUIV_THREADS=2 EQUIV_RSS_GB=7` and proved again with `make equiv-NAME
EQUIV_THREADS=2 EQUIV_RSS_GB=7`, one run at a time on two cores of the
shared machine, in the order in which the units reached the main branch.
ecn, vnu_lane, sched_frame, sched_write and sched_issue were made on 4919bdd,
after the merges of the elementary step and the VNU lane, and their netlists
there are the same as on 2fed4f0. The other nine were made on 2fed4f0, after
the merges of the CNP and the register block. The reset values of the
`OFFSET_MM` bank then changed, and regs was made again on a03f6c5. No file
of any other run changed there outside assertions. Their rows below name the
commit, and their proof times are those of the second proof, which gave the
same verdicts as the first. The proof memory budget was 7 GB instead of
10 GB, to keep to the memory share of the machine, and no proof reached it.
`make pnr-table` in that build folder lists the 14 runs and fails on
cnp_lane and on the 12 runs that were not made there.

The code-table solve then gained a state (f823861), which changes the
netlists of the codetab and regs runs. Those two runs, their proofs and the
proofs of the synthesized top part were not made again on that RTL.

Every run ends with every net routed and no router DRC. The slack is the
worst of the run at each corner at 2.5 ns, with the SDC unchanged. Hold is
repaired after the clock tree and on global routes at both corners, to 0 ps
in every run but perm, which repairs to 15 ps (`perm.HOLD_SLACK_MARGIN`).
The routed wires of its port-bound die take a few ps of fast-corner hold
after the last repair, which sees estimated wires only. No run of the list
misses a bound.

The runs are listed below, with the wall time of each step as `times.txt`
records it.

| Run | Top | Commit | Configuration | Cells | Macros | Die (µm) | WC setup / hold (ps) | BC setup / hold (ps) | Router DRC | Routed netlist equal to RTL | Synthesis / flow / proof (s) |
|---|---|---|---|---:|---|---|---|---|---:|---|---|
| load | bxb_load | 2fed4f0 | full, utilization 15% | 2,827 | 0 | 44.09 × 44.09 | +741.6 / +73.0 | +847.9 / +24.0 | 0 | proved | 1 / 64 / 2 |
| ratemat | bxb_ratemat | 2fed4f0 | full, 40% | 10,213 | 0 | 57.05 × 57.05 | +851.3 / +54.8 | +903.0 / +13.9 | 0 | proved | 5 / 100 / 9 |
| dma | bxb_dma | dfd3655 | full, 40% | 21,135 | 3 fakeregfile_128x64 | 92.88 × 92.88 | +564.7 / +54.9 | +901.4 / +14.0 | 0 | proved | 6 / 113 / 10 |
| codetab | bxb_codetab | dfd3655 | full, 25%, halo 8 × 4 µm | 50,737 | 42 fakeregfile_128x64 | 259.34 × 259.34 | +428.9 / +57.8 | +684.1 / +7.0 | 0 | proved | 13 / 225 / 39 |
| regs | bxb_regs with bxb_codetab | a03f6c5 | full, 25%, halo 8 × 4 µm | 72,382 | 42 fakeregfile_128x64 | 282.46 × 282.46 | +591.6 / +35.9 | +897.0 / +6.8 | 0 | proved | 25 / 452 / 67 |
| enc | bxb_enc | dfd3655 | full, 40% | 59,164 | 4 fakeregfile_128x64 | 150.23 × 150.23 | +763.3 / +53.3 | +861.5 / +13.3 | 0 | proved | 18 / 212 / 47 |
| ecn | bxb_ecn | 4919bdd | full, 40% | 5,026 | 0 | 43.39 × 43.39 | +554.7 / +44.5 | +761.6 / +12.9 | 0 | proved | 3 / 82 / 5 |
| vnu_sortnet | bxb_vnu_sortnet | dfd3655 | module defaults, 40% | 1,140 | 0 | 20.34 × 20.34 | +385.9 / +31.8 | +1,055.2 / +2.3 | 0 | proved | 0 / 56 / 2 |
| cnp_dec | bxb_cnp_dec | 2fed4f0 | full, 7% | 7,919 | 0 | 91.58 × 91.58 | +351.7 / +59.8 | +705.8 / +16.1 | 0 | proved | 2 / 65 / 7 |
| cnp_ring | bxb_cnp_ring | dfd3655 | full, depth 64, 7% | 10,161 | 0 | 113.12 × 113.12 | +491.9 / +73.7 | +729.5 / +23.0 | 0 | proved | 2 / 82 / 6 |
| cnp_port | bxb_cnp_port | 2fed4f0 | full, port 0, 2% | 15,800 | 0 | 215.19 × 215.19 | +250.1 / +53.8 | +605.3 / +13.4 | 0 | proved | 3 / 97 / 14 |
| cnp_ctl | bxb_lay_cnp_ctl | 9ad9760 | full, decoder tag, 7% | 6,809 | 0 | 91.87 × 91.87 | +801.2 / +60.0 | +880.7 / +16.9 | 0 | proved | 10 / 428 / 232 |
| cnp_front | bxb_cnp_front | bf15c58 | full, step b_2, 1% | 21,257 | 0 | 294.11 × 294.11 | +149.8 / +49.7 | +561.9 / +10.5 | 0 | proved | 29 / 722 / 33 |
| cnp_front_fwd | bxb_lay_cnp_front_fwd | 1be2f11 | full, step f_3, 2% | 13,556 | 0 | 181.56 × 181.56 | +338.0 / +70.2 | +646.8 / +21.5 | 0 | proved | 6 / 333 / 39 |
| cnp_front_merge | bxb_lay_cnp_front_merge | 4b09a1a | full, step v_3, 1% | 19,926 | 0 | 282.72 × 282.72 | +271.9 / +55.4 | +612.9 / +15.4 | 0 | proved | 4 / 162 / 14 |
| cnp_beat | bxb_cnp_beat | ceea675 | full, 2% | 6,366 | 0 | 124.90 × 124.90 | +828.9 / +68.4 | +890.6 / +21.1 | 0 | proved | 1 / 98 / 3 |
| sched_frame | bxb_sched_frame | 4919bdd | full, 15% | 914 | 0 | 26.47 × 26.47 | +791.2 / +72.7 | +871.6 / +23.9 | 0 | proved | 0 / 54 / 2 |
| sched_out | bxb_sched_out | dfd3655 | full, 40% | 6,626 | 0 | 49.83 × 49.83 | +982.7 / +71.1 | +1,355.8 / +21.9 | 0 | proved | 2 / 78 / 7 |
| sched_write | bxb_sched_write | 4919bdd | full, 1% | 15,854 | 0 | 249.64 × 249.64 | +177.5 / +45.7 | +552.0 / +10.6 | 0 | proved | 2 / 105 / 14 |
| sched_hazard | bxb_sched_hazard | dfd3655 | full, 40% | 12,557 | 0 | 65.23 × 65.23 | +988.3 / +60.5 | +1,348.4 / +15.7 | 0 | proved | 5 / 119 / 11 |
| sched_issue | bxb_sched_issue | 4919bdd | full, 3% | 21,491 | 0 | 223.58 × 223.58 | +400.4 / +58.7 | +727.3 / +13.0 | 0 | proved | 7 / 140 / 50 |
| sched_table | bxb_sched_table | dfd3655 | full, 4% | 49,413 | 0 | 316.50 × 316.50 | +969.1 / +60.4 | +1,359.4 / +17.2 | 0 | proved | 10 / 194 / 15 |
| sched_synd | bxb_sched_synd | 2fed4f0 | full, 40% | 67,903 | 0 | 153.01 × 153.01 | +1,088.2 / +49.9 | +1,420.0 / +13.8 | 0 | proved | 22 / 305 / 65 |
| intrinsic | bxb_lay_intrinsic | 2fed4f0 | CFG_LAYOUT, 40% | 22,100 | 0 | 87.19 × 87.19 | +1,115.0 / +30.7 | +1,413.2 / +3.2 | 0 | proved | 10 / 169 / 18 |
| perm | bxb_lay_perm | dfd3655 | CFG_LAYOUT, 5%, hold margin 15 ps | 70,660 | 0 | 319.13 × 319.13 | +922.5 / +50.4 | +1,364.8 / +10.9 | 0 | proved | 9 / 198 / 15 |
| vnu_lane | bxb_lay_vnu_lane | 4919bdd | CFG_LAYOUT, 40% | 46,091 | 0 | 116.97 × 116.97 | +373.1 / +21.5 | +1,089.9 / +1.1 | 0 | proved | 23 / 257 / 64 |
| msgmem | bxb_lay_msgmem | dfd3655 | CFG_LAYOUT, 40% | 105,472 | 108 fakeregfile_128x64 | 317.24 × 317.24 | +318.6 / +86.6 | +979.7 / +31.5 | 0 | proved | 17 / 1,610 / 62 |
| vnu_tags | bxb_lay_vnu_tags | dfd3655 | full, decoder tag, 40% | 711 | 0 | 18.79 × 18.79 | +1,423.9 / +30.6 | +1,570.2 / +2.5 | 0 | proved | 0 / 60 / 2 |
| rst_sync | bxb_rst_sync | dfd3655 | full, 1% | 78 | 0 | 13.43 × 13.43 | +1,555.9 / +48.0 | +1,633.9 / +11.5 | 0 | proved | 0 / 59 / 2 |

Utilization is set from the port count where it is low, at about 6 pins per
µm of die edge. The flows took between 0.9 min (vnu_sortnet) and 26.8 min
(msgmem) on two cores, and global and detailed routing took 7.5 and 11.3 min
of the msgmem flow. The four CNP lane leaf runs took 2.7 to 12.0 min on four
cores each, at most two at a time, at a load average of 20 to 50. The machine was shared with other
jobs throughout (a load average of about 20 on its eight cores for the
other runs), so the times are only a guide.
The cnp_ctl and vnu_tags runs lay out the check table and output order of
the CNP and the tag line of the VNU with the 24-bit tag of the decoder,
through wrappers that set only that type. The rst_sync run holds the two
flops of the reset synchronizer, on a die set by the power grid.

Every module of `rtl/bxb_top.f` with logic of its own lies in a layout run,
as listed below. Where several runs hold a module, the run whose top it is
comes first.

| Module | Runs |
|---|---|
| bxb_rst_sync | rst_sync |
| bxb_clk_gate | 18 runs, among them vnu_tags and cnp_ring |
| bxb_ram_1r1w | dma, codetab, regs, enc, msgmem |
| bxb_fifo | ratemat, dma, regs, enc, sched_out, intrinsic |
| bxb_skid | ratemat, dma, intrinsic |
| bxb_dma, bxb_dma_arb, bxb_dma_split, bxb_dma_issue, bxb_dma_rd, bxb_dma_wr | dma |
| bxb_codetab, bxb_codetab_enc, bxb_codetab_slot, bxb_codetab_rows | codetab, regs |
| bxb_regs, bxb_regs_fetch, bxb_regs_check, bxb_regs_cpl, bxb_regs_jobs, bxb_regs_axil | regs |
| bxb_ratemat, bxb_ratemat_unpack, bxb_ratemat_pack | ratemat |
| bxb_intrinsic, bxb_intrinsic_lane | intrinsic |
| bxb_ecn | ecn |
| bxb_cnp_ring | cnp_ring |
| bxb_cnp_dec | cnp_dec, cnp_port |
| bxb_cnp_port | cnp_port |
| bxb_cnp_front | cnp_front (step b_2), cnp_front_fwd (step f_3), cnp_front_merge (step v_3) |
| bxb_cnp_beat | cnp_beat |
| bxb_cnp_ctl | cnp_ctl |
| bxb_vnu_lane | vnu_lane |
| bxb_vnu_sortnet | vnu_sortnet, vnu_lane |
| bxb_vnu_tags | vnu_tags |
| bxb_perm, bxb_perm_matrix | perm |
| bxb_perm_shift | perm, sched_synd |
| bxb_msgmem | msgmem |
| bxb_sched_table, bxb_sched_hazard, bxb_sched_issue, bxb_sched_write, bxb_sched_synd, bxb_sched_frame, bxb_sched_out | the run of the same name |
| bxb_load | load |
| bxb_enc, bxb_enc_rows, bxb_enc_pass1, bxb_enc_solve, bxb_enc_emit | enc |
| bxb_top, bxb_dec, bxb_dec_path, bxb_sched, bxb_vnu, bxb_cnp, bxb_cnp_lane | none, instances and wiring only (gates below) |

The levels without a run hold the gates and registers listed below and
nothing else.

| Level | Gates |
|---|---|
| bxb_top | `intr_idle`, one AND with an inverted input; the abort inputs of the descriptor, encoder, completion and decision clients of the DMA tied to 0 |
| bxb_dec_path | the absent masks of `bank_req`, one AND per bit of the other messages and their counts (428 bits a lane); `last_port` of the CNP control, a 4-bit decrement and compare |
| bxb_cnp | buffers where lanes 1 to 15 share the first and last flags of the output beat, one tie cell |
| bxb_cnp_lane | 83 buffers on the bits of `slot_base`, one on `rst_n`, and two tie cells |
| bxb_dec, bxb_sched, bxb_vnu | none |

The CNP lane is signed off module by module. `bxb_cnp_lane` holds instances
and wiring only: 26 rings (run cnp_ring), 18 elementary steps (ecn), 8 ports
with their decision units (cnp_port, cnp_dec), 18 step front ends
(cnp_front, cnp_front_fwd and cnp_front_merge) and the beat leaf (cnp_beat).
The ring and port runs take one parameter set each (depth 64, port 0) and
the front end three, one step of each kind (b_2, f_3 and v_3). The other
sets of the lane are covered by the CNP unit test, whose output is the same
before and after the split (below). The front end of b_2 synthesized alone
(`make synth SYN_TOP=bxb_cnp_front SYN_F=rtl/bxb_cnp.f`) has 6,523 cells and
76 registers at +461.4 ps, and those of f_3 and v_3 in their runs 4,889 and
5,918 cells with 70 and 72 registers. The 18 front ends and the beat leaf
synthesized inside the lane, with its rings, steps and ports as black boxes,
gave 108,071 cells and 1,454 registers, about 5,900 cells a step beside the
1,373 of the beat leaf, so a front end built alone keeps the size it has in
the lane. With the leaves kept apart in the same synthesis, the lane level
held only the buffers and tie cells of the table above. These two syntheses
of the lane were run by hand, with the settings of the synthesis script and
the three modules named as black boxes.

Until bf15c58 the lane was laid out whole (run cnp_lane). On 2fed4f0 the
router gave 432,472 cells, routed every net without a DRC violation and met
setup and hold at both corners, but the proof of the routed lane ran to the
end of its 1,200 s budget twice without an answer (1,182 s, 5.7 GB in the
checker). The run therefore left the list.

The split keeps the lane cycle-identical. The CNP unit test printed the same
latencies, intervals and ring occupancies, line for line, before the split
(5959d5a), after it (bf15c58) and with the room test of the V rings at their
depth (0a33ff8), on seeds 1 and 2 in the simulator. Seed 3 in Verilator
(`make vrun-cnp-3`) passes on 0a33ff8.

No proof of the lane before the split against the lane after it has
closed. Both were tried by hand with the rings, steps and ports as black
boxes, on a machine at a load average of 30 to 50. The equivalence checker
takes RTL only as its reference, so the lane of bf15c58 was synthesized
with those boxes (108,071 cells, 1,454 registers) to be proved against each
RTL in turn. The proof against the RTL of bf15c58 was stopped without an
answer after 1,260 s of its 1,800 s budget, with 149 of 1,880 bits matched,
and the proof against 5959d5a was not started. Yosys's equivalence passes
on the two RTL texts, with the black boxes turned into ports, proved 35,986
of 65,036 compared bits by structure. Their induction step over the other
29,050 failed as a whole, because the registers inside the front ends that
neither names nor structure paired are free in it, and the run was stopped
while it tried the bits one by one (246 proved, 60 not). A failed induction
step of this kind shows no difference between the two lanes, and it proves
nothing either.

`make equiv-synth` proves the synthesized netlists of the three parts equal
to their RTL, one after the other, and `make equiv` runs the routed proofs
and then these. Each lane part is synthesized by `make synth-part-NAME` and
proved on that netlist. An earlier proof of the whole top part ran out of
its 10 GB budget after 449 s, so `make equiv-part-bxb_top` synthesizes the
top part again for the proof alone, into `build/equiv/syn/bxb_top`, with the
units of `EQUIV_TOP_UNITS` (by default the twelve of `SYN_UNITS`) keeping
the ports of the RTL. Each unit is then proved alone at the parameters of
its place, with the units inside it and the lanes as black boxes, and the
top last with its units as black boxes. Kept ports cost the top part its
slack (−111.2 ps), so this run is not judged on slack, and its netlist
(590,627 cells) is not the one whose figures are given under Synthesis. A
proof lets the netlist take any value where the RTL leaves one open (a read
past the end of an array), and a part or unit without an answer within its
budget fails.

The clock gate cell that `bxb_clk_gate` places is a black box on both sides
of every proof, in the reference where the wrapper places it and in the
netlist where synthesis or the router left it. Its enable, test enable and
clock pins are compared, its gated clock is paired between the two sides,
and the logic in front of its pins stays in the proof. The equivalence
checker counts each gated clock as a clock of its own, so a proof that holds
gates does not look for glitches on clocks and resets. A proof whose two
sides hold different numbers of gates fails before it starts. The rule is
described in `tools/README.rst`, and every verdict of this section was
obtained under it. Earlier copies of the synthesized bxb_cnp_ring netlist
with one fault each (the enables of two gates swapped, their gated clocks
swapped, one test enable tied high, one gate clocked from an inverted clock)
all failed as not equivalent. They were not run again on dfd3655.

The results of `make equiv-synth EQUIV_THREADS=2 EQUIV_RSS_GB=8
SYN_THREADS=2` on dfd3655, run on two cores with 1,200 s for each job, are
listed below. The synthesis of the top part for its proof took 191 s at a
peak of 2.8 GB, and the whole target took 6,993 s, of which the top part
took about 5,040 s. The peak memory of a job is the larger of the checker's
own figure and that of its process.

| Part | Verdict | Time | Peak memory |
|---|---|---:|---:|
| bxb_vnu_lane | proved | 371 s | 1.9 GB |
| bxb_top, unit bxb_regs (bxb_codetab boxed) | proved | 17.1 s | 0.6 GB |
| bxb_top, unit bxb_codetab | no answer, no relation between the registers found within the search budget | 1,073 s | 1.9 GB |
| bxb_top, unit bxb_load | proved | 1.4 s | 0.1 GB |
| bxb_top, unit bxb_ratemat | proved | 8.3 s | 0.3 GB |
| bxb_top, unit bxb_intrinsic | proved | 107 s | 1.2 GB |
| bxb_top, unit bxb_dma | proved | 65.9 s | 0.5 GB |
| bxb_top, unit bxb_dec (bxb_cnp, bxb_msgmem, bxb_perm, bxb_sched, bxb_vnu boxed) | proved | 3.0 s | 0.2 GB |
| bxb_top, unit bxb_sched | no answer, no relation between the registers found within the search budget | 1,066 s | 4.5 GB |
| bxb_top, unit bxb_msgmem | no answer, the 8 GB budget ran out | 120 s | 7.6 GB |
| bxb_top, unit bxb_perm | proved | 118 s | 1.4 GB |
| bxb_top, unit bxb_vnu (bxb_vnu_lane boxed) | proved | 1.5 s | 0.2 GB |
| bxb_top, unit bxb_cnp (bxb_cnp_lane boxed) | no answer, no relation between the registers found within the search budget | 1,011 s | 1.0 GB |
| bxb_top, the top with its units boxed | no answer, no relation between the registers found within the search budget | 1,189 s | 1.5 GB |
| bxb_cnp_lane | no answer, no relation between the registers found within the search budget | 1,183 s | 6.1 GB |

Nine of the 15 jobs are proved. The other six gave no answer, so the proofs
of the bxb_top and bxb_cnp_lane parts fail and `make equiv-synth` fails.

`make gls-top` synthesizes the whole block at `CFG_REDUCED` (4 lanes) in the
three parts of `make synth`, each lane with the parameters its boxes carry
in the top netlist, and joins them (2,354,662 cells, 347,012 registers). The
netlist runs `top_ref_ebn0` on the last three frames of its vectors (a CRC
failure, the iteration limit and an early stop) with the ASAP7 cell models,
every flop, latch and RAM started from X. A run passes only when every
control output (the valid and ready signals of the ports, and `irq` at the
top) is known on every cycle after reset. `make gls-enc` runs the encoder
unit test on the synthesized encoder netlist, or on the one named by
`GLS_ENC_NETLIST`. Message traces are not compared at gate level. The
results on dfd3655, with `SYN_THREADS=2 GLS_THREADS=2` on two cores, are
listed below.

| Target | Netlist | Result | Cycles with control outputs known | Wall time | Peak memory |
|---|---|---|---:|---:|---:|
| `make gls-top` | joined parts at `CFG_REDUCED` | PASS, every completion, status, iteration count and decision matched the model | 9,465 of 9,465 | 1,105 s (simulation 705 s) | 3.6 GB |
| `make gls-enc` | synthesized bxb_enc | PASS, 82 codewords compared | 11,713 of 11,713 | 72 s | 0.3 GB |
| `make gls-enc GLS_ENC_NETLIST=build/pnr/enc/results/asap7/bxb_enc/base/6_final.v` | routed bxb_enc of run enc | PASS, 82 codewords compared | 11,713 of 11,713 | 4 s | 0.2 GB |

## Known issues

The runs that fail today are listed in `dv/known_failures.txt`; `make test`
reports them apart from new failures.

- The decoder-core tests (`dec` and `dec_rate`) do not run in Verilator.
  Verilator writes the scheduled code of every module instance apart, so its
  C++ grows with the lane count. Verilating the 16-lane core of the `dec`
  test took 20 minutes at a peak of about 3.7 GB and wrote 418 MB of C++ in
  626 files, and its compile did not finish on the shared machine.
- The throughput test fails in Verilator, because the 4-lane build there runs
  at a quarter of the rate; the 16-lane figure above is measured in the
  simulator.
- The top-level testbench holds the synchronized reset high for its first
  nanosecond, before any clock edge. From a random start the synchronizer's
  output can already be low, and a flop whose asynchronous reset starts low
  sees no edge in simulation, so without this hold it kept its start value
  until the first clock edge.
- The top part of synthesis meets 2.5 ns by 54.4 ps on c4714dc (`make
  synth-part-bxb_top`). Its worst paths run in the DMA read unit
  (`u_dma/u_rd.drain_ptr` to `slot_drain`). The code-table solve path is not
  among its ten worst paths. The part's result moves by tens of picoseconds
  with unrelated edits (the DMA read path went from +60.2 ps on 30ac7af to
  −121.2 ps on d26d2eb with only equivalent DMA edits between), so a later
  change elsewhere can make it miss again.
- `cnp_nm17` (`make prun-cnp_nm17-1`), which repeats the GF(64), dc 8, nm 17
  rate case 24 times per mode, passes with the 192-entry input rings (worst
  loop 112 cycles against 126) but stays out of `make test`. It took 3 min 44
  s of wall time and 1 min 45 s of processor time in the simulator on the
  shared machine, and in `make test` its one seed would also run in
  Verilator, at three to four times that, with CI already above its aim. The
  nm 17 case of every `cnp` seed measures 50 checks per mode. The comment of
  `dv/unit/cnp/test.mk` still calls the run a known failure. In the suite,
  the min-max repeats of the other rate cases measure 20 checks instead of
  50 to keep the run time of a CNP seed within about 1.4 times its former
  time.
- The CNP unit test runs four lanes. Its latency grows with the lane count,
  because a port leaves only when every lane has its decision, and the
  16-lane CNP is measured only through the issue-to-credit time of `make
  test-dec_rate` and `make test-dec_rate_mm`.
- The three start values of the elementary step are the same in both modes
  for every legal message, because messages start at LDR 0, so only the
  step's proof (`make formal-ecn-prove`) sees their mode select. The proof
  checks that each output entry is the sum or maximum of one pair, sorted,
  distinct and within nm+4 cycles, but not that the entries are the first
  distinct pairs in (value, i, j) order, which only simulation against the
  reference checks.
- The rule that a message holding all q symbols has gamma 31 cannot be
  observed in either mode, because such a message leaves no symbol that
  takes its gamma. A copy of the VNU without it passed its test.
- The job-table proof leaves both offset tables free, so no proof covers the
  offset bank choice or the min-max bit of a job; the register unit test and
  assertions do.
- The min-max offset table comes from a sweep of 500 paired frames per
  offset, which resolves a FER difference of about 1.3e-2 only, as for the
  EMS table.
- The block is not laid out whole, and bxb_top, bxb_dec, bxb_dec_path,
  bxb_sched, bxb_vnu, bxb_cnp and bxb_cnp_lane lie in no layout run as a
  whole (see Layout, equivalence and gate level).
- The CNP lane is signed off module by module, and no netlist of the whole
  lane is proved. Its own logic lies in the step front ends and the beat
  leaf, whose routed netlists are proved, but the front end is laid out at
  three of its 18 parameter sets only (steps b_2, f_3 and v_3, one of each
  kind). The other 15 are covered by simulation only. The split is shown to be cycle-identical by
  the unchanged output of the CNP unit test, and no proof of the lane before
  the split against the lane after it closed (Layout, equivalence and gate
  level). The synthesized lane part (`make equiv-part-bxb_cnp_lane`) still
  takes the lane flat. It gave no answer in 1,200 s before the split and
  was not run again after it.
- Every proof that holds clock gates runs with the checker's rule against
  pulses on clocks and resets off, because the boxed gates give it several
  clocks. Glitches on clocks and resets are therefore not looked for in
  these proofs, and the reset is applied without clock ticks.
- The perm run at `CFG_LAYOUT` meets hold at the fast corner only with its
  15 ps repair margin, and 16,450 of its 70,660 cells are hold buffers. Its
  9,084 ports need a 319 µm die, and the clock tree across it (up to 364 ps
  at WC) outruns the input hold budget of 0.15 of the period. With a repair
  margin of 0 it missed BC hold by 4.1 ps (−13.8 ps at 3% utilization).
- A 15 ps hold margin for every run, tried in `syn/config.mk`, left codetab
  with 1,296 router violations at its register-file pins (`make
  pnr-codetab`), which routes clean without it, so the margin is set for perm
  alone. With that margin `make pnr-NAME` met timing in vnu_sortnet,
  intrinsic and vnu_lane (BC hold +15.7, +13.1 and +10.9 ps). The codetab
  run still moved its register files onto the track pattern, and the margin
  was not tried again with the M5 strip.
- The synthesized top part is proved unit by unit on a synthesis run made
  for the proof (`make equiv-part-bxb_top`), in which the units keep the
  ports of the RTL. That run misses the clock by 111.2 ps, so the flattened
  netlist of `make synth` is not the netlist proved. In the sign-off on
  dfd3655 (`make equiv-synth EQUIV_RSS_GB=8`), eight of its thirteen jobs
  were proved (bxb_regs, bxb_load, bxb_ratemat, bxb_intrinsic, bxb_dma,
  bxb_dec, bxb_perm and bxb_vnu). bxb_codetab, bxb_sched, bxb_cnp and the
  top with its units boxed found no relation between their registers within
  1,200 s, and bxb_msgmem ran out of its 8 GB after 120 s. bxb_dma, which
  gave no answer in the run before, took 65.9 s. The synthesis stages that guide the other proofs hold
  the whole top as one flat design, which the checker cannot use for a
  single unit, so every job of the top part runs without a guide. bxb_dma
  synthesized alone (`make synth-unit-bxb_dma`) and proved by hand with
  `tools/equiv.sh` against its own stages took 17.5 s, where the same unit
  without a guide gave no answer. Two more attempts were made by hand with
  the scripts of the target. bxb_msgmem without the flat guide ran out of
  its 6 GB after 37 s. A proof-only run in which the five modules inside
  bxb_dma also kept their ports (with those inside bxb_codetab,
  bxb_intrinsic, bxb_sched, bxb_perm and bxb_enc, 599,494 cells) proved
  bxb_dma and bxb_dma_arb, bxb_dma_split, bxb_dma_issue and bxb_dma_wr in
  under 4 s each, and bxb_dma_rd, which holds the macros of the read buffer,
  in 51.8 s at 0.6 GB, so bxb_dma closes once its modules are boxed. In the
  same run bxb_codetab_slot proved in 1.8 s, and bxb_codetab_enc had no
  answer after 600 s when the attempt was stopped for time. The other
  modules of bxb_codetab and those of bxb_sched were not run. Every routed
  netlist of the layout runs is proved.
- The elaboration check still flags reads whose index is wider than its
  array: the 12-entry check-table and ring-count arrays read by slot
  counters in `bxb_cnp_ctl.sv`, `bxb_cnp_lane.sv`, `bxb_cnp_front.sv` and
  `bxb_cnp_port.sv`, the ring arrays read by the steps' block addresses, the
  U ring of `bxb_cnp_dec.sv`, whose window is clamped, and three set flags
  of `bxb_enc.sv`. These indices are counters that wrap at the array size or
  clamped values, but not every one carries an assertion of its range.
  Synthesis warns on them, and the equivalence proofs take the RTL's value
  there as open, so they hold only while the tests and assertions keep those
  indices in range. The proofs also start from two cycles of reset and
  compare cells coarsely. The reads of this kind in `bxb_cnp_dec.sv`,
  `bxb_cnp_port.sv`, the code table (`bxb_codetab.sv`,
  `bxb_codetab_enc.sv`), the offset tables of the register file
  (`bxb_regs.sv`, `bxb_regs_check.sv`), the `row_table` reads of
  `bxb_sched_write.sv` and `bxb_sched_issue.sv`, the `col_table` read of
  `bxb_sched_synd.sv`, the `crc_after` read of `bxb_sched_out.sv` and the
  `rd_edge`, `count_mem` and `written` reads of `bxb_msgmem.sv` now stay
  inside their arrays in every cycle.
- The two-CPU time of CI was last measured before the min-max tests (78 min
  40 s). It was not measured again with the min-max tests, the closure
  tests (`abort_enc`, `abort_bus_error`) and the twelve new mutant rows. On
  eight cores CI took 29 min 21 s on 78692ea.
- Mutants M52, M53 and M60, drawn over the lines of the closure changes,
  survive their tests, and both waivers are taken. Each looks equivalent
  (M52 swaps the two readers of a room test that ANDs both, M53 loads the
  hazard mask on extra cycles that a later load overwrites, M60 reads the
  decision enable of bank 1, which the write slot makes equal to that of
  bank 0), but their equivalence proofs (`make mutant-proof-M52`,
  `make mutant-proof-M60`) did not finish within 15 to 20 minutes, and the
  M53 proof was not committed. `make mutants` reports them as known.
- M49 is proved equivalent only under the bound that the window register of
  `bxb_cnp_dec` lies inside the U ring. The register is reset and loaded
  clamped, and the assertion `a_window_in_ring` checks the bound in
  simulation, but no formal proof covers it.
- The gate-level test of the whole block runs at 4 lanes on three frames of
  one seed, with zero delay and without message-trace comparison. The
  16-lane netlist (about 8.7 million cells) was not simulated, because
  scaling the 4-lane run gives about 13 to 14 GB.
- Verilator 5.052 counts no `if` arm that ends in a `return` inside a
  function. Three such arms, in `bxb_msgmem.sv` and `bxb_cnp_dec.sv`, are
  excluded from coverage with that reason, which drops their other arm as
  well. `bxb_codetab_enc.sv` (33 of 36 branches) and `bxb_sched_out.sv` (24
  of 26) are one branch above the 90% limit.
- Synthesis defines `SYNTHESIS`, so `make elab` passes a parameter check
  that stands inside `ifndef SYNTHESIS`, and it only warns on an initial
  assertion. Every parameter check of the RTL now stands outside that block, and
  `make elab-layout` runs slang on the layout wrappers as well. A slang run
  on the top-level testbench list stops on `dv/formal/bxb_regs_bind.sv`,
  which only the simulator reads.
- A CNP lane holds 62,450 flops, above 40,000. The input rings (192 entries
  each, set by the credit loop) and the state of the 18 elementary steps are
  most of it (microarchitecture, section 2.3.8).
- The CNP ring clock gates cover a row of 16 entries with a load enable per
  entry behind the gate. With one gate per entry the simulator failed
  internally twice and `make test-dec_rate` ran past its time limit.
- The VNU lane meets 2.5 ns only with synthesis aimed at 0.85 of the period.
  Registering its networks every four or three comparator levels did not meet
  without the aim (−240 and −304 ps), and the deeper pipeline would have
  broken the credit loop at nm 17 (design review DR-30).
- With six credits at nm 17 to 32 the credits never fill in the test codes
  of `make test-dec_rate` and `make test-dec_rate_mm`, so the interval after
  an issue at full credits is not measured in the decoder. The CNP bound and
  the CNP unit test are the measure of the loop (microarchitecture, section
  2.3.6). `make test-dec_rate` and `make test-dec_rate_mm` ran with
  `RUN_TIMEOUT=3600` on a machine at a load of about 30, where the first
  `dec_rate` run stopped at the 1,200 s limit after 18 of 22 frames, and
  `top_fields` took 23 min.
- Mutants M05 and M06 are waived. M06 is equivalent by construction (every
  CNP lane reads the one last flag of bxb_cnp), but `make mutant-proof-M06`
  proves 148 of its 149 partitions and the message-memory partition runs out
  of memory. The M05 proof no longer closes in its 20 minutes since the code
  table gained its row RAM and slot units. The equivalence proofs run outside
  CI.
- `make formal-ecn-bmc` (16 steps, 8 cycles) took 215 to 511 s on a loaded
  machine against its 600 s time-out, and CI leaves it to `make
  formal-ecn-prove` (see Running). The proofs read the clock gate's
  latch-and-AND model, not the ASAP7 cell. `p_progress` covers checks whose
  operands are complete at start, and `p_entry_pair` and the step's
  induction invariants run only in the proof. The ring proofs are safety
  proofs: each completion is the oldest fetched job, once and in slot order,
  but that every job completes is not proved. A ring clear in them keeps the
  ring size.
- Left on the free-running clock: the DMA read FIFO (2,080 flops) and the
  job queue memory (1,384 flops) in the FIFO primitive, the fetch buffers of
  the register file (776 flops), and the scheduler's code tables. The
  code-table row RAM keeps one copy of the 384-bit write data per tile row
  (about 768 flops more than one shared copy).
- A code whose first parity column has three blocks of distinct shifts is
  not encodable, even when its first-parity circulant is invertible
  (interface specification, section 5.5).
- The offset table is swept at every field and nm with 500 paired frames per
  offset near FER 1e-2, which resolves a FER difference of about 1.3e-2 only.
  Neighbouring offsets closer than that are not told apart, and the GF(16)
  entries vary from one nm to the next by more than the curve would suggest.
  The package header lists every point with its errors.
- At an iteration limit of one or two, the load of a 576-symbol code at
  nm 32 (1,183 cycles in `make load-rate`) is by count longer than the
  decode, so it is not hidden. Such limits were not measured.
- Verilator 5.052 keeps one past value for every generate copy of `$rose`
  on a signal local to the loop, so the CNP lane's message check takes its
  rise from a register instead.
- The interrupt test does not take the edge at which a register write is
  performed from the interface specification (section 9.1). It learns it
  from the writes whose edge `irq` shows and places the other writes there
  (verification, section 2.1).
- A `random` run can exceed the 20-minute run limit of the make target on a
  heavily loaded machine (one run took 22 minutes after an internal restart
  of the simulator).
- The register block writes one completion record at a time.
- An abort in the cycle in which its job changes place cannot be aimed
  from the ports for decode jobs (interface specification, section 9.5,
  gives that window). For encode jobs `abort_enc` places aborts on every
  cycle from the offer to the read, the take included, at a fixed memory
  latency.
- The credits do not cover the credit loop on every input. With six checks
  of 192-entry input rings (the second sizing, after five checks of 160),
  the hunt of the CNP unit test (`make prun-cnp_hunt-1`, verification
  section 4.6) exceeds the budget in 28 of its 32 cases: inputs whose
  lowest entries form a small subspace shared by the ports (the stall,
  head and back kinds) give loops up to 161 cycles against 126 at nm 17 and
  230 against 216 at nm 32, and such checks delay the next issue. A lone
  stall check at nm 17 to 20 already takes about 137 cycles, so more
  credits alone would need eight checks at nm 17. The duplicate-heavy
  inputs of the rate cases keep 8 or more cycles (`cnp_nm17`, worst loop
  112 against 126). Both runs of the hunt are known failures and stay out
  of CI (the Verilator run takes about 36 minutes).
- The lane's `in_base` (the control's `beat_base`) is read only by the
  lanes' assertions, so synthesis removes it.
- The CNP unit test has no case with an idle gap longer than the CNP latency
  ahead of a reused slot (checks 12 and 24), which design review DR-50 asks
  for. `a_load_ready` in `bxb_cnp` checks every loaded port against the
  lanes' ready flags in every run. No decoder test aims an early stop at a
  beat held in the CNP output register (DR-51), and the bounded ECN property
  of DR-53 is not written.
- The burst length of `bxb_dma_split.sv` is still cast with a literal width
  (`4'(run - 1'b1)`), because mutant M09 is written on that text. The width
  equals `DMA_LEN_W` of `bxb_pkg`.
- The memory model never returns EXOKAY, so the DMA's handling of it was
  read, not simulated.
- The `regs` test compares the offset table with the same generated
  constant that the design loads, so only its placement and reset load are
  checked.
