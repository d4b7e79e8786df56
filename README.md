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
| `scripts/` | lint, elaboration, test, formal and table generator scripts |

## Use

| Command | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on both shipped builds |
| `make elab` | Yosys elaboration of the layout build, failing on latches, loops, undriven or multiply driven nets |
| `make test` | model self-tests, unit tests and top-level tests |
| `make formal` | SymbiYosys proofs |
| `make synth` | synthesis and timing at the ASAP7 slow corner |
| `make pnr` | the OpenROAD flow at LANES = 8 from the same configuration |

CI runs `.ci/run`, which installs NumPy, SciPy and pytest and runs `make lint`, `make elab` and `make test`.

## Results

Results are filled in from the runs named in each row.
