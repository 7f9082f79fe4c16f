# Lourdes-GNSS

Lourdes-GNSS is a 64-channel, dual-band (L1/E1 and L5/E5a) GNSS tracking
baseband in SystemVerilog, for one 384 MHz clock at eight times the 48 Msps
front-end sample rate. Eight correlator banks share their hardware over the
eight cycles of a sample, and one pipelined tracking datapath closes the
carrier and code loops of every channel.

```
 L1 I/Q -> input cond -+                                   AXI4-Lite -> registers, channel control
 L5 I/Q -> input cond -+-> sample bus (index, slots) --+
                                                       v
           code RAM (16K x 32) <-> 8 correlator banks (NCOs, code generators, 5 taps x data/pilot)
                                          | epoch dumps            ^ NCO updates (at n_e + 80)
                                          v                        |
                             dump FIFOs -> dump arbiter -> tracking: epoch sums -> CORDIC
                                          |                 discriminators -> loop estimator
                                          v
     timebase (measurement latch) -> record builder -> DMA ring writer (AXI4 master) -> irq_o
```

## Features

What the RTL does today:

- Input conditioning per band: DC removal, AGC statistics, pulse blanking
  with hold-off and count, re-quantization to 4-bit I/Q.
- Sample bus with the 64-bit sample index, strobe timing check and slot
  counter.
- 64 channels in eight banks: 48-bit carrier NCO with a 32-bit whole-cycle
  count, frequency rate at 0.008 Hz/s resolution, 48-bit code NCO with
  carrier-to-code aiding, programmable LFSR pairs of up to 16 stages with
  short cycles, memory codes from a shared 512 Kbit code RAM, BOC(1,1),
  secondary codes up to 1,024 bits, VE/E/P/L/VL taps at programmable
  spacings, half-epoch prompts, 24-bit saturating accumulators.
- Epoch dumps with generation tags through per-bank FIFOs and a round-robin
  arbiter at one dump per four cycles.
- Tracking: coherent sums over T epochs with secondary-code and data-bit
  wipe-off, half-interval FLL samples, a pipelined CORDIC and divider for
  the phase, frequency and code discriminators, and a state-space estimator
  in physical units (1-, 2- and 3-state PLL, 1- and 2-state FLL, FLL-only
  and FLL-assisted PLL, carrier-aided DLL), with NCO updates at sample
  n_e + 80. Gain sets are programmed by the host (fixed-gain mode).
- Measurement latch of all channels on one sample, 128-byte measurement and
  dump records, and an AXI4 DMA ring writer with eight outstanding bursts.
- AXI4-Lite registers, one level interrupt, and a C register header in
  `sw/lgn_regs.h`.

Not built yet, and listed in [doc/known_issues.rst](doc/known_issues.rst):
the acquisition engine, the notch filters, the gain unit, the lock and
quality unit with the mode machine, the aiding port (its AXI4-Stream input is
held inactive, with `s_axis_aid_tready` low), and the compact build.

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | The RTL, one module per file, and the file list of the full build (`lgn_gnss_top.f`) |
| `dv/` | Unit, tracking and top-level testbenches, models and the test lists in `dv/tests/` |
| `doc/` | The interface specification (`interface.rst`), design notes, the test plan, the design review record and the known issues |
| `syn/` | Timing constraints |
| `sw/` | Register header |
| `tools/` | Everything that names the simulator and synthesis tools, see `tools/README.rst` |

## Running

The test command is `make ci`, which runs lint (Verilator and slang), the
elaboration check, the tests in both simulators (`top_closed_loop` in the
four-state simulator only) and the mutants of the units in CI. The
equivalence proofs of four mutant rows run in `make mutants-equiv`, outside
CI. `.ci/run` installs what it needs and calls it. `make synth`
synthesizes the full top; it runs outside CI. So does `make eqcheck`, which
synthesizes the units of the core one at a time and proves each netlist
equivalent to its RTL (see `tools/README.rst`).

## Measured results

Each figure names the make target that measured it. The full list of
measured and unmeasured targets is in
[doc/verification_tracking.rst](doc/verification_tracking.rst),
[doc/verification.rst](doc/verification.rst) and
[doc/known_issues.rst](doc/known_issues.rst).

| Target | Limit | Measured | Where |
| --- | --- | --- | --- |
| Phase error of a 3rd-order PLL at BN = 18 Hz, T = 1 ms, 98 m/s³ jerk at L1 | 13.82° to 16.89° (15.35° ± 10%) | 15.60° | `tracking_jerk_1ms`, `make test` |
| The same at T = 20 ms, reported only | none | 15.35° | `tracking_jerk_20ms`, `make test` |
| 64 channels dumping on one sample: last sample of the epoch to the NCO update at its bank | 768 cycles (2 µs) | 358 cycles (0.93 µs) | `top_loop_updates`, `make test` |
| Update rate of the tracking datapath, 64 channels on aligned epochs | one per 4 cycles | one per 4.00 cycles, worst latency 88 cycles | `tracking_throughput`, `make test` |
| Closed-loop noise bandwidth of every programmed gain set | within 3% of BN | +2.00% to +2.30% | `tracking_bandwidth`, `make test` |
| One C/A channel closing its own loops (FLL, then FLL-assisted PLL) on a Doppler ramp | rms phase below 15° | 3.6° | `top_closed_loop`, `make test-sim` |
| Worst setup slack at 384 MHz (2,604 ps, 50 ps uncertainty), ASAP7 RVT slow corner, after synthesis | 0 ps or more | +97.1 ps (epoch sums of the tracking datapath), no failing endpoint | `make synth` |
| Size of the full build after synthesis | none | 1,056,647 cells, 276,880 of them registers, 209,731 µm² | `make synth` |
| Unit netlists equivalent to their RTL (14 units, all eight correlator banks) | all proved | 21 of 21 proofs pass | `make eqcheck` |
| Planted faults (deliberate test bugs) in six units | every row closed | 24 killed by their tests, 4 proved equivalent, 2 waived with reasons | `make mutants`, `make mutants-equiv` |
| C/N0 within 1 dB from 25 to 45 dB-Hz after 1 s | 1 dB | not measured, the C/N0 estimator is not built | |
| 1-sigma phase jitter at 30 dB-Hz against the floating-point model, 3-state PLL at BN = 10 Hz, T = 20 ms | 0.5° | 6.1054° against 6.1057°, difference -0.0004° | `tracking_jitter_30dbhz`, `make test` |
