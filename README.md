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
- Superframe search by pilot correlation at every symbol position, with hunt, verify, lock and loss states, a leaky loss count, lane-word alignment, and a candidate framing verified while locked that takes over within three superframes of a transmitter change. One missed head during a verify restarts the count instead of dropping the framing, so a lock still needs K consecutive matches. Every head of a hunt candidate must carry a minimum energy, so all-zero input, as a loss of signal upstream delivers it, never passes the hunt.
- Pilot-aided frequency estimate over +/-2 GHz that cancels the transmitter's I/Q image by pilot parity, refines the word over a lag of P symbols and tracks slow drift, with an exact LANES-wide de-rotator. Words that are not refined mix the coarse angle with a parity-balanced estimate over the span of each head. A word refined from one window is used only when its mixed estimate lies in the inner half of its alias interval or a second word confirms the interval, and otherwise its superframe is erased and the word is acquired again. After a relock with an unchanged SEED the tracked word of the old lock confirms the interval, and the check right after a failed one takes the word of its mixed estimate, so a failure costs one superframe. A tracking window whose coarse angle lies 32,768 words (1.6 GHz) or more from the averaged coarse word, such as a superframe sent with a foreign SEED, is dropped. In QPSK the window of the last acquisition of a lock is carried into the first tracking update, and the tracked word kept at a relock is given up after a gap of S_MAX cycles and is not renewed by a superframe with a missed head.
- Double-buffered transposers through skewed single-port banks, on a fixed schedule that never stalls.
- 2 x LANES DD-PLL lanes with a five-clock loop, head-phase start from the head pilots after the last quarter step among them, a start after a lock from the frequency correction of the FOE, per-lane integrator seeds with the trend of the lane mean, and an optional joint phase detector. A lock detector in every lane counts the large phase errors of each segment and erases a segment whose lane did not track (QPSK, and 16-QAM at P = 128). In QPSK a lane stays flagged from the start of the first superframe after a lock and from every flagged segment until two segments in a row are quiet, and at P = 32 a flagged segment also flags the one before it. In 16-QAM and 64-QAM a lane whose integrator sample lies more than 25 MHz from the median of its group of lanes starts the next superframe from that median, or from the FOE target when half its group or more does, and its last segment is erased when it departs beyond 37.5 MHz twice in a row, by more than 75 MHz or together with half or more of its group.
- Per-polarization LMS estimate of a symmetric C with the slicer decision as regressor, with freeze, load and readback. The off-diagonal terms are held while a diagonal term saturates, so C never collapses to rank one.
- 2 x LANES BPS lanes with 16 or 32 constant shift-add test rotations over +/-pi/4 or +/-pi/8 and a centered window of 16 to 48 symbols.
- Pilot-based slip correction applied on readout, with segment, tail and turn-edge erasure, guard segments on either side of a change of turn (the later one only behind a weak pilot), an end check of each lane's phase against the next head phase for a slip after the last pilot, and the last sub-block of a superframe confirmed by the next superframe's first three heads. A lane is erased whole when one of the next two lanes shows pilots that noise alone does not explain (a failed head decision, or a pilot strong in another turn in QPSK or failing its pass in 16-QAM and 64-QAM), which is how a symbol shift shows, and the last lane on its own such pilots or a failed end check. In QPSK a change of turn stands only where no segment of the next sub-block was erased, and is otherwise erased to the end of its sub-block, always in the last sub-block. A missed head is not erased where every pilot of its sub-block confirms it (eight or more pilots per sub-block). In 64-QAM a pilot turned by about 12 degrees or more (a loose pilot) erases the segments on either side of it, and the end check fails from 7/64 turn.
- Two 7-tap baud-rate real FIRs per polarization with sign-error LMS for transmitter skew.
- Max-log LLRs for QPSK, 16-QAM and 64-QAM with a pilot noise estimate, scaling and clipping. The first superframe after a lock leaves erased.
- APB4 register file with shadow and active banks, commit at a superframe boundary, sticky status, level interrupt and counter snapshot. Load requests of C and skew taps and the first-after-lock flag are carried past a dropped or abandoned superframe.

