# Lodestone-CPR

Lodestone-CPR is a dual-polarization carrier-recovery and transmitter-impairment compensation block for a 400G-class coherent optical DSP. It takes 128 symbols per clock per polarization from the polarization-demultiplexing equalizer, recovers the carrier with a superscalar-parallel DD-PLL followed by a blind phase search, both with in-loop 2x2 I/Q-imbalance compensation, corrects cycle slips with pilots, equalizes transmitter skew and hands 6-bit LLRs to the FEC. At 400 MHz the 128 lanes carry 51.2 GBd per polarization.

```
             natural order                 lane order (lane k = sub-block k)               natural order
 s_axis -> fsync -> foe -> xpose_in ==> pll ==> bps ==> slip ==> xpose_out -> skew -> demap -> m_axis
                      |                 ^ |               |          ^
                      +-- head tap -----+ +-> iqest (C)   +-> side   +-- tail status of the next head
 APB <-> regs <-- mon <-- statistics of every unit                                        irq <-
```

## Features

- AXI4-Stream input of 2 x LANES x 20 bits per beat, tvalid only, gaps allowed, no backpressure.
- Superframe search by pilot correlation at every symbol position, with hunt, verify, lock and loss states, lane-word alignment, and a candidate framing that is verified while locked and takes over after a transmitter change. Every head of a hunt candidate must carry an energy floor and a tenth of the energy of the four heads, so a candidate that lies partly in a loss of signal, as zeros or as noise, does not pass.
- Pilot-aided frequency estimate over +/-2 GHz that cancels the transmitter's I/Q image by pilot parity, is refined over a lag of P symbols with a check against aliasing, and tracks slow drift, with an exact LANES-wide de-rotator. A head with a quarter or half phase step inside it is left out of the estimate.
- Double-buffered transposers through skewed single-port banks, on a fixed schedule that never stalls.
- 2 x LANES DD-PLL lanes with a five-clock loop, a start from the head pilots after the last quarter step among them (found by a pair test turned back by the FOE word across +/-2 GHz), per-lane integrator seeds from the lane mean and its trend, and an optional joint phase detector. A lock detector and a departure check erase lanes that do not track.
- Per-polarization LMS estimate of a symmetric C with freeze, load and readback, which holds its off-diagonal terms while a diagonal term saturates.
- 2 x LANES BPS lanes with 16 or 32 constant shift-add test rotations over +/-pi/4 or +/-pi/8 and a centered window of 16 to 48 symbols.
- Pilot-based slip correction applied on readout, with segment, guard, lane and superframe erasure, and an end check of each lane's last phase against the next head phase that fails from 1/8 turn (7/64 turn in 64-QAM) and also erases the first head pilots of the next sub-block, across a superframe boundary too. A pilot without signal fails. In 64-QAM a segment, the last one included, is erased when the BPS angle of its lane walks from its value at the opening pilot or the BPS misfit of the segment is high against the middle segment misfits of lanes 0 to 7 in the superframe before, with a lower bound for the first and last segment, whose BPS windows are shorter.
- Two 7-tap baud-rate real FIRs per polarization with sign-error LMS for transmitter skew.
- Max-log LLRs for QPSK, 16-QAM and 64-QAM with a pilot noise estimate that leaves out pilots decided in another quadrant, scaling and clipping. The first superframe after a lock leaves erased.
- APB4 register file with shadow and active banks, commit at a superframe boundary, sticky status, level interrupt and counter snapshot. Load requests of C and skew taps are carried past a dropped or abandoned superframe.

