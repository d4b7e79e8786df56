# Lodestone-CPR

Lodestone-CPR is a dual-polarization carrier-recovery and transmitter-impairment compensation block for a 400G-class coherent optical DSP. It takes 128 symbols per clock per polarization from the polarization-demultiplexing equalizer, recovers the carrier with a superscalar-parallel DD-PLL followed by a blind phase search, both with in-loop 2x2 I/Q-imbalance compensation, corrects cycle slips with pilots, equalizes transmitter skew and hands 6-bit LLRs to the FEC. At 400 MHz the 128 lanes carry 51.2 GBd per polarization.

```
             natural order                 lane order (lane k = sub-block k)               natural order
 s_axis -> fsync -> foe -> xpose_in ==> pll ==> bps ==> slip ==> xpose_out -> skew -> demap -> m_axis
                      |                 ^ |               |
                      +-- head tap -----+ +-> iqest (C)   +-> side table
 APB <-> regs <-- mon <-- statistics of every unit                                        irq <-
```

## Features

- AXI4-Stream input of 2 x LANES x 20 bits per beat, tvalid only, gaps allowed, no backpressure.
- Superframe search by pilot correlation at every symbol position, with hunt, verify, lock and loss states and lane-word alignment.
- Pilot-aided coarse frequency estimate over +/-2 GHz with slow tracking and an exact LANES-wide de-rotator.
- Double-buffered transposers through skewed single-port banks, on a fixed schedule that never stalls.
- 2 x LANES DD-PLL lanes with a five-clock loop, head-phase start, seeded integrators and an optional joint phase detector.
- Per-polarization LMS estimate of a symmetric C, with freeze, load and readback.
- 2 x LANES BPS lanes with 16 or 32 test phases over +/-pi/4 or +/-pi/8 and a centered window of 16 to 48 symbols.
- Pilot-based slip correction with segment erasure, applied on readout.
- Two 7-tap baud-rate real FIRs per polarization with sign-error LMS for transmitter skew.
- Max-log LLRs for QPSK, 16-QAM and 64-QAM with a pilot noise estimate, scaling and clipping.
- APB4 register file with shadow and active banks, commit at a superframe boundary, sticky status, level interrupt and counter snapshot.