The interface is specified in `doc/interface.rst`, the algorithms in `doc/datapath.rst` and each unit in `doc/units/`. The C register header is `sw/lds_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog sources; `rtl/lds.f` is the product build (LANES = 128) and `rtl/lds_l8.f` the layout build (LANES = 8) |
| `dv/` | bound checkers (`sva/`), unit and top-level tests (`unit/`, `top/`, `tb/`), proofs (`formal/`), Python models (`model/`), case definitions (`tests/cases/`), mutant table |
| `doc/` | specification, design review, test plan, loss budget, fixed-point loss and synthesis |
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
| `make pnr` | the OpenROAD flow, block by block for the lanes and units of the LANES = 8 build below about 40,000 cells, from the same configuration and SDC, with a reset check of each routed netlist from unknown state in Icarus (`PNR_RUNS` selects blocks) |
| `make gate` | one LANES = 8 top-level case with the synthesized netlist of each unit swapped into the RTL top in turn, against the bit-accurate model (`GATE_RUNS` selects units) |
| `make stress` | the random recovery stress through the bit-accurate model at LANES = 8 and 128 (`FIRST`, `COUNT`, `LANES`, `JOBS`), outside CI |

CI runs `bash .ci/run`. It installs NumPy, SciPy and pytest, then runs the model self-tests and the scripts behind `make lint`, `make elab`, `make test` with coverage counters, `make coverage`, `make formal` and `make mutants` side by side in one pool of job slots, and closes with one line of passed and failed checks. Failing cases listed in `dv/known_issues.txt` are counted as failed but do not fail the run. A coverage figure below 90% and an unhit cover point fail the run.

## Results

Every figure below names the make target that measured it. Targets are the requirements' figures. The product-size figures come from one run of `bash .ci/run` on the merged design (commit 7853692), in which every LLR and flag of every top-level case, at both sizes, equalled the bit-accurate model.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| PLL loop delay | at most 5 cycles | 5 cycles (a phase step at symbol 200 first changes the lane phase at symbol 205) | `make test`, `dv/unit/pll_lane` case `delay` |
| End-to-end latency at S = 512, gapless | at most 2S + 160 = 1184 cycles | 1110 cycles (2S + 86) | `make test`, every case of `dv/top/top_lanes128` |
| End-to-end latency at S = 256, gapless | at most 672 cycles | 598 cycles | `make test`, `dv/top/top_modes8` case `s_double` |
| Superframes dropped at full rate with a fixed S | none | none over back-to-back superframes, both S | `make test`, `dv/unit/xpose_pair` cases `full_rate`, `full_rate_half` |
| DP-16QAM acceptance at LANES = 128, imbalance and skew 0.1T, 17.17 dB, 2^20 symbols per polarization, window over the tone's steepest slope | RTL BER at most 1.2 times the floating-point model's | 1.076e-3 over unerased slots (8,807 errors) against the model's 1.002e-3 on the same slots, ratio 1.074 | `make test`, `dv/top/top_lanes128` case `accept16` |
| DP-QPSK acceptance at LANES = 128, 10.43 dB, 2^20 symbols per polarization | ratio at most 1.2 | 8.81e-4 against the model's 8.27e-4, ratio 1.065 (1.051 over the 2^18 symbols of `accept_qpsk`) | `make test`, cases `accept_qpsk_full` and `accept_qpsk` |
| DP-64QAM acceptance at LANES = 128, 25.58 dB, 2^20 symbols per polarization | ratio at most 1.35 | 8.74e-4 against the model's 9.63e-4, ratio 0.908; over the 2^18 symbols of `accept64`, which start with the second superframe after the lock, 2.130e-3 against 1.988e-3, ratio 1.071 | `make test`, cases `accept64_full` and `accept64` |
| AWGN only at LANES = 128, 16.54 dB, with the profile without laser phase noise (PLL.KP 7, PLL.KI 11, IQ.MU 10, SKEW.MU 12, the rest as `accept16`, adaptation on), 2^20 symbols per polarization after the first superframe after the lock | within 10% of the closed-form 16-QAM BER | not met: 9,237 errors over 8,204,376 unerased data bits, 1.126e-3 against the closed form's 1.000e-3, 12.6% above (1.126 +/- 0.010 in ratio), every LLR equal to the bit-accurate model; the floating-point model is 7.7% above on the same slots; with the acceptance registers the RTL was 14.6% above | `make test`, case `awgn` |
| C estimation at LANES = 128 | within 2% (Frobenius) of the floating-point model's converged C within 2^18 symbols | 0.80% (X) and 0.85% (Y), read back through APB | `make test`, case `iq_adaptive` |
| C frozen at identity at LANES = 128 | a penalty is shown | BER 1.823e-2 against 2.504e-3 adaptive, 7.28 times | `make test`, case `iq_frozen` |
| +/-2 GHz offset with the impairment set at LANES = 128 | no wrong slot without erasure, reacquisition within three superframes | 16-QAM and 64-QAM at both signs pass with no wrong segment, first superframe with data 1029 cycles after the start | `make test`, cases `foe_*` |
| Reset at LANES = 128 in traffic, during hunt and during verify, APB access in the first cycle after reset | every LLR equal to the model, data within three superframes | pass, first superframe with data 1276, 1520 and 1495 input beats after the reference beat, limit below 1536 | `make test`, cases `reset_traffic`, `reset_hunt`, `reset_verify` |
| Mode changes under traffic at LANES = 8 (format, P, S, phases, range, M, joint mode, C and skew freeze and load, loads in the commit that drops a superframe, LLR scale, saturation) | every LLR equal to the model, the specified drop count, no unflagged wrong segment, a clean superframe within three | 45 of 45 cases pass, with every checker of `dv/sva` bound | `make test`, `dv/top/top_modes8` |
| Recovery at LANES = 8 (slips, slips after the last pilot and in the last lane, deletion, relock, noise cut, seed change and framing jump while locked, dropped first superframe after a lock, missed heads, commits, +/-2 GHz, resets, input at 0.2 of its level, a forced FOE check failure and a check after it, QPSK shifts with chance turns, moved symbols and wholly shifted sub-blocks, the channels of seventeen draws of the random stress, a superframe of all-zero input, a hit in the decision of a verify's first miss, FOE copies beyond the step bound and switches next to a close beat, quarter steps at head pilots 1 to 3 in every format, C loaded near its limits, and the edges of the characterized gains) | no unflagged wrong segment, data within three superframes | 86 of 86 cases pass, with every checker of `dv/sva` bound and every FOE word compared with the model; no case leaves a wrong segment or a moved data slot without erasure; `stress_agree_16qam` brings data 735 beats after a deletion (991 before the tracked word of the old lock took part in the agreement check), `insert_move_qpsk` 601 beats after an insertion with a 1 GHz carrier move (857 before the carried acquisition window), `stress_pull_qpsk` 735 and `stress_cut_qpsk` 694, limit below 768; a framing jump while locked gives data 1333 input beats after the jump and a seed jump (`seed_jump`) 1024, limit below 1536; `zero_return` brings data 512 beats after the return of the signal; `stress_late_qpsk` brings data 764 beats after the deletion against 768 | `make test`, `dv/top/top_directed8` |
| Random recovery stress (bit-accurate model, outside CI) | no unflagged wrong segment, data within three superframes | on the model of commit 415ea4d (the RTL of this release), 998 of 1,000 draws at LANES = 8 (10000 to 10999) and 300 of 300 at LANES = 128 (10000 to 10299) pass; no draw leaves a wrong segment or a moved slot without erasure; draw 10840 (QPSK, a framing jump) brings data 857.1 beats after the jump against 768 because the step bound of lds_foe drops a genuine tracking window after the jump, and draw 10860 (QPSK, a commit of S and a jump) 1964.8 beats against 1536 because the erasure of shifted lanes and the carried acquisition window together erase one more superframe (each passes with that rule switched off in the model); on the earlier model of commit ef501b5 the same LANES = 8 draws had passed except 10985, which now passes; draws 11000 to 12999 are in the known issues; not met | `make stress FIRST=10000 COUNT=1000 LANES=8 JOBS=3`, `make stress FIRST=10000 COUNT=300 LANES=128 JOBS=3` |
| Segments erased by noise alone in QPSK at LANES = 8, S = 512, P = 64, 9.8 dB with the impairment set | at most 2% (slip chapter) | 21 of 1408 (1.49%), equal to the model; the bit-accurate model at 10.43 dB, the acceptance SNR at which the slip chapter states the limit, erases 1.91 %, 1.72 % and 1.60 % on seeds 11, 101 and 201 | `make test`, case `qpsk_erasure`; `python3 dv/model/erasure_causes.py --superframes 62 --snr 10.43 --seed SEED` |
| Line and branch coverage of `rtl/` | 90% each, every cover point | 99.4% of 4,379 lines, 98.2% of 1,579 branches, 43 of 43 cover points, with every exclusion row checked against the function or block it names (run at 7853692) | `make coverage` (in CI) |
| Mutants | every one killed, at most two waived | 30 of 30 killed (run at 7853692) | `make mutants` (in CI) |
| Proofs | pass | transposer pair (bounded, 48 and 38 cycles), sync state machine with the leaky loss count (unbounded), shadow commit (k-induction, depth 10), NCO (6-step induction) | `make formal` |
| CI time | within half an hour on 8 cores | 44 min 19 s from a fresh clone with an empty HOME at commit 7853692, beside synthesis, a layout run and other test runs at a load average of 11 to 15 on 8 cores, so not a measure of a quiet machine; 674 passed, 4 failed: `top_lanes128/awgn` (listed), `top_modes8/load_abandon` and `top_modes8/p_commit_loss`, whose eight-superframe streams ended before the clean superframe they look for once the hunt floor moved their lock one superframe later (commit e694032 gives each a ninth superframe, and both then pass), and the model test of the step bound, whose unbounded run no longer showed the fault under the head-phase pair test (commit d20c898 starts every head from pilot 0 in that run, and the test then passes). The later commits change those two case files, that test and documents only | `bash .ci/run` |

### Synthesis and layout

`make synth` synthesizes each unit, lane and slice alone at LANES = 8, at the ASAP7 slow corner and 2.5 ns, and stops after the floorplan, so no wire parasitics or buffering are in its figures (`doc/synthesis.rst`). A unit that holds lanes or slices reads them as abstracts, and its figures include them. Every run of the table passes (`make synth` with `SYN_RUNS` naming the runs, `NUM_CORES` of 1 or 2, on a machine shared with layout runs and tests). Each run was made on the last commit before the RTL it reads changed, or later, so every row but `top_l8` holds the RTL of commit 415ea4d, the RTL of the mend named in its commit column, or the present RTL (commit cd685c7). Each mend was applied to commit c46b1f8, alone or together with the other commit named in its row. `lane_fsync` and `fsync` read both mends of lds_fsync (the verify result before a hit of commit 894ad0c and the energy floor of the hunt of commit 7950632). The rows of commit cd685c7 include the loose 64-QAM pilots of `lds_slip_lane` and the end bounds that `lds_slip_lane` and `lds_xpose_out` take from one function of `lds_pkg`, with the 64-QAM bound at 7/64 turn. They were made with `make synth SYN_RUNS="lane_slip slip xpose_out" NUM_CORES=2` (whose `xpose_out` run failed for lack of the bank and side table abstracts), then `SYN_RUNS="lane_xpose_out lane_xpose_side xpose_out"` and `SYN_RUNS="lane_xpose_in xpose_in mon"`, each with `BUILD=build_syn` and `NUM_CORES=2`. The `pll` row, which contains the estimator, was made on commit 32ef22e of the integration branch, with the 18-bit sum of commit e74e99f and the head-phase pair test in a stage of its own. The 8-lane top around the lane and slice abstracts (`top_l8`, 4,131 s, with its worst path inside the lane command copies of `lds_bps`) was made on commit 78e178d, before the changes of `lds_foe`, `lds_iqest`, `lds_pll`, `lds_pll_lane`, `lds_pll_seed`, `lds_slip`, `lds_slip_lane`, `lds_xpose_in` and `lds_xpose_out` that followed it, and was not repeated, and neither was `top_l8_units`.

| Run | Cells | Area (um2) | Macros | Worst setup slack (ps) | Commit |
|---|---|---|---|---|---|
| `lane_pll` | 22,337 | 2,622 | 0 | +490.3 | ec2ba12 |
| `lane_bps` | 54,410 | 7,264 | 4 | +473.8 | 78e178d |
| `lane_headphase` | 349 | 54 | 0 | +1718.0 | ec2ba12 |
| `lane_skew` | 123,876 | 14,950 | 0 | +412.6 | 78e178d |
| `lane_demap` | 114,840 | 13,687 | 0 | +803.6 | 78e178d |
| `lane_fsync` | 17,286 | 1,958 | 0 | +356.6 | 7950632 |
| `lane_slip` | 7,572 | 876 | 0 | +828.6 | cd685c7 |
| `lane_xpose_in` | 542 | 2,871 | 4 | +1663.3 | cd685c7 |
| `lane_xpose_out` | 1,002 | 5,734 | 4 | +1663.3 | cd685c7 |
| `lane_xpose_side` | 823 | 132 | 0 | +1680.1 | cd685c7 |
| `regs` | 9,165 | 1,143 | 0 | +1074.6 | 78e178d |
| `fsync` | 385,449 | 60,837 | 30 | +21.1 | 894ad0c and 7950632 |
| `foe` | 163,798 | 20,849 | 0 | +515.7 | fae3382 |
| `xpose_in` | 22,047 | 25,460 | 32 | +1104.8 | cd685c7 |
| `pll` | 447,911 | 53,297 | 0 | +428.1 | 32ef22e |
| `iqest` | 11,493 | 1,366 | 0 | +874.5 | e74e99f |
| `bps` | 876,470 | 117,134 | 64 | +304.6 | 78e178d |
| `slip` | 49,974 | 6,049 | 0 | +926.7 | cd685c7 |
| `xpose_out` | 50,361 | 51,196 | 32 | +1306.1 | cd685c7 |
| `skew` | 305,217 | 37,454 | 0 | +412.6 | 78e178d |
| `demap` | 268,309 | 32,478 | 0 | +802.5 | 78e178d |
| `mon` | 16,822 | 2,265 | 0 | +954.2 | cd685c7 |
| `top_l8` (lds_top around the lane and slice abstracts) | 2,516,163 | 398,292 | 158 | +288.9 | 78e178d |

The full-size design (LANES = 128) is synthesized hierarchically (`make synth SYN_RUNS=full`): each lane and slice once, then each unit around their abstracts, then `lds_top` around the unit abstracts. It has no top-level timing figure, which misses the synthesis requirement after two attempts at the full-size clock. The best figures are these, from several commits. `full_pll` failed at -7982.5 ps on commit bb2e681 on the configuration nets of the PLL lanes, each driven by one gate to every lane. The lane control and C now leave registers with one copy per group of 8 lanes, and `full_pll` passes on commit 402ca84 (`make synth SYN_RUNS="lane_pll lane_headphase full_pll"`, 4,299 s) with +369.9 ps in the lanes and +461.1 ps in its own logic, from `xin_pll_ctl` through 31 levels to a copy of C. That commit precedes the restart bound of the departure check in `lds_pll_seed`, whose seed strobe, `first_q` and `offset_q` still reach every lane. `full_fsync` ran out of memory in technology mapping beside other jobs, `full_xpose_out`, `full_skew` and `full_demap` were stopped unfinished, and `full` was not run.

| Run | Result | Cells | Area (um2) | Macros | Worst setup slack (ps) | Commit |
|---|---|---|---|---|---|---|
| `lane_foe` | pass | 8,351 | 1,022 | 0 | +1118.4 | fdc6170 |
| `lane_slip` | pass | 6,850 | 794 | 0 | +887.0 | fdc6170 |
| `full_regs` | pass | 9,133 | 1,146 | 0 | +1099.5 | fdc6170 |
| `full_mon` | pass (before the readback table) | 15,734 | 2,202 | 0 | +312.4 | fdc6170 |
| `full_xpose_in` | pass | 277,546 | 393,880 | 512 | +1001.2 | 7c06648 |
| `full_bps` | pass | 13,943,792 | 1,862,027 | 1,024 | +304.6 | 4487dbd |
| `full_slip` | pass | 937,122 | 111,339 | 0 | +879.6 | fdc6170 |
| `full_foe` | pass | 1,181,255 | 149,188 | 0 | +626.0 | 64f20be |
| `full_pll` | pass | 6,245,550 | 739,582 | 0 | +369.9 | 402ca84 |

`make pnr` lays out each block of the LANES = 8 build below about 40,000 cells through the whole OpenROAD flow, from the same configuration and SDC as synthesis, and times the routed block with extracted parasitics at the slow (WC) and fast (BC) corners. It then starts the routed netlist from unknown state in Icarus and checks that every control output is known after reset. The runs below were made on the RTL of commit 78e178d (the slices on commit 40bf21e, whose RTL is the same), except `lane_fsync` (commit 1f9bbe4), `slip` (the 64-QAM slip rules of commit fc18dd7), `lane_xpose_out` (commit c46b1f8) and `iqest` (the 18-bit sum of C of commit e74e99f, largest process 4.6 GB), with `NUM_CORES` of 2 or 3, beside synthesis and tests, so the wall times are long. Ten of the thirteen blocks laid out pass, and `slip` was still in detailed routing when these figures were recorded, with every net routed, no router violation, no negative setup or hold slack at either corner and a passing reset check. `mon`, which failed global routing on an earlier commit, passes with its readback table.

| Run | Result | Stage reached | Cells | Area (um2) | Setup WC / BC (ps) | Hold WC / BC (ps) | Unrouted nets | Router violations | Gate reset | Wall time (min) |
|---|---|---|---|---|---|---|---|---|---|---|
| `iqest` | PASS | 6_final | 11178 | 1369.8 | 600.4 / 1325.9 | 42.7 / 38.0 | 0 | 0 | pass | 55 |
| `lane_foe` | PASS | 6_final | 8109 | 1012.2 | 849.1 / 1438.8 | 40.5 / 36.4 | 0 | 0 | pass | 45 |
| `lane_slip` | PASS | 6_final | 6744 | 794.0 | 527.7 / 1299.2 | 66.5 / 37.1 | 0 | 0 | pass | 36 |
| `regs` | PASS | 6_final | 10085 | 1245.7 | 662.4 / 1206.3 | 39.3 / 31.1 | 0 | 0 | pass | 32 |
| `lane_pll` | PASS | 6_final | 21658 | 2587.0 | 188.6 / 1147.9 | 46.3 / 33.2 | 0 | 0 | pass | 36 |
| `mon` | PASS | 6_final | 16961 | 2353.8 | 630.7 / 1054.5 | 30.3 / 31.9 | 0 | 0 | pass | 27 |
| `lane_headphase` | PASS | 6_final | 431 | 59.5 | 1595.8 / 1792.5 | 26.8 / 37.1 | 0 | 0 | pass | 6 |
| `lane_xpose_in` | PASS | 6_final | 723 | 2889.4 | 1404.7 / 1615.1 | 15.9 / 15.4 | 0 | 0 | pass | 29 |
| `lane_xpose_side` | PASS | 6_final | 1067 | 152.2 | 1519.9 / 1760.6 | 102.2 / 51.6 | 0 | 0 | pass | 24 |
| `lane_xpose_out` | FAIL | 6_final | 1585 | 5789.9 | 1391.3 / 1613.9 | 33.4 / -6.1 | 0 | 0 | pass | 53 |
| `lane_fsync` | PASS | 6_final | 16975 | 1937.6 | 159.0 / 857.1 | 93.1 / 51.5 | 0 | 0 | pass | 50 |
| `xpose_in` | FAIL | 5_1_grt | 28973 | 26154.6 | 728.9 / 1112.2 | 56.6 / 25.5 | FAIL | FAIL | no_netlist | 88 |
| `slip` (60 %, aspect ratio 3, `syn/pdn.tcl`) | not finished | 5_2_route | - | 6330.6 with tap cells | 634.2 / - after global routing | 19.7 / - after global routing | - | 13,259 after the first pass | - | 94 when recorded |

`lane_fsync` was killed by the kernel for lack of memory beside other jobs and passes alone on commit 1f9bbe4 (`make pnr PNR_RUNS=lane_fsync NUM_CORES=3`, router peak 6.0 GB). `lane_xpose_out`, which the kernel had stopped in detailed routing beside other jobs, was run again on commit c46b1f8 (`make pnr PNR_RUNS=lane_xpose_out NUM_CORES=3`, router peak 3.8 GB). It is routed with no violation and passes its reset check, but fails hold at the fast corner by 6.1 ps, from a bank port flop to a data pin of a macro, whose hold time is 50 ps at both corners. The bank runs now repair hold with a margin of 20 ps (`syn/block/config.mk`), which has not been through a run. The detailed router's memory grows through its first pass with the cell count and with the core area. `slip` at 30 % utilization was killed at 11.5 GB, at 50 % (commit 8d068f4) it reached 70 % of the first pass at 9.6 GB before it passed 11.5 GB and was stopped, and at 57 % and 65 % its square die was too small for its 4,107 pins. `syn/pdn.tcl` joins the M1 and M2 rails with one V1 cut every 0.54 um instead of about 100 cuts per um2 of rows, which cut the router's growth over an empty core by a third in a probe (`doc/synthesis.rst`). With that grid, 60 % and a core three times as tall as wide, `slip` on the RTL of commit fc18dd7 (`make pnr PNR_RUNS=slip NUM_CORES=3`, started 04:08) placed its pins in 4,842 slots, passed global routing with no overflow, +634.2 ps of setup and +19.7 ps of hold slack at the slow corner, and ended the first pass of the detailed router with 13,259 violations at a peak of 9.1 GB. Its repair passes were running when these figures were recorded, so it has no routed result, no fast-corner figure and no reset check. `xpose_in` grew to 17.8 GB at 30 % with a halo of 6 um. It now takes 45 %, a halo of 4 um and the thinned grid, which have not been through a run, because only one layout runs at a time on this machine and no slot was left in which its run could end. `lane_bps` and `xpose_out` were not laid out on the present RTL. The units above 40,000 cells have no layout of their own logic (the parts of `lds_fsync`, `lds_foe`, `lds_pll`, `lds_bps`, `lds_skew` and `lds_demap` outside their lanes and slices), and `lds_skew_slice` and `lds_demap_slice`, at more than 100,000 cells each, have none either, so large parts of `rtl/` are inside no routed run. This misses the layout requirement after two attempts, and the figures above are the best.

`make gate` swaps the synthesized netlists of the named units into the RTL top and runs the `tail_flush` case of `top_lanes8` against the bit-accurate model on seeds 1 and 2 (`dv/gate/top/README.rst`). A unit whose lanes or slices are not named keeps their RTL. Every run below passes on both seeds. The rows with a commit after c46b1f8 take the netlist of the synthesis run of the table above on the same commit or mend (`make gate GATE_RUNS=<runs>`). The two rows of commit cd685c7 were made with `make gate GATE_RUNS="slip xpose_out"` and `make gate GATE_RUNS="xpose_in mon"`, each pair of netlists in one build.

| Netlists | Commit |
|---|---|
| `regs` | fdc6170 |
| `skew`, `demap` (around the RTL of their slices) | 78e178d |
| `iqest` | e74e99f |
| `fsync` (around the RTL of its lanes) | 894ad0c and 7950632 |
| `foe` | fae3382 |
| `pll` with `lane_pll` (before the pair test of the head phase had a stage of its own; the netlist of commit 32ef22e, which meets the clock, was not run) | 921ef50 and e74e99f |
| `slip` with `xpose_out` (around the RTL of the bank and side table slices of `xpose_out`) | cd685c7 |
| `xpose_in` (around the RTL of its bank slices) with `mon` | cd685c7 |

`bps` and `lane_bps` were not run, because the verilation of `lane_bps` alone had passed 9.8 GB. The whole 8-lane netlist did not fit in the memory of this machine as one Verilator build.

## Known issues

- The AWGN acceptance of use case 1 misses its limit after three attempts, and the best figure is 12.6% above the closed-form 16-QAM curve (1.126 +/- 0.010, `top_lanes128/awgn`, equal to the bit-accurate model) against 10%. The case runs with the profile without laser phase noise of `doc/interface.rst`, which the floating-point model chose on other seeds and which gained 2 points over the acceptance registers (14.6%). The floating-point model alone is 7.7% above on the same slots. On the channel of the case 0.9% of that is the noise of the stream itself, and most of the rest is the estimate noise of the BPS window at M = 48, the top of its register range. Test phases that contain zero gain only 0.5% there, because that noise spreads the winning phase over more than the half step. The fixed-point chain adds 2% to 4.5% (4.5% on the channel of the case). Exact BPS distances and sums would win back 2.1% of it, and with test phases that contain zero as well the bit-accurate model would still be 1.091 times the closed form, within one standard deviation of the limit, so neither was built. The 1.5% of fixed-point loss left outside the BPS arithmetic was not located (`python3 dv/model/awgn_loss.py`, `doc/loss_budget.rst`, `doc/fixed_loss.rst`). The case asserts the limit and is listed.
- In 16-QAM and 64-QAM, where the lane lock detector is off (16-QAM below P = 128), a lane that does not track is caught by its pilots (in 64-QAM also by the loose pilots below) and otherwise only by the departure of its integrator sample at S - 16 from the median of its group of up to 16 lanes. A lane more than 25 MHz from the median restarts the next superframe from the median, or from the FOE target when half its group or more restarts (rows DL6 and DL7 of the design review). Its last segment is erased only when it lies more than 37.5 MHz from the median twice in a row, more than 75 MHz, or with half its group or more, which mends `top_directed8/stress_drift_64qam` and draws 5571 and 2328 of the recovery stress. The median keeps lanes in lock from departing when a minority of their group is off together (row DL2). Lanes off together pull the median toward them, so with six or seven of 16 off together they restart only from about 33 to 37 MHz, and a 64-QAM lane beyond the pull-in of about 35 MHz can then stay off and leave its last segment wrong. With half a group off together and less than 50 MHz from the other half no lane restarts, and up to 75 MHz no last segment is erased. The check also misses a lane that turns within the superframe of a first departure below 75 MHz (seen once in the recovery stress at LANES = 128, `top_lanes128/stress_depart_64qam`, which the 64-QAM end bound now erases), one that runs off after its sample, the segments before the last of the superframe in which it departs, and a group whose lanes are off together in the same direction. In 64-QAM the loose pilots and the end bound of the item after next catch such lanes once their output turns far enough. Judged on the hard decisions of the data it erases (`python3 dv/model/lock_detect.py --departures --audit`), on clean traffic at the acceptance SNRs and KI = 10 it erased right last segments in 15 of 72,960 sub-blocks at LANES = 8 and 128 (2.1e-4, 95 % interval 1.2e-4 to 3.4e-4), which misses the 1e-4 per sub-block that the slip chapter allows for false end checks. Thirteen of them fall in the second to fourth superframe after a lock, and from the fifth on it erased 2 in 57,984 (3.4e-5). LANES = 128 gave none in 30,720. The check runs only at KI of 10 or more, because below it the samples of lanes in lock spread beyond its bounds (1.1e-2 false erasures at KI 9 in 64-QAM), so software should keep KI at 10 or more in 16-QAM and 64-QAM. A lane turning within the superframe of its first departure was not seen to leave its last segment wrong in 230 first departures, which bounds that residual below 1.6e-2 per first departure at 95 % only. With the rule before the restart bound, draws 10000 to 10059 of the recovery stress at LANES = 8 pass (`FIRST=10000 COUNT=60 LANES=8 scripts/stress.sh`), and with it draws 2328 and 5571 pass.
- The random recovery stress (`make stress`, a model run outside CI; the bit-accurate model equals the RTL in every top-level case) found new classes of failure from draw 11000 on. On the model of commit 1f9bbe4 draws 11000 to 12999 at LANES = 8 failed in six draws: wrong segments without erasure in 11065 (a QPSK lane turning through a segment that the lock detector missed), 11077 (a 64-QAM seed trend running away after QPSK restarts), 11405, 12257 and 12374 (64-QAM superframes with a foreign SEED that moved the tracked FOE word onto the next alias), and 12492 (no data after a cut, because the draw's stream ended before the limit; the stress now lengthens such draws). Draws 11000 to 11276 at LANES = 128 failed in 11056 (data 768.27 beats after a cut against 768), 11209 and 11268 (one wrong 64-QAM last segment each). On the release model draws 11000 to 11299 at LANES = 128 pass 297 of 300 and fail in the same three (`make stress FIRST=11000 COUNT=300 LANES=128 JOBS=5`). On the integrated model every LANES = 8 draw above passes (held lock flags, the step bound of lds_foe and the erasure of shifted lanes), and draws 11065, 11077, 11405 and 12492 are passing directed cases (`stress_turn_qpsk`, `stress_trend_64qam`, `stress_track_64qam`, `stress_cut_qpsk`). On the model of the integrated commit 415ea4d four draws of 11000 to 12999 that were on time on commit 1f9bbe4 bring data late: 11814 and 11845 (QPSK, data 768.0 beats after the event against 768), 12329 (QPSK, 785.5 against 768) and 12935 (64-QAM, 2048 against 1536 after a superframe with a foreign SEED). Switching the rules of the bit-accurate model off one at a time gives one cause each. In 11814 (S = 256, P = 128, N = 2) every lane restarts from the FOE window after the relock and is flagged in segment 0, and a held flag needs two quiet segments in a row to clear, which N = 2 never allows, so every sub-block is erased. In 11845 and 12329 the carried QPSK acquisition window moves the restart target or the tracked word further from where the lanes settle (a target of -3,635 instead of -9,352 with the lanes near -13,700 in 11845, a marginal 640 words in 12329). In 12935 the 64-QAM pilots fail in most segments after the relock while the lanes lie 120 to 200 MHz off, so nearly every lane shows foreign pilots and the erasure of shifted lanes erases three whole superframes where the other rules left 9 to 32 % of the data. 11814 and 11845 miss only because data at exactly 3 S counts as late. These draws are not directed cases. At LANES = 128, 11209 and 11268 left one wrong 64-QAM segment each and are the directed cases `top_lanes128/stress_resize_64qam` and `top_lanes128/stress_depart_64qam`, which the loose pilots and the 64-QAM end bound now erase (design review LP2 and LP3). The cause of 11209 stays: the lanes of the first superframe after a commit that doubles S start from their last samples plus one period of trend, 38 to 56 MHz off, and their drifting segments are erased rather than kept. A trend added once per elapsed period mended it in a scratch model and was not built. Draw 11056 was late by a fraction of a beat at LANES = 128, because a false hunt hit from a window mostly in the zeros of its cut held VERIFY and hid the true hit. With the floor on the energy of every hunt head it passes at 0.667 of the limit (`make stress FIRST=11056 COUNT=1 LANES=128 JOBS=1`), and the other draws were not run again. The totals of `make stress` on commit 415ea4d are in the results table, where draws 10840 and 10860 of the fixed range are late as well, and neither is a directed case.
- A 64-QAM lane that stops tracking drifts while its phase errors look like those of a lane in lock, and lds_bps follows it only up to its outermost test phase. lds_slip therefore takes a 64-QAM pilot whose output is turned by about 12.4 degrees or more (component magnitudes 48 lsb apart) as failed in its segment rule, and fails the 64-QAM end check from 7/64 turn instead of 1/8 (design review LP1). In the bit-accurate model at LANES = 128 this erases the 7 wrong segments that the acceptance channel with the acceptance registers (KP 5, KI 11, JOINT, M 48, NARROW) left in three seed sets of eight superframes, and 0.11 % to 0.16 % more segments besides (`python3 dv/model/lock_detect.py --tight --case top128_track_64qam --lanes 128 --case-seeds 11 21 31`, lds_slip chapter, `top_lanes128/track_64qam`). A drifting lane whose output stays inside both bounds is not caught, and 64-QAM segments turned by less than 12 degrees can still carry many wrong bits. On clean 64-QAM traffic at LANES = 8 the loose pilots erased 6 of 15,104 segments (3 loose pilots in 944 sub-blocks, about 3e-3 per sub-block, `python3 dv/model/erasure_causes.py --format 64qam --snr 25.58 --superframes 62 --seed SEED`, seeds 11 and 101), which is 0.04 % of the segments but would miss the 1e-4 per sub-block that the slip chapter allows for false end checks, and the 64-QAM end bound erased none. Neither rule acts in QPSK or 16-QAM. With them the RTL of `accept64_full` makes 10,738 hard-decision errors against the floating-point model's 11,831 on the same slots (ratio 0.908) and `accept64` 6,513 against 6,079 (1.071), every LLR equal to the bit-accurate model (`dv/run_test.sh dv/top/top_lanes128` with `CASES`, not a full `.ci/run`). End sums from 33 to 53 in 64-QAM, below the new bound, left last segments with 3 to 75 of 378 bits wrong in 11 of about 5,660 end checks on clean traffic at LANES = 8, fewer than the quarter that the segment check counts as wrong but far above the mean (design review LP6, not mended).
- In QPSK the lock detector holds its flag from the first superframe after a lock and from every flagged segment until two quiet segments in a row (design review HF1). A turning or partly turning QPSK segment then leaves unflagged only when its lane settled on two segments in a row while it turned, or when a lane that had settled starts to turn below the limit. None of the 101,000 turning segments of `python3 dv/model/lock_detect.py --turning` left unflagged, and 3e-9 per lock is calculated assuming independent segment counts, which was not checked. The held flags erase the segments in which lanes pull in after a relock, which brought draw 11321 of the stress to its limit before the foreign flag was held down for lanes flagged throughout. A lane whose detector flagged every segment but the last restarts the next superframe from the FOE update's target, which is not asserted by a checker. In 16-QAM at P = 32 and 64 and in 64-QAM the detector is off.
- The FOE agreement check (lds_foe chapter) still passes an aliased word when the mixed estimate is off by more than one and a half alias limits, when a second word lies on its alias, or when the coarse angle and the current word share a wrong alias, and a tracking update with SHIFT of 1 or more is not checked. In the bit-accurate model it removed every aliased word of the measured runs (15 of 1,200 checked updates in 16-QAM at SHIFT = 0 and LANES = 8, 61 of 600 at a skew of 0.2T) and failed none. The aliased mixed word after a switch, which a review model found about once in a thousand windows, never occurred there, so the directed case `top_directed8/alias_track` lands a tracked word at SHIFT = 0 on the alias instead, and at LANES = 128 `top_lanes128/alias_tone_qpsk` drives the tracked coarse angle beyond the alias limit with a phase tone at a third of the symbol rate, outside the impairment set of the requirements, where two of its three checked updates would land on the alias without the check. Its lanes erase every slot, so that case checks the FOE words and the equality with the model only. The erasure after a failed check runs only where a case forces the failure (`top_directed8/alias_fail`, `top_directed8/alias_retry`, `top_lanes128/foe_fail_16qam`); draw 10985 of the recovery stress (`top_directed8/stress_agree_16qam`), the only unforced failure found in a directed channel, now passes on the tracked word of the old lock. At LANES = 128 the RTL with the check passes `foe_fail_16qam`, `foe_plus2g_16qam`, `foe_minus2g_16qam` and `accept16` with every LLR equal to the model. Verilator lint and slang of the product build pass. A failed check on the word acquired after a lock delays data by one superframe beyond the reacquisition bound of use case 6 (`use_case_6/foe_check_fail`, listed). The check after a failure cannot fail, so the delay is exactly one superframe (design review AG11). After a relock with the same SEED the refined tracked word of the old lock votes for m, which removes the false triggers of the measured relocks, but after a first lock or a change of SEED the second word of a lock still fails in 1 of 400 draws at 17.17 dB with a skew of 0.2T and in 3 and 6 of 400 at 15 and 14 dB (design review AG9). A carrier that moves by 0.6 to 1.0 GHz at a relock with the same SEED lets the old word confirm an aliased m, 8 of 13,600 move cases at 15 and 14 dB and none at 17.17 dB (AG10). Because the acquisition after a failure shares heads with the failed window and takes its refined m as the second word, or passes on m alone, an aliased m can confirm itself there, which was not measured. A window that spans a framing jump at SHIFT = 0 holds heads of two framings, and its m can lie far beyond the alias limit or agree with A_c on a wrong alias, which the check passes (three of 42 checked updates in `python3 dv/model/foe_agree.py top_dir_stress_alias_16qam --runs 6 --superframes 10 --set '{"snr_db": 17.17}'`, where the rule without the check passed three as well). Their effect on the output was not measured.
- A phase step at head pilot 1, 2 or 3 starts its lane in the new phase only when the pilots on either side of the step lie 76 degrees or more apart (Head phase in the lds_pll chapter). Noise leaves a quarter turn closer than that in about 21% of such steps in QPSK at 10.43 dB, 0.9% in 16-QAM at 17.17 dB and none in 64-QAM at 25.58 dB (`python3 dv/model/head_step.py`, AWGN), and the head phase is then the mean of both phases as before the rule. Whether such a step leaves unerased data wrong after the pilot at P under noise was not measured. The noise-free cases `head_step*` of `top_directed8` pass, and a step at head pilot 1, 2 or 3 also fails the end check of the sub-block before it, which erases two segments of right data. The pair test compares raw head samples, which turn with the carrier offset, against a bound centred on zero, so beyond about 1 GHz a quarter step against the rotation is missed more and more often (calculated 3.8e-2 of the steps in 64-QAM at 1.5 GHz and half at 2 GHz), and in the model such a missed step at 2 GHz left 410 wrong data bits without erasure in one sub-block (design review HS2, not mended). A step at head pilot 2 or 3 also sets the foreign flag, which erases the two sub-blocks before it whole (HS3).
- The pilot rules still leave these residuals without erasure, listed in `doc/interface.rst` with their chances: two slips that cancel inside one segment, two pilots on the same side of a slip turned by noise, a QPSK pilot before a slip turned into the new quarter that still passes with the guard margin (about 1e-5 per slip), a slip after the last in-body pilot that noise hides from the end check, a symbol shift whose moved symbols, in the wrong quarter or only moved, pass the head checks by chance while the pilots of the next two sub-blocks (of the sub-block itself and the three tail heads for the last one) show nothing (the erasure of shifted lanes, lds_xpose_out chapter: none of the 14 runs of `python3 dv/model/shift_residual.py` listed in `doc/interface.rst`, 20,000 to 50,000 shifts each, in QPSK at P = 32, 64 and 128 and LANES = 8 and 128 and in 16-QAM and 64-QAM at two P each, left a wrong or moved segment without erasure, against 3e-3 to 1.2e-2 of the shifts before the rule, derived 7.6e-7 per shift at N = 4 and LANES = 8 and less elsewhere, none at N = 2), a QPSK sub-block wholly after a shift or a superframe with a foreign seed whose head checks and the pilots of the next two sub-blocks all pass by chance (derived at most as above). Each slip now costs one more erased segment (the guard before it), and a step in the last three segments of a sub-block is erased to its end, so at N = 8 in QPSK about 60% of steps are usable from the next pilot (`doc/interface.rst` states how use case 4 is read). A step in the last sub-block of a superframe, or before a sub-block with a segment erased by lds_slip (3.2% of the QPSK sub-blocks at 10.43 dB, 0.2% in 16-QAM and 64-QAM at their acceptance SNRs), is erased to the end of its sub-block instead of corrected.
- The erasure of shifted lanes costs a real slip in the next two sub-blocks, or a pilot that noise turns with the guard margin, two whole sub-blocks. On clean traffic with the impairment set at LANES = 8 it erased 0.26 % of the QPSK segments at 10.43 dB beyond the other rules (seeds 11, 101 and 201), 0.21 % in 16-QAM at 17.17 dB and none in 64-QAM at 25.58 dB (seed 11), `python3 dv/model/erasure_causes.py --superframes 62 --snr SNR --seed SEED`. The tail status of three heads erases the last sub-block about three times as often as one head on clean traffic. The derived residual of a shift rests on the foreign flag of a shifted QPSK lane, whose quiet chance was measured only to below 2e-4 per lane, and at N = 4 and LANES = 8 it comes to 7.6e-7 per shift, below 1e-6 with little margin, from sub-blocks LANES - 2 and LANES - 1, which have only one lane or the tail status after them (interface chapter). It allows for the QPSK foreign flags that the lock detector holds down, and no residual is derived at N = 2 (S = 256, P = 128), where that hold-down rests on segment 0 alone. A tail status of four heads or a whole-lane erasure after the phase part of the end check of sub-block LANES - 2 would widen the margin and was not built. The loss of lock at LANES = 128 is not modeled by `shift_residual.py`.
- `qpsk_erasure` passes on its seeds. The bit-accurate model of commit 415ea4d erases 1.91 %, 1.72 % and 1.60 % of the QPSK segments at 10.43 dB by noise alone on seeds 11, 101 and 201 (`python3 dv/model/erasure_causes.py --superframes 62 --snr 10.43 --seed SEED`, superframes 1 to 59), within the 2 % of the slip chapter with little margin. The erasure of shifted lanes alone takes 0.42 %, 0.60 % and 0.17 % of that. At 9.8 dB the mean over five seeds was 2.02 % with the held lock flags and before the erasure of shifted lanes, and it was not measured with every rule.
- A false hunt hit on signal from a candidate that starts in the (h0 - 3) B - 3 input beats before the first superframe start after a loss of signal holds VERIFY until its first result and hides the true hit, so data comes one superframe beyond the three of use case 6. By the approximation of the fsync chapter this happens in about 1.3e-3 of the reacquisitions at LANES = 128 and S = 256 with P = 128 (estimated, not measured). A window with a head in all-zero input no longer passes the hunt. A loss of signal delivered as low-level noise instead of zeros passes the floor, and in the model data then came one superframe late in 4 of 7 noise draws at LANES = 8 and 2 of 4 at LANES = 128 (design review HE2, not mended).
- A verify that missed once needs K + 1 consecutive matches. At LANES = 8 a false candidate can switch into VERIFY and cost a true lock a reacquisition about once in 17 days at a head-miss rate of 7.1e-3, a true framing that missed is replaced by a false hit with a probability of about 1.4e-3, and at K of 8 or more a miss still drops the framing, so the three-superframe bound then needs every check to match. No RTL case commits while a superframe started in VERIFY is in progress, and none lowers K during a verify.
- From a transmitter change while locked, the block reacquires within 3S input beats when at most two of the first seven old heads match by chance (LANES = 8) and the candidate slot is free, otherwise one superframe later (a third chance match has a probability of 8.8e-4 to 4.2e-3 at LANES = 8). False switches are estimated assuming independent head misses, and the restart timing after a locked commit with input gaps is not tested.
- At LANES = 8 in QPSK about one second FOE word after a lock in eleven is still more than 8,192 words (400 MHz) off, more often after a switch, and at LANES = 8 with P = 128 the refinement never opens, so up to about 6,000 words of skew error stay at 0.2T. The lanes of such a lock are erased until they pull in or restart. The lag-P sum is not balanced by pilot parity and carries an imbalance bias of at most 163 words in the measured runs (bound 521 words).
- When the first superframe after a lock is dropped and its flag is carried to the next accepted superframe, that superframe starts from the correction at its own end, which is a tracking step rather than the acquisition correction, and after any drop the seed misses the FOE change of the dropped superframe (43 MHz of seed error in the model with a commit of M after a lock). Both are erased or tracked out in the cases run (`drop_first`, `m_after_lock`), and neither was measured beyond them.
- A LOAD_C or LOAD_SKEW carried past a drop loads the C or taps of the commit that is active when it lands, which can be a later commit without a load. Software should wait until C_READ or TAP_READ shows the loaded values before the next commit.
- While a diagonal term of C is saturated, its off-diagonal terms are held, so an imbalance change is not tracked until the level returns. An off-diagonal term that saturates on its own is still only clipped, which can leave C singular far outside the converging range or after a software load.
- A C loaded with a rotation part shifts the end-check sum by that rotation, and beyond about 30 degrees this would erase last segments without a slip. This was found by reasoning and is not tested.
- The full-size design has no top-level timing figure, which misses the synthesis requirement after two attempts (Synthesis and layout above). `full_pll` passes with the lane group copies on commit 402ca84, but `full_fsync` ran out of memory, `full_xpose_out`, `full_skew` and `full_demap` did not finish, the full-size units of the table come from several commits, and the `full` run of `lds_top` was not made. The rules added since commit 78e178d (the held lock flags, the seed trend hold, the foreign flags and the erasure of shifted lanes, the tail status of three heads, the relock vote, the step bound and the carried window of lds_foe) were synthesized at LANES = 8 only, and not at LANES = 128, where the OR of the window starts and the foreign flags of the next two lanes span 128 lanes. The loose 64-QAM pilots of `lds_slip_lane` and the 64-QAM end bounds of `lds_slip_lane` and `lds_xpose_out` were not synthesized at any size.
- `make pnr` does not pass for every block, which misses the layout requirement (Synthesis and layout above). `slip` passed 11.5 GB in the detailed router at utilizations of 30 % and 50 %, and at 57 % and 65 % its square die no longer held its 4,107 pins. At 60 % in a core three times as tall as wide with thinned rail vias (`doc/synthesis.rst`) it holds the pins and ended the first pass of the router at 9.1 GB with 13,259 violations, and had no routed result when these figures were recorded. `xpose_in` grew to 17.8 GB at 30 %, and its new settings have not been through a run. `lane_xpose_out` fails hold at the fast corner by 6.1 ps, `lane_bps` and `xpose_out` were not laid out on the present RTL, the units above 40,000 cells have no layout of their own logic, and the skew and demap slices have none. `iqest` passes on its mended RTL (commit e74e99f). `lane_fsync` passes on commit 1f9bbe4, before the energy floor of the hunt heads (commit 7950632), and `lane_slip` on commit 78e178d, before the 64-QAM rules of commit fc18dd7, and neither was laid out again. The other passing layouts were made on the RTL of commit 78e178d, before the changes of `lds_pll`, `lds_pll_lane`, `lds_pll_seed`, `lds_slip`, `lds_slip_lane`, `lds_xpose_in`, `lds_xpose_out` and `lds_foe` that followed it.

Failing test cases that stay in the suite are listed, one line each with the reason, in `dv/known_issues.txt`. They are counted as failed and do not fail CI.