The interface is specified in `doc/interface.rst`, the algorithms in `doc/datapath.rst` and each unit in `doc/units/`. The C register header is `sw/lds_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog sources; `rtl/lds.f` is the product build (LANES = 128) and `rtl/lds_l8.f` the layout build (LANES = 8) |
| `dv/` | bound checkers (`sva/`), unit and top-level tests (`unit/`, `top/`, `tb/`), proofs (`formal/`), Python models (`model/`), case definitions (`tests/cases/`), mutant table |
| `doc/` | specification, design review, residual error cases, test plan, loss budget, fixed-point loss and synthesis |
| `syn/` | synthesis and layout configuration for the ASAP7 flow |
| `sw/` | register header |
| `scripts/` | lint, elaboration, test, formal, coverage, mutant, gate-level and stress scripts, and the generator of the sine table |

## Use

| Command | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on both shipped builds |
| `make elab` | Yosys elaboration of the layout build, failing on latches, loops, undriven or multiply driven nets |
| `make test` | model self-tests, unit tests and top-level tests (`TESTS=dv/unit/regs` runs one folder without the model self-tests, and `PYTEST=1` adds them) |
| `make coverage` | line, branch and cover-point coverage of `rtl/` |
| `make mutants` | the 30 mutants of `dv/mutants/table.tsv`, each against its test |
| `make formal` | SymbiYosys proofs |
| `make accept` | the product-size cases with accept64 and accept_qpsk at 2^20 symbols per polarization |
| `make synth` | hierarchical synthesis and timing at the ASAP7 slow corner (`SYN_RUNS=full` for LANES = 128) |
| `make pnr` | the OpenROAD flow for every unit of the LANES = 8 build, whole below about 40,000 cells and unit by unit above, from the same configuration and SDC, with a supply check and a reset check of each routed netlist from unknown state in Icarus (`PNR_RUNS` selects runs) |
| `make gate` | one LANES = 8 top-level case with the synthesized netlist of each unit swapped into the RTL top in turn, against the bit-accurate model (`GATE_RUNS` selects units) |
| `make stress` | the random recovery stress through the bit-accurate model at LANES = 8 and 128 (`FIRST`, `COUNT`, `LANES`, `JOBS`), outside CI |

CI runs `bash .ci/run`. It installs NumPy, SciPy and pytest, then runs the model self-tests and the scripts behind `make lint`, `make elab`, `make test` with coverage counters, `make coverage`, `make formal` and `make mutants` side by side in one pool of job slots, and closes with one line of passed and failed checks. Failing cases listed in `dv/known_issues.txt` are counted as failed but do not fail the run. A coverage figure below 90% and an unhit cover point fail the run.

## Results

Every figure below names the make target that measured it. Targets are the requirements' figures. The product-size figures come from one run of `bash .ci/run` from a fresh clone with an empty HOME at commit 33a3fd7, in which every LLR and flag of every top-level case, at both sizes, equalled the bit-accurate model. The commits after it change documents only.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| PLL loop delay | at most 5 cycles | 5 cycles (a phase step at symbol 200 first changes the lane phase at symbol 205) | `make test`, `dv/unit/pll_lane` case `delay` |
| End-to-end latency, gapless | at most 2S + 160 cycles (1184 at S = 512, 672 at S = 256) | 1110 cycles at S = 512 (2S + 86), 598 at S = 256 | `make test`, every case of `dv/top/top_lanes128`, and `dv/top/top_modes8` case `s_double` |
| Superframes dropped at full rate with a fixed S | none | none over back-to-back superframes, both S | `make test`, `dv/unit/xpose_pair` cases `full_rate`, `full_rate_half` |
| DP-16QAM acceptance at LANES = 128, imbalance and skew 0.1T, 17.17 dB, 2^20 symbols per polarization, window over the tone's steepest slope | RTL BER at most 1.2 times the floating-point model's | 1.076e-3 (8,807 errors) against the model's 1.002e-3 on the same unerased slots, ratio 1.074 | `make test`, `dv/top/top_lanes128` case `accept16` |
| DP-QPSK acceptance at LANES = 128, 10.43 dB, 2^20 symbols per polarization | ratio at most 1.2 | 8.79e-4 against 8.27e-4, ratio 1.063 (1.055 over the 2^18 symbols of `accept_qpsk`) | `make test`, cases `accept_qpsk_full` and `accept_qpsk` |
| DP-64QAM acceptance at LANES = 128, 25.58 dB, 2^20 symbols per polarization | ratio at most 1.35 | 8.74e-4 (10,736 errors) against 9.63e-4 (11,831), ratio 0.907, and 2.134e-3 (6,526) against 1.988e-3 (6,079), ratio 1.074, over the 2^18 symbols of `accept64` from the second superframe after the lock | `make test`, cases `accept64_full` and `accept64` (also `dv/run_test.sh dv/top/top_lanes128` with `CASES`) |
| AWGN only at LANES = 128, 16.54 dB, profile without laser phase noise, 2^20 symbols per polarization after the first superframe after the lock | within 10% of the closed-form 16-QAM BER | not met: 1.126e-3 (9,237 errors in 8,204,376 bits) against 1.000e-3, 12.6% above (1.126 +/- 0.010), every LLR equal to the bit-accurate model | `make test`, case `awgn` |
| C estimation at LANES = 128 | within 2% (Frobenius) of the floating-point model's converged C within 2^18 symbols | 0.80% (X) and 0.85% (Y), read back through APB | `make test`, case `iq_adaptive` |
| C frozen at identity at LANES = 128 | a penalty is shown | BER 1.823e-2 against 2.504e-3 adaptive, 7.28 times | `make test`, case `iq_frozen` |
| +/-2 GHz offset with the impairment set at LANES = 128 | no wrong slot without erasure, reacquisition within three superframes | 16-QAM and 64-QAM at both signs pass with no wrong segment, first superframe with data 1029 cycles after the start | `make test`, cases `foe_*` |
| Reset at LANES = 128 in traffic, during hunt and during verify, APB access in the first cycle after reset | every LLR equal to the model, data within three superframes | pass, first superframe with data 1276, 1520 and 1495 input beats after the reference beat, limit below 1536 | `make test`, cases `reset_traffic`, `reset_hunt`, `reset_verify` |
| Reacquisition at LANES = 128 after a loss of signal of one superframe, delivered as zeros or as Gaussian noise of 10 LSB per component (16-QAM and QPSK, S = 256, P = 128 and 64) | data within three superframes | first superframe with data at beat 1536, 512 beats after the return, in `zero_return`, `noise_return_16qam`, `noise_return_qpsk` and `noise_return_p64_16qam` | `make test`, `dv/top/top_lanes128` |
| 64-QAM acceptance channel at LANES = 128 (`track_64qam`, the noise draws 28, 79 and 178 of eight superframes, and draw 28 with a loss of signal in lane 0) | no unflagged wrong segment | met in `track_64qam`, `track_draw28_64qam`, `track_draw79_64qam`, `track_draw178_64qam` and `track_draw28_gap_64qam`. Draws 28 and 79 each left one wrong segment before the drift rule, the gap case one before the ranked reference, and draw 178 one before the bound of the edge segments. Over noise draws 1 to 40 and the draws that failed without the rule, the model leaves none and the rule erases 0.32 % of the segments (Drift in the slip chapter) | `make test`, `dv/top/top_lanes128`; `python3 dv/model/lock_detect.py --tight --drift --case top128_track_64qam --lanes 128 --noise-seeds N` |
| Mode changes under traffic at LANES = 8 (format, P, S, phases, range, M, joint mode, C and skew freeze and load, loads in the commit that drops a superframe, LLR scale, saturation) | every LLR equal to the model, the specified drop count, no unflagged wrong segment, a clean superframe within three | 45 of 45 cases pass, with every checker of `dv/sva` bound | `make test`, `dv/top/top_modes8` |
| Recovery at LANES = 8 (slips, symbol shifts, relocks, cuts, seed changes and framing jumps while locked, commits, resets, +/-2 GHz, low input level, FOE check failures, steps in the head and the channels of seventeen stress draws, among others) | no unflagged wrong segment, data within three superframes | 104 of 105 cases pass, with every checker of `dv/sva` bound and every FOE word compared with the model, among them `step_pull_64qam`, `step_end_pull_64qam`, `silence_qpsk`, `silence_n8_qpsk`, `silence_noise_qpsk`, `noise_return`, the steps in the head of the first sub-block `head_step_sof64`, `head_half_sof64`, `head_step_lock64`, `head_step_gap64` and `head_step_drop64`, and the framing jumps at S = 256 and P = 128 `jump_reach_64qam` and `jump_move_64qam` (no wrong segment), while `stress_jump_64qam` fails its reacquisition check (data 990 beats after the jump against 768, Known issues). The latest data comes 764 beats after an event against 768 (`stress_late_qpsk`) and 1333 beats after a framing jump against 1536 (`doc/residuals.rst`) | `make test`, `dv/top/top_directed8` |
| Random recovery stress (bit-accurate model, outside CI) | no unflagged wrong segment or moved slot, data within three superframes | not met: on the model of the present commit 997 of 1,000 draws at LANES = 8 (10000 to 10999) pass, and no draw leaves a wrong segment or a moved data slot without erasure. Draw 10373 brings data 990.375 beats after a framing jump against 768, draw 10840 857.125 against 768 and draw 10860 1964.75 against 1536. At LANES = 128, 100 of 100 draws (10000 to 10099) pass, the latest at 0.996 of the limit, and at LANES = 8 200 of 200 further draws (11000 to 11199) pass | `make stress FIRST=10000 COUNT=1000 LANES=8 JOBS=2`, `make stress FIRST=10000 COUNT=100 LANES=128 JOBS=3`, `make stress FIRST=11000 COUNT=200 LANES=8 JOBS=3` |
| Segments erased by noise alone in QPSK at LANES = 8, S = 512, P = 64, 9.8 dB with the impairment set | at most 2% (slip chapter) | 24 of 1408 (1.70%), equal to the model. On other seeds the model's mean exceeds 2% at this SNR (Tail rule in the slip chapter) | `make test`, case `qpsk_erasure` |
| Line and branch coverage of `rtl/` | 90% each, every cover point | 99.5% of 4,561 lines, 98.3% of 1,629 branches, 44 of 44 cover points, every exclusion row checked against the function or block it names | `make coverage` (in CI) |
| Mutants | every one killed, at most two waived | 30 of 30 killed | `make mutants` (in CI) |
| Proofs | pass | transposer pair (bounded, 48 and 38 cycles), sync state machine with the leaky loss count (unbounded), shadow commit (k-induction, depth 10), NCO (6-step induction) | `make formal` |
| CI time | within half an hour on 8 cores | 17 min 52 s from a fresh clone with an empty HOME at commit 294c0cb, with no other job on the 8 cores, 761 passed and 2 failed, both listed. The commits after it change documents and one comment of the layout settings only | `bash .ci/run` |

### Synthesis and layout

`make synth` synthesizes each unit, lane and slice alone at LANES = 8, at the ASAP7 slow corner and 2.5 ns, and stops after the floorplan, so no wire parasitics or buffering are in its figures. A unit that holds lanes or slices reads them as abstracts, and its figures include them. Every run of the table passes. Each row was made on the commit named, which holds the RTL that the run reads at the present commit, except `top_l8`, which was made on commit 78e178d, before the changes of `lds_fsync`, `lds_foe`, `lds_iqest`, `lds_pll`, `lds_pll_lane`, `lds_pll_seed`, `lds_bps`, `lds_bps_lane`, `lds_slip`, `lds_slip_lane`, `lds_headphase`, `lds_xpose_in`, `lds_xpose_out`, `lds_demap` and `lds_top` that followed it, and was not repeated (`doc/synthesis.rst` gives the commands, run times and memory of each row).

| Run | Cells | Area (um2) | Macros | Worst setup slack (ps) | Commit |
|---|---|---|---|---|---|
| `lane_pll` | 22,337 | 2,622 | 0 | +490.3 | ec2ba12 |
| `lane_bps` | 55,393 | 7,397 | 4 | +640.7 | 6e4d5ee |
| `lane_headphase` | 349 | 54 | 0 | +1718.0 | ec2ba12 |
| `lane_skew` | 123,876 | 14,950 | 0 | +412.6 | 78e178d |
| `lane_demap` | 114,840 | 13,687 | 0 | +803.6 | a39e817 |
| `lane_fsync` | 17,383 | 1,987 | 0 | +421.6 | bedb439 |
| `lane_slip` | 9,741 | 1,119 | 0 | +803.4 | a39e817 |
| `lane_xpose_in` | 542 | 2,871 | 4 | +1663.3 | cd685c7 |
| `lane_xpose_out` | 1,002 | 5,734 | 4 | +1663.3 | cd685c7 |
| `lane_xpose_side` | 823 | 132 | 0 | +1680.1 | cd685c7 |
| `regs` | 9,165 | 1,143 | 0 | +1074.6 | 78e178d |
| `fsync` | 425,391 | 69,611 | 39 | +0.7 | 08ced13 |
| `foe` | 164,000 | 20,798 | 0 | +491.4 | 3b24b69 |
| `xpose_in` | 22,047 | 25,460 | 32 | +1104.8 | cd685c7 |
| `pll` | 463,459 | 55,087 | 0 | +208.2 | 3b24b69 |
| `iqest` | 11,493 | 1,366 | 0 | +874.5 | e74e99f |
| `bps` | 892,198 | 119,267 | 64 | +304.6 | 6e4d5ee |
| `slip` | 76,216 | 9,049 | 0 | +772.1 | a39e817 |
| `xpose_out` | 50,620 | 51,228 | 32 | +1328.0 | a39e817 |
| `skew` | 305,217 | 37,454 | 0 | +412.6 | 78e178d |
| `demap` | 268,663 | 32,517 | 0 | +803.6 | a39e817 |
| `mon` | 16,822 | 2,265 | 0 | +954.2 | cd685c7 |
| `top_l8` (lds_top around the lane and slice abstracts) | 2,516,163 | 398,292 | 158 | +288.9 | 78e178d |

The `pll`, `foe` and `fsync` rows read the modules split out for the layout (`lds_headphase_pair` and `lds_headphase_angle`, `lds_foe_product` and `lds_foe_weight`, `lds_fsync_chain_head` and `lds_fsync_chain_body`), made with `make synth SYN_RUNS="lane_pll lane_headphase pll" NUM_CORES=2`, `SYN_RUNS="lane_foe foe"` and `SYN_RUNS="lane_fsync fsync"`. The worst path of `pll` now runs from the FOE tap input through 41 levels into a pair product of `lds_headphase_pair` (+208.2 ps, against +420.9 ps before the split), and that of `fsync` is still the path from the active configuration into a hunt lane slice (+0.7 ps, against +6.3 ps).

The full-size design (LANES = 128) is synthesized hierarchically (`make synth SYN_RUNS=full`): each lane and slice once, then each unit around their abstracts, then `lds_top` around the unit abstracts. It has no top-level timing figure, which misses the synthesis requirement after two attempts at the full-size clock. The best figures are these, from several commits. `full_pll` passes on commit 402ca84 with the lane control and C copied per group of 8 lanes, before the restart bound of the departure check and the turned pair test. `full_fsync` ran out of memory in technology mapping beside other jobs, `full_xpose_out`, `full_skew` and `full_demap` were stopped unfinished, and `full` was not run (`doc/synthesis.rst`).

| Run | Result | Cells | Area (um2) | Macros | Worst setup slack (ps) | Commit |
|---|---|---|---|---|---|---|
| `lane_foe` | pass | 8,351 | 1,022 | 0 | +1118.4 | fdc6170 |
| `lane_slip` | pass | 9,741 | 1,119 | 0 | +803.4 | a39e817 |
| `full_regs` | pass | 9,133 | 1,146 | 0 | +1099.5 | fdc6170 |
| `full_mon` | pass (before the readback table) | 15,734 | 2,202 | 0 | +312.4 | fdc6170 |
| `full_xpose_in` | pass | 277,546 | 393,880 | 512 | +1001.2 | 7c06648 |
| `full_bps` | pass | 13,943,792 | 1,862,027 | 1,024 | +304.6 | 4487dbd |
| `full_slip` | pass | 1,319,324 | 154,380 | 0 | +803.4 | a39e817 |
| `full_foe` | pass | 1,181,255 | 149,188 | 0 | +626.0 | 64f20be |
| `full_pll` | pass | 6,245,550 | 739,582 | 0 | +369.9 | 402ca84 |

`make pnr` lays out every unit of the LANES = 8 build through the whole OpenROAD flow, from the same configuration and SDC as synthesis. It times each routed block with extracted parasitics at the slow (WC) and fast (BC) corners, checks that every shape of VDD and VSS joins the grid, and starts the routed netlist from unknown state in Icarus to check that every control output is known after reset. A unit below about 40,000 cells is laid out whole. A larger unit is laid out unit by unit: its lanes, slices and the modules named below are laid out as blocks on M2 to M5 (M2 to M6 for the transposer bank), each with an abstract and timing models at both corners, and the run of the unit places them as macros around the rest of its logic, routes over them and checks their netlists with its own. `lds_top` holds only the wiring between the units.

| Unit | Laid out as |
|---|---|
| lds_regs, lds_mon, lds_xpose_in, lds_slip | `regs`, `mon`, `xpose_in` and `slip`, whole, and `lane_slip` and `lane_xpose_in` alone |
| lds_xpose_out | `xpose_out` around 8 `lane_xpose_out` and 8 `lane_xpose_side` blocks |
| lds_foe | `foe` around 8 `lane_foe`, 10 `foe_product` (`lds_foe_product`), 4 `foe_weight` (`lds_foe_weight`) and 1 `foe_update` blocks |
| lds_pll | `pll` around 16 `lane_pll`, `iqest`, `pll_seed`, 6 `headphase_pair` (`lds_headphase_pair`) and 2 `headphase_angle` (`lds_headphase_angle`) blocks, and `lane_headphase` alone |
| lds_bps | `bps` around 16 `lane_bps` blocks on a grid, each lane with its four register-file macros on M2 to M6 |
| lds_skew | `skew` around 8 `skew_fir` (`lds_skew_fir`) and 4 `skew_lms` (`lds_skew_lms`) blocks |
| lds_demap | `demap` around 8 `lane_demap` blocks, slices at a reduced size of one slot (`LDS_DEMAP_SLOTS=1` for these two runs only), because a slice of four slots has about 115,000 cells. Every slot holds the logic of a product slot, and the product, `make synth` and every test keep four |
| lds_fsync | `fsync` around 8 `lane_fsync`, 8 `fsync_chain_head` and 8 `fsync_chain_body` (`lds_fsync_chain_head`, `lds_fsync_chain_body`, the candidate chain of each lane) and 2 `fsync_check` blocks |

The modules `lds_foe_product`, `lds_foe_weight`, `lds_headphase_pair`, `lds_headphase_angle`, `lds_fsync_chain_head` and `lds_fsync_chain_body` were split out of their units for the layout at boundaries that keep every value and latency, and every test gives the results it gave before (`doc/synthesis.rst`, Layout).

| Run | Result | Stage reached | Cells | Area (um2) | Setup WC / BC (ps) | Hold WC / BC (ps) | Unrouted nets | Router violations | Gate reset | Wall time (min) | Commit |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `regs` | PASS | 6_final | 10085 | 1245.7 | 662.4 / 1206.3 | 39.3 / 31.1 | 0 | 0 | pass | 32 | 78e178d |
| `mon` | PASS | 6_final | 16961 | 2353.8 | 630.7 / 1054.5 | 30.3 / 31.9 | 0 | 0 | pass | 27 | 78e178d |
| `lane_slip` | PASS | 6_final | 9636 | 1122.1 | 485.3 / 1258.6 | 52.8 / 37.2 | 0 | 0 | pass | 17 | cf025ba |
| `lane_headphase` | PASS | 6_final | 431 | 59.5 | 1595.8 / 1792.5 | 26.8 / 37.1 | 0 | 0 | pass | 6 | 40bf21e |
| `lane_xpose_in` | PASS | 6_final | 723 | 2889.4 | 1404.7 / 1615.1 | 15.9 / 15.4 | 0 | 0 | pass | 29 | 40bf21e |
| `xpose_in` | PASS | 6_final | 29715 | 26185.5 | 722.1 / 1124.7 | 63.3 / 17.1 | 0 | 0 | pass | 94 | a761f5d |
| `slip` | PASS | 6_final | 76532 | 9209.2 | 539.0 / 1284.6 | 47.6 / 18.9 | 0 | 0 | pass | 102 | a39e817 |
| `lane_bps` | PASS | 6_final | 54456 | 7441.0 | 280.9 / 1162.1 | 72.3 / 7.1 | 0 | 0 | pass | 185 | 238e394 |
| `lane_pll` | PASS | 6_final | 21688 | 2590.5 | 286.7 / 1186.7 | 38.8 / 39.2 | 0 | 0 | pass | 73 | a012370 |
| `iqest` | PASS | 6_final | 11179 | 1370.3 | 619.7 / 1336.2 | 39.6 / 36.0 | 0 | 0 | pass | 44 | a012370 |
| `pll_seed` | PASS | 6_final | 22453 | 2832.3 | 386.7 / 1178.4 | 51.9 / 38.4 | 0 | 0 | pass | 102 | 238e394 |
| `headphase_pair` | PASS | 6_final | 8065 | 940.2 | 297.2 / 1195.6 | 101.6 / 63.6 | 0 | 0 | pass | 28 | 238e394 |
| `headphase_angle` | PASS | 6_final | 6159 | 756.0 | 969.3 / 1707.3 | 50.9 / 46.9 | 0 | 0 | pass | 50 | 238e394 |
| `lane_foe` | PASS | 6_final | 8109 | 1012.1 | 861.4 / 1458.0 | 41.6 / 36.5 | 0 | 0 | pass | 34 | a012370 |
| `foe_product` | PASS | 6_final | 3543 | 419.2 | 427.0 / 1243.1 | 47.7 / 48.4 | 0 | 0 | pass | 14 | 238e394 |
| `foe_weight` | PASS | 6_final | 8509 | 1044.1 | 1051.8 / 1697.2 | 54.9 / 38.6 | 0 | 0 | pass | 28 | 238e394 |
| `foe_update` | PASS | 6_final | 13475 | 1752.7 | 592.4 / 1337.8 | 33.1 / 27.8 | 0 | 0 | pass | 83 | 238e394 |
| `lane_fsync` | PASS | 6_final | 17437 | 2001.2 | 190.4 / 872.6 | 87.6 / 50.1 | 0 | 0 | pass | 68 | 08ced13 |
| `fsync_chain_head` | PASS | 6_final | 11589 | 2039.0 | 944.9 / 1458.6 | 83.6 / 50.1 | 0 | 0 | pass | 69 | 820cf67 |
| `fsync_chain_body` | PASS | 6_final | 12644 | 2087.6 | 1020.1 / 1487.1 | 85.8 / 48.7 | 0 | 0 | pass | 74 | 820cf67 |
| `fsync_check` | PASS | 6_final | 10460 | 1271.5 | 581.2 / 1325.6 | 70.0 / 37.7 | 0 | 0 | pass | 37 | 08ced13 |
| `lane_xpose_out` | PASS | 6_final | 2094 | 5826.2 | 1333.4 / 1610.3 | 33.3 / 26.6 | 0 | 0 | pass | 37 | a012370 |
| `lane_xpose_side` | PASS | 6_final | 1069 | 152.4 | 1530.0 / 1766.8 | 102.4 / 51.6 | 0 | 0 | pass | 5 | a012370 |
| `lane_demap` | PASS | 6_final | 28219 | 3538.7 | 628.7 / 1608.8 | 11.2 / 15.1 | 0 | 0 | pass | 213 | 238e394 |
| `skew_fir` | PASS | 6_final | 30302 | 3692.1 | 309.4 / 1164.8 | 25.0 / 28.0 | 0 | 0 | pass | 111 | 238e394 |
| `skew_lms` | PASS | 6_final | 12856 | 1653.7 | 633.0 / 1120.6 | 44.5 / 43.7 | 0 | 0 | pass | 46 | a012370 |
| `xpose_out` | FAIL | 5_1_grt (stopped) | - | - | - | - | - | - | - | - | 238e394 |
| `foe` | FAIL | 5_2_route (stopped) | - | - | - | - | - | - | - | - | 238e394 |
| `pll` | FAIL | 5_1_grt (stopped) | - | - | -405.4 / - | - | - | - | - | - | 238e394 |
| `demap` | FAIL | 5_2_route (stopped) | - | - | - | - | - | - | - | - | f75b530 |
| `skew` | FAIL | 3_place (4_cts failed) | 13519 | 1953.5 | 506.0 / 1138.8 | 86.5 / 40.5 | - | - | no_netlist | 26 | 238e394 |
| `bps` | FAIL | 4_cts (5_1_grt failed) | 27820 | 2837.1 | 580.8 / 1053.4 | -337.7 / -311.1 | - | - | no_netlist | 39 | 238e394 |
| `fsync` | FAIL | 3_place (stopped) | 82,432 | - | - | - | - | - | - | - | 08ced13 |

The first seven rows are flat runs made on earlier commits, whose module files have not changed since their commits (the packages they read changed only in types, functions and constants that those modules do not use). They were not run again after the flow gained the supply check and the earliest-flop figure, which do not change a flat run otherwise. The rows of commits a012370, 238e394 and f75b530 ran on those commits with their flow, settings and RTL. The runs that started on a012370 took their later steps from the scripts of 238e394, which add only two checks that fail a run, and passed them. The wall times are long because up to seven layout runs shared the 8 cores and 24 GB, and a memory guard paused the youngest layout tool while memory ran short. The first runs of `lane_bps` and `lane_demap` were ended by the kernel for lack of memory in detailed routing and started again from synthesis with `PNR_KEEP=1`, so their wall times include both. The four `fsync` block rows are of earlier commits and have no earliest-flop figure, so the `fsync` parent needs them run again.

No parent passes yet, so `make pnr` fails. Each parent run prints the reference of its port delays after clock tree synthesis (Constraints in the synthesis chapter). The table gives them for the runs of this commit, with the hold buffers of the repair after clock tree synthesis and where each run ended. Times are clock arrivals at the slow (WC) and fast (BC) corners.

| Run | Reference | Earliest flop WC / BC (ps) | Reference WC / BC (ps) | Hold buffers | End |
|---|---|---|---|---|---|
| `xpose_out` | clock pin of side table block `g_side[2]`, -107.5 ps | 1060.0 / 770.2 | 1057.1 / 770.2 | 1,629 | global routing with overflow, stopped in extra iteration 18 of 30 |
| `foe` | clock pin of pilot product block `g_product[1].g_lag[2]`, -56.0 ps | 633.6 / 442.6 | 628.2 / 442.6 | 3,025, and 596 after global routing | no setup violation after clock tree synthesis and after global routing, stopped in detailed routing with 4,141 violations at 60% of the second pass (8,279 after the first) |
| `pll` | clock pin of lane block `g_pol[0].g_lane[1]`, +74.8 ps | 1027.8 / 761.1 | 1023.9 / 761.1 | 2,610 | setup -405.4 ps after the repair, on the C input of the lanes, stopped in global routing with overflow in extra iteration 6 of 30 |
| `skew` | own flop `in_data_q[305]`, -48.7 ps | 867.7 / 604.1 | 867.7 / 604.1 | 7,190, then the buffer limit (RSZ-0060) | hold -490.4 ps at `hdr_in_q` before the repair, stopped in clock tree synthesis |
| `demap` | own flop `u_scale.scale_m_q[146]`, -104.0 ps | 494.8 / 344.7 | 494.8 / 319.0 | 1,920 | no setup violation after clock tree synthesis and after global routing (941 hold buffers there, after 3 extra iterations), stopped in detailed routing at 30% of the first pass with 1,528 violations |
| `bps` | own flop `pipe_q[551]`, -267.0 ps | 1254.2 / 833.0 | 1254.2 / 832.7 | 9,166 | setup -121.7 ps after the repair, at the command input of a lane, and global routing ended with overflow after 30 extra iterations (GRT-0116) |

`xpose_out` ended in the same state as its two runs before, at 45% and at 35%. `pll` misses setup on the same path as before (-396.7 ps in the run of commit ff4ace8), from the C output of the `iqest` block through buffered wire to the C input of lanes spread over the die, which was 589 um wide in that run. `skew` stops as before, because the flops of its header inputs lie about 500 ps further down the parent's own clock tree than its earliest flop. That flop is one of its own, so the new rule did not move the reference. `demap` stopped in detailed placement (DPL-0036) after global routing at 75% and after clock tree synthesis at 65% with 2 um halos, where 24 of 2,165 hold buffers found no legal site. With 5 um halos (commit f75b530) it passed clock tree synthesis and global routing. The detailed routers of `foe` and `demap` took 2 threads each beside other runs, and `foe` had been in its detailed router for about 2.5 hours, with pauses by the memory guard, when both were stopped. `bps` places its 16 lanes on a grid in a die of 273,466 um2 at 55%. Its setup miss lies at the command input of a lane (`ctl_lane_cmd`), and where global routing overflowed was not read from its congestion report. The figures of its row and of the `skew` row come from the report step of `make pnr` at the stage reached, which takes no wire parasitics before routing, so they differ from the repair's figures in the log. `fsync` was not run: it has 82,432 cells of its own around its blocks, which would need about 25 GB in the detailed router. The flat `xpose_out` of earlier commits routes, but in the run reported for commit 2a3d37c it missed hold after detailed routing (WC -46.6 ps, BC -1.5 ps).

`make gate` swaps the synthesized netlists of the named units into the RTL top and runs the `tail_flush` case of `top_lanes8` against the bit-accurate model on seeds 1 and 2 (`dv/gate/top/README.rst`). A unit whose lanes or slices are not named keeps their RTL. Every run below passes on both seeds. The rows with a commit after c46b1f8 take the netlist of the synthesis run of the table above on the same commit or mend (`make gate GATE_RUNS=<runs>`), except the `fsync` and `bps` rows, whose netlists are of earlier RTL, as the rows say. The row of commit cd685c7 was made with `make gate GATE_RUNS="xpose_in mon"`, and a pair of netlists is built together.

| Netlists | Commit |
|---|---|
| `regs` | fdc6170 |
| `skew` (around the RTL of its slices) | 78e178d |
| `demap` (around the RTL of its slices) | a39e817 |
| `iqest` | e74e99f |
| `fsync` (around the RTL of its lanes, before the candidate chain was split into `lds_fsync_chain_head` and `lds_fsync_chain_body`) | bedb439 |
| `foe` | 3b24b69 |
| `pll` with `lane_pll` | 3b24b69 |
| `slip` with `xpose_out` (around the RTL of the bank and side table slices of `xpose_out`) | a39e817 |
| `bps` (around the RTL of its lanes, with the 5-bit misfit before the present one) | 4c78182 |
| `xpose_in` (around the RTL of its bank slices) with `mon` | cd685c7 |

The rows of commit a39e817 were made with `make gate GATE_RUNS="slip xpose_out"` and `make gate GATE_RUNS=demap` (3 min 26 s and 2 min 16 s, largest process 1.9 GB), and those of commit 3b24b69 with `make gate GATE_RUNS=foe` and `make gate GATE_RUNS="pll lane_pll"`. The `fsync` netlist of commit bedb439 was not run again after the chain was split. `lane_bps` was not run, because the verilation of its netlist stopped at a limit of 7 GB, with `bps` as at 9.8 GB alone before. The whole 8-lane netlist did not fit in the memory of this machine as one Verilator build.

## Known issues

Failing test cases stay in the suite and are listed, one line each with the reason, in `dv/known_issues.txt`. They are counted as failed and do not fail CI. The failing cases, the missed targets and the residual error cases of the design are listed below, one line each with the place that gives the detail.

- `top_lanes128/awgn` fails, because the AWGN BER is 12.6% above the closed-form 16-QAM curve against 10%, after three attempts, mostly from the estimate noise of the BPS window at M = 48 and a fixed-point loss of 4.5% on this channel (Loss of the AWGN case in the loss budget, and the fixed-point loss chapter).
- `use_case_6/foe_check_fail` fails, because a failed FOE agreement check on the word acquired after a lock erases one more superframe, so data comes one superframe beyond the three of use case 6 (Agreement check in the lds_foe chapter, design review AG9 and AG11).
- `slip_allowance/departure_false_erasures` fails, because the departure check erases right last segments in 2.1e-4 of the 16-QAM and 64-QAM sub-blocks against the 1e-4 allowed for false end checks (13 of the 15 measured in the second to fourth superframe after a lock), and every rule evaluated on the same samples either kept more than 1e-4 or left a wrong segment without erasure (design review DL17).
- The full-size design has no top-level timing figure, which misses the synthesis requirement, because several full-size unit runs ran out of memory or did not finish, and the rules added since commit 78e178d, whose window-start OR and foreign flags span all 128 lanes, were synthesized at LANES = 8 only (Synthesis and layout above).
- `make pnr` fails, because no parent run passes yet: `xpose_out` has global routing overflow, `pll` misses setup by 405.4 ps on the C path from the estimator to its lanes, `skew` stops at the hold buffer limit with -490.4 ps at its header inputs, `demap` and `foe` were stopped in detailed routing for lack of time, `bps` misses setup by 121.7 ps after clock tree repair, and `fsync` has 82,432 cells of its own, beyond the router memory of the machine, and its blocks were not run again (Synthesis and layout above). One SDC holds the port delays for both corners, so a parent's reference can lie before the earliest flop at one corner (by 25.7 ps in `demap`), which makes hold at the inputs and setup at the outputs harder and the other two checks easier by as much (Constraints in the synthesis chapter). The flat `xpose_out` missed hold after detailed routing by 46.6 ps at WC in the run of commit 2a3d37c.
- The random recovery stress brings data late in six draws at LANES = 8 of the model of commit cd685c7, each of which passes with one rule of the model switched off (`python3 dv/model/stress_rules.py N`): 10840 (an acquisition after a framing jump half an alias off), 10860 and 12935 (lanes erased as shifted lanes while they pull in), 11814 (held QPSK lock flags at N = 2), 11845 and 12329 (the carried QPSK acquisition window). None leaves a wrong segment or a moved slot without erasure (Recovery stress in the residual error cases chapter). On the model of the present commit, draws 10840 and 10860 are still late, and so is draw 10373 (`stress_jump_64qam` below).
- A 16-QAM lane that does not track, or a 64-QAM lane whose BPS angle and misfit stay inside the drift bounds, can leave its last segment wrong without erasure when lanes of its group are off together or it turns within the superframe of a first departure below 75 MHz, because the departure check judges one sample per superframe against the group median (Erasure in the interface chapter, design review DL6, DL8 and DL18).
- The departure check runs only at KI of 10 or more, because the samples of lanes in lock spread beyond its bounds below that, so software should keep KI at 10 or more in 16-QAM and 64-QAM (design review DL16).
- A 64-QAM segment with a sixteenth to a quarter of its bits wrong can still leave without erasure where the walk and misfit of its lane stay inside the drift bounds: 7 of 75,013 segments in the clean runs of design review PS1 at LANES = 8, and 179 in 318 noise draws of `track_64qam` at LANES = 128 on the model before the edge bound, most of them in the first superframe judged, whose reference is formed while the lanes still settle and lies 10 % to 17 % high (design review HS4 and RR3).
- The 64-QAM drift rule erases 0.21 % to 0.48 % more segments on clean traffic at 23 to 25.58 dB with a skew of 0 or 0.1T at P = 64, and 0.95 % (0.1T) to 1.29 % (no skew) at P = 32, where the edge segments are erased 1.4 to 1.9 times as often as an inner one at 0.1T (design review RE1 and RE2), and about one segment with under 2 % of its bits wrong per 100 sub-blocks and polarization, because no bound on the walk or the misfit alone, or on both together, erased every wrong segment of the measured runs, while either of them erased all (Drift in the slip chapter, design review LP6, PS1, DF1 and RD4).
- In 64-QAM a C load, a freeze or gain change of C, or a step of the input level can erase much of its superframe by the misfit, and weakens the misfit test in the superframe after it, because the reference comes from the superframe before (design review RD3). A loss of signal in three or more of lanes 0 to 7 within one segment, or a superframe in which most of those lanes drift, still raises the reference, so the misfit part is weaker for one superframe and only the walk judges where the rise exceeds the margin of a segment. At LANES = 8 and 23 dB, below the acceptance SNR, this left one last segment with 103 of 378 bits wrong without erasure after five of eight lanes drifted in 70 runs of 62 superframes (seed 3541 of `python3 dv/model/lock_detect.py --tight --drift --case top128_track_64qam --lanes 8 --set '{"superframes": 62, "snr_db": 23.0}' --case-seeds 3541`), and none in 100 runs at 25.58 dB (Drift in the slip chapter, design review RR1).
- After a commit that doubles S the lanes start from their last samples plus one period of trend although more periods have passed, so 64-QAM segments drift and are erased instead of kept (design review LP3).
- A turning or partly turning QPSK segment leaves without the lock flag when its lane settled on two segments in a row while it turned, or when a settled lane starts to turn below the limit, at a calculated chance that assumes independent segment counts (Held flags in the lds_pll chapter, design review L2-A, HF1 and RP1).
- An aliased FOE word can still start the lanes without erasure where the agreement check cannot see it: a mixed estimate off by more than one and a half alias limits, a second word on its alias, the check right after a failure, a window that spans a framing jump, or a tracking update at SHIFT of 1 or more, which is not checked (Agreement check in the lds_foe chapter, design review AG10 and RF10, residual error cases chapter).
- A phase step at head pilot 1, 2 or 3 starts its lane in the new phase only when the pilots on either side of the step lie 76 degrees or more apart once the carrier advance is turned out of their product, which noise prevents in about 21% of such steps in QPSK at 10.43 dB and 0.9% to 1.0% in 16-QAM at 17.17 dB from 0 to 2 GHz (none in 64-QAM), and the head phase is then the mean of both phases (`python3 dv/model/head_step.py --offset 0 1 1.5 2 -2`, Head phase in the lds_pll chapter). Such a step also erases the last two segments of the sub-block before it, and at pilot 2 or 3 the two sub-blocks before it whole, because the end check and the foreign flag see it (design review HS3).
- In 64-QAM at 25.58 dB a skew of 0.15T to 0.2T is not equalized, so most slots are erased and the rest carry a bit error rate of 0.03 to 0.13, in the floating-point model as in the bit-accurate one. No case covers it (design review PS4).
- The pilot rules leave rare slots wrong or moved without erasure (slips that cancel, pilots turned by noise, a slip after the last pilot hidden by noise, and symbol shifts or foreign seeds that pass every check by chance), and the derived shift residual of 7.6e-7 per shift at N = 4 and LANES = 8 is questioned by open review rows, with none derived at N = 2 (Erasure in the interface chapter, design review RP2, RX4, RX6 and RX7).
- A loss of signal that covers no pilot position of a lane (a dropout shorter than P between two pilots) leaves that lane's slots without the erasure flag, with zero LLRs for zeros and random hard decisions for low-level noise, because only the pilots judge a segment (design review PS7).
- A phase step is erased to the end of its sub-block instead of corrected from the next pilot when it lies in the last three segments, in the last sub-block, or before a sub-block with a segment erased by lds_slip, because the tail rule needs two later pilots and a clean next lane (Erasure in the interface chapter).
- QPSK noise alone erases more than 2 % of the segments at 9.8 dB on average in the bit-accurate model (3.01 % at 9.8 dB and 1.48 % at 10.43 dB over seeds 11, 101, 201, 301 and 401 of `python3 dv/model/erasure_causes.py --superframes 62 --snr SNR --seed SEED`), so `qpsk_erasure` meets its limit on its own seeds only, and close to 2 % on some seeds at 10.43 dB, because the pilot rules and the erasure of shifted lanes add up (Tail rule in the slip chapter, design review SL5).
- Reacquisition comes one superframe late when a false hunt hit on signal holds VERIFY (about 1.3e-3 of the reacquisitions at LANES = 128, S = 256 and P = 128, estimated), because a hit is ignored while a verify waits for its first result (Reacquisition in the interface chapter).
- At LANES = 8 a false candidate can switch into VERIFY and cost a true lock a reacquisition (about once in 17 days at a head-miss rate of 7.1e-3), a true framing that missed once in its verify is replaced by a false hit with a probability of about 1.4e-3, and a third chance match among the old heads delays a takeover after a transmitter change by one superframe (8.8e-4 to 4.2e-3), because one miss is tolerated and the old lock must show an excess of misses (State machine, Reacquisition and False lock in the lds_fsync chapter).
- `top_directed8/stress_jump_64qam` fails, and at LANES = 8 with S = 256 and P = 128 the FOE word of a lock cannot be refined and carries the skew error of its seven to eleven heads, so data comes later than three superframes after 1 of 60 first locks in 64-QAM, 3 of 40 in 16-QAM and 4 of 40 in QPSK, and after 23 of 120 framing jumps in 64-QAM, 13 of 120 in 16-QAM and 6 of 60 in QPSK at 0.1T, and after more at 0.15T and 0.2T (75 and 105 of 120 in 64-QAM), without a wrong segment (`stress_jump_64qam` brings data 990 beats after the jump against 768, `python3 dv/model/relock_rate.py`, Unrefined word at P = 128 in the lds_foe chapter, design review AN1 and AN4). A rule that refined such a word around the tracked word of the old lock was withdrawn, because with a carrier move at the relock it could lock the lanes one alias off and leave segments wrong without erasure (design review RA1).
- At LANES = 8 in QPSK about one second FOE word after a lock in eleven is more than 8,192 words off, and a carrier that moves by 0.4 to 1.2 GHz at a relock with the same SEED mostly keeps the old word, because a window of seven to eleven heads cannot be refined, so lanes are erased until they pull in or restart and data can come late (Reacquisition at LANES = 8 and Kept word in the lds_foe chapter, design review KW4 and RF8).
- A dropped first superframe after a lock passes its flag to a superframe that starts from a tracking step rather than the acquisition correction, and every drop leaves the seed without the FOE change of the dropped superframe (Late reacquisition in the residual error cases chapter). A LOAD_C or LOAD_SKEW carried past a drop loads the C or taps of the commit that is active when it lands, so software should wait until C_READ or TAP_READ shows the loaded values before the next commit (Where requests meet in the interface chapter).
- While a diagonal term of C saturates, its off-diagonal terms are held and an imbalance change is not tracked, and an off-diagonal term that saturates alone is only clipped, which can leave C singular (Saturated C in the residual error cases chapter). A C loaded with a rotation part beyond about 30 degrees would erase last segments without a slip, because the rotation shifts the end-check sum, which was found by reasoning and is not tested (Right data erased in the same chapter).