The interface is specified in `doc/interface.rst`, the algorithms in `doc/datapath.rst` and each unit in `doc/units/`. The C register header is `sw/lds_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog sources; `rtl/lds.f` is the product build (LANES = 128) and `rtl/lds_l8.f` the layout build (LANES = 8) |
| `dv/` | bound checkers (`sva/`), unit and top-level tests (`unit/`, `top/`, `tb/`), proofs (`formal/`), Python models (`model/`), case definitions (`tests/cases/`) |
| `doc/` | specification, architecture, design review and loss budget |
| `syn/` | synthesis and layout configuration for the ASAP7 flow |
| `sw/` | register header |
| `scripts/` | lint, elaboration, test, formal, coverage and mutant scripts, and the generator of the sine table |

## Use

| Command | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on both shipped builds |
| `make elab` | Yosys elaboration of the layout build, failing on latches, loops, undriven or multiply driven nets |
| `make test` | model self-tests, unit tests and top-level tests (`TESTS=dv/unit/regs` runs one folder) |
| `make coverage` | line, branch and cover-point coverage of `rtl/` |
| `make mutants` | the 30 mutants of `dv/mutants/table.tsv`, each against its test |
| `make formal` | SymbiYosys proofs |
| `make synth` | synthesis and timing at the ASAP7 slow corner |
| `make pnr` | the OpenROAD flow at LANES = 8 from the same configuration |

CI runs `bash .ci/run`, which installs NumPy, SciPy and pytest and runs the scripts behind `make lint`, `make elab`, `make test`, `make formal` and `make mutants`, closing with one line of passed and failed checks. Failing cases listed in `dv/known_issues.txt` are counted as failed but do not fail the run. `make coverage` is run outside CI.

## Results

Every figure below names the make target that measured it. Targets are the requirements' figures.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| PLL loop delay | at most 5 cycles | 5 cycles (a phase step at symbol 200 first changes the lane phase at symbol 205) | `make test`, `dv/unit/pll_lane` case `delay` |
| End-to-end latency at S = 512, gapless | at most 2S + 160 = 1184 cycles | 1110 cycles (2S + 86) | `make test`, `dv/top/top_lanes8` |
| End-to-end latency at S = 256, gapless | at most 672 cycles | 598 cycles | `make test`, `dv/top/top_lanes8` case `smoke` |
| Superframes dropped at full rate with a fixed S | none | none over back-to-back superframes, both S | `make test`, `dv/unit/xpose_pair` cases `full_rate`, `full_rate_half` |
| DP-16QAM acceptance at LANES = 128, impairment set with imbalance and skew 0.1T, 17.39 dB, 2^20 symbols per polarization, window over the tone's steepest slope | RTL BER at most 1.2 times the floating-point model's | 1.074e-3 over unerased slots against the model's 9.99e-4, ratio 1.075 (1.106 with each erased bit counted as an error with probability one half, 6.1e-5 of slots erased), every LLR equal to the bit-accurate model, latency 1110 cycles | `make test`, `dv/top/top_lanes128` case `accept16` |
| AWGN only at LANES = 128, +/-pi/8, B = 32, M = 48, 16.54 dB | within 10% of the closed-form 16-QAM BER | 1.114e-3 against 1.003e-3, 11.0% above (the floating-point model alone is 7.0% above), every LLR equal to the bit-accurate model | `make test`, `dv/top/top_lanes128` case `awgn` |
| LLRs and flags against the bit-accurate model, LANES = 8 | every slot | every slot of the default-framing smoke, acceptance (imbalance, skew 0.1T, phase noise, tone, offset), gap and reset cases, and of the 16 directed cases | `make test`, `dv/top/top_lanes8`, `dv/top/top_directed8` |
| C-frozen penalty, 16-QAM, LANES = 8 | a penalty is shown | BER 1.773e-2 frozen at identity against 2.684e-3 adaptive, the same in the RTL and the model | `make test`, `dv/top/top_directed8` cases `iq_frozen`, `iq_adaptive` |
| C convergence, unit level | within 2% of the model's C in 2^18 symbols | 1.13% (X) and 1.38% (Y) of the symmetric factor of the inverse of W after 128 updates | `make test`, `dv/unit/iqest` case `converge` |
| Floating-point model in AWGN, +/-pi/8, B = 32, M = 48 | within 10% of the closed form | 1.054 with PLL.KP = 6, PLL.KI = 12 and C and skew frozen, 1.291 at register defaults | `python3 dv/model/loss_budget.py`, `doc/loss_budget.rst` |
| Model 1e-3 SNR, 16-QAM impaired | | 17.38 dB (closed form 16.54 dB) | `python3 dv/model/ber.py qam16_impaired` |
| Model 1e-3 SNR, QPSK impaired | | 10.43 dB (closed form 9.80 dB) | `python3 dv/model/ber.py qpsk_impaired` |
| Model 1e-3 SNR, 64-QAM impaired | | not reached, BER floor near 2e-3 | `python3 dv/model/ber.py qam64_impaired` |
| PLL lane, ASAP7 slow corner, 2.5 ns | no negative slack | +793 ps setup after floorplan, 22,523 cells, 2,698 um2 | `make synth` |
| BPS lane, ASAP7 slow corner, 2.5 ns | no negative slack | +820 ps setup after floorplan, 94,965 cells, 11,687 um2 | `make synth` |
| Line and branch coverage of `rtl/` | 90% each | 99.6% line, 98.5% branch (passing cases only), 10 of 28 cover points | `make coverage` |
| Mutants | every one killed, at most two waived | 30 of 30 killed (27 in the full run, the three survivors killed after new checks) | `make mutants`, `dv/mutants/table.tsv` |
| Proofs | pass | transposer pair (bounded, 48 and 38 cycles), sync state machine (unbounded), shadow commit (k-induction, depth 10), NCO (unbounded) | `make formal` |

`make pnr` runs the stock OpenROAD flow at LANES = 8 from `syn/l8/config.mk`, the same configuration and SDC as the rest of `syn/`. It was not run: the 8-lane design is estimated at 1.9 million cells from the lane figures above, and its synthesis did not finish in 32 minutes on this machine. A single PLL lane was taken through clock-tree synthesis (+565 ps setup, +0.19 ps hold) and global routing (+495 ps setup, +21 ps hold) before detailed routing was stopped for lack of memory. The full-size design (`make synth SYN_RUNS=full`, about 30 million cells) was not synthesized.

## Known issues

- 64-QAM under the 140 MHz tone: every lane's integrator starts from the lane mean of the previous superframe, as specified, which is up to about 60 MHz stale for the last sub-blocks on the tone's steepest slope. The floating-point model then has a BER floor near 2e-3, so 64-QAM has no 1e-3 operating point and use case 2 for 64-QAM is unmet. A per-lane seed with the superframe-to-superframe trend removes the floor in a model experiment; it is not built.
- The first superframe after a lock can carry wrong segments without the erasure flag under the full impairment set at LANES = 8, where the FOE acquires from few heads. Directed cases `commit_m`, `foe_minus2g` and `accept64` fail on this, and use case 6 is unmet for them.
- A QPSK symbol deletion whose next head check passes by chance lets wrong segments through (`deletion`). A noise-only cut can keep lock through chance head matches (`relock_noise`). A transmitter seed change without a commit reacquires in four superframes instead of three (`seed_foreign`).
- Large imbalance (eps_g of 0.2 and phi_e of 20 degrees or more) with phase noise and the tone does not converge from C = identity. Software must load a starting C (C_X0 to C_Y1 with COMMIT.LOAD_C).
- In the floating-point model the AWGN figure is 1.054 only with the adaptive C and skew frozen and smaller PLL gains. At register defaults the model is 1.291 of the closed form, because the C and skew updates shrink the gain by about 2% under AWGN.
- The AWGN acceptance at LANES = 128 misses its target: the RTL is 11.0% above the closed form, against 10%. The RTL equals the bit-accurate model, and the floating-point model alone is 7.0% above, so the rest is fixed-point loss in the chain. The case `top_lanes128/awgn` asserts the limit and is listed in `dv/known_issues.txt`.
- The BPS test rotations use a multiplier by a mode-selected coefficient, not the shared shift-add constants of the plan, because the constant form made the Verilator model five times larger. The BPS lane is 95k cells.
- The hunt delay lines of lds_fsync are flops (about 3 S_MAX x 76 bits), not RAM.
- At the reset value of CHECK_THR about one false QPSK hunt hit in 64 survives verify, and some sub-blocks then leave unflagged until lock is lost.
- The segment between a slip and the next pilot leaves unflagged in the wrong quadrant, which use case 4 allows. A symbol shift after the last pilot of a sub-block, or in the last sub-block of a superframe, is the residual listed in `doc/interface.rst`.
- Coverage is not yet in CI, because its builds double the CI time. Six cover points (narrow BPS range, 16 phases, P = 128, joint PLL mode, C and skew saturation) are reached by no top-level case.
- The CI run is longer than the ten-minute aim and the half-hour aim: one run of `.ci/run` from a fresh clone took 44 minutes on this 8-core machine, most of it Verilator builds of the top level (the 128-lane build alone takes about 25 minutes).

Failing test cases that stay in the suite are listed, one line each with the reason, in `dv/known_issues.txt`. They are counted as failed and do not fail CI.
