# Beatrice-MCR

Beatrice-MCR is a synchronous audio networking listener block in SystemVerilog. It takes four streams of 24-bit samples from a packet parser, up to 64 channels at 48 kHz, and stores them in one jitter buffer. It recovers the media clock from the presentation timestamps of a reference stream and steers an external audio clock synthesizer with a frequency word. The reference stream plays sample for sample, and the other three are resampled onto the recovered clock by one polyphase datapath with two multipliers. Four TDM codec ports play the streams out, and an APB4 register file controls the block.

```
                 +-----------+     +-------------------+     +------------+     +--------------+
 AXI4-Stream --->|  ingress  |---->|  jitter buffer    |<----| scheduler  |---->| codec ports  |---> TDM x4
 (samples,       | timestamp |     |  12,288 x 24 RAM  |     | playout,   |     | async FIFOs, |
  index, time)   |  checks   |     +-------------------+     | alignment, |<----| serializers  |<--- bclk, wclk
                 +-----+-----+                               | arbiter    |     +--------------+
                       | timestamps                          +--+------+--+
                       v                                        |      ^ jobs, results
                 +-----------+   measurements   +-----------+   |   +--+---------------+
 local time ---->| time base |----------------->|   servo   |   |   |    resampler     |
 wclk ---------->| edges,    |                  |  PI loop  |---+   | 64 taps x 128    |
                 | tick      |                  +-----+-----+       | phases, 2 x mul  |
                 +-----------+                        |             +--+---------------+
                                   frequency word <---+                ^ product jobs
                                                     +-----------+     |
 APB4 <---> registers (shadows, commit, status,      | rate est. |-----+
            counters, interrupts)                    | ratio per |
                                                     | stream    |
                                                     +-----------+
```

## Features

- AXI4-Stream ingress with a sideband of stream, first-sample index and 32-bit ns presentation time, extended across the 4.29 s wrap against local time.
- Late, missing, discontinuous, malformed and overrunning packets are dropped, zero-filled or resynchronized as the interface specifies, and counted.
- One single-port jitter-buffer RAM of 12,288 words, partitioned into per-channel rings, with a first valid index so that a stream never plays unwritten words.
- Media clock servo: a type-II PI loop from the reference stream's phase error to a 32-bit frequency word every 125 us, with acquisition and tracking gains, anti-windup, lock detection, holdover and realignment.
- Rate estimator: a timestamp loop and a slower fill loop per resampled stream, ratio clamped to 1 +/- 1,000 ppm, starting at equilibrium.
- Polyphase resampler with 64 taps, 128 phases and linear interpolation between phases, from a symmetric 8,193-point prototype stored as 4,096 coefficient and delta pairs.
- Four TDM ports at 48, 96 or 192 kHz with 32-bit slots on a 24.576 MHz bit clock, with groups that never run late after a lost word-clock period.
- APB4 registers with shadowed per-stream configuration, commit with partition checks, status, counters and interrupts. The C header is `sw/bmcr_regs.h`.

## Documents

| document | contents |
|---|---|
| `doc/interface.rst` | ports, timing, resets, TDM format, registers, requests that meet |
| `doc/specification.rst` | units and the signals between them |
| `doc/loops.rst` | gain choices and the loop analysis |
| `doc/synthesis.rst` | synthesis set-up, constraints and figures |
| `doc/verification.rst` | testbenches, model, tests, precision measurement, mutation testing |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `tools/README.rst` | the team's simulator and synthesis tool, versions, which tool runs each step |

## Running

| command | does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design, every waiver in `rtl/bmcr_lint.vlt` with its reason, and the register header test |
| `make test` | every test in `dv/tests/*.list`, one summary line |
| `make test SEED=5` | the same on another seed |
| `make test TEST=ref_switch` | one test |
| `make elab` | elaboration check for latches, loops, undriven and multiply driven nets |
| `make synth` | synthesis of the whole block for ASAP7 at the slow corner, with its report |
| `make pnr` | synthesis, then layout of the whole block under the OpenROAD flow scripts at the WC and BC corners, with its report |
| `make mutants` | the mutant rows marked for CI |

The resampler precision checks need NumPy and SciPy, which the CI script installs from PyPI. The team's synthesis, layout, simulation and equivalence tools, their versions and the step each one runs are listed in `tools/README.rst`.

The block is laid out whole, from `syn/config.mk` and `syn/bmcr.sdc`. A whole-block layout stands for a release only while synthesis gives fewer than 40,000 standard cells. Until then `make pnr` marks the cell count as missed and its layout is a trial. No reduced-size or unit-by-unit layout is built.

## Measured results

Each figure below was measured on seed 1 or 5 by the make target named with it.

| figure | target | result | measured by |
|---|---|---|---|
| lock from a synthesizer 100 ppm off, acquisition gains | within 20 ms | 11.7 to 15.7 ms (+100 ppm), 10.3 to 13.5 ms (-100 ppm) | `make test TEST=lock_time`, `TEST=lock_time_minus` |
| reference departure after lock | within +/-100 ns of due time plus codec latency | worst 5.1 ns over 960 frames of 16 channels | `make test TEST=departure` |
| buffer fill, talker at +/-100 ppm | within +/-2 samples of target, no slips | 47.3 to 48.9 samples for a target of 48, no slip | `make test TEST=fill_settle` |
| THD+N, 997 Hz at -1 dBFS, ratio 1 +/- 200 ppm | -100 dB or better | -118.4 dB | `make test TEST=unit_resampler_thd_minus200`, `TEST=unit_resampler_thd_plus200` |
| worst image, tones 1 to 20 kHz, ratio 1 +/- 200 ppm | -75 dB or below | -99.2 dB (20 kHz tone) | `make test TEST=unit_resampler_images_minus200`, `TEST=unit_resampler_images_plus200` |
| standard cells outside the SRAM macros | fewer than 40,000 | 50,583 (missed) | `make synth` |
| multipliers in the Yosys statistics | exactly 2 | 2 | `make synth` |
| worst setup slack, core clock at 2,604 ps, slow corner | 0 ps or more | 53 ps | `make synth` |
| worst setup slack, bit clock at 40,690 ps | 0 ps or more | 10,247 ps | `make synth` |
| whole-block layout trial: unrouted nets, router DRC violations | none | 0 and 0 | `make pnr` |
| whole-block layout trial: worst setup slack, core clock, WC and BC | 0 ps or more | 321 ps and 689 ps | `make pnr` |
| whole-block layout trial: worst hold slack, core and bit clock, WC and BC | 0 ps or more | 39 and 67 ps (WC), 12 and 31 ps (BC) | `make pnr` |

The fill figure is read after each packet is committed, when the ring holds the most samples. Between packets it falls by one packet, as the stream is consumed.

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its reason.

- Cell count: 50,583 standard cells outside the SRAM macros against fewer than 40,000 (`make synth`). Two rounds of area reduction brought it down from about 72,700. About 11,400 registers remain in per-stream state, pipelines and the four flop FIFOs. This is the best figure so far.
- Layout: `make pnr` lays out the whole block, which is past the 40,000-cell limit for a whole-block layout, so its layout is a trial and the target fails on the cell count. It routes with no DRC violation and meets setup and hold at both corners. No reduced-size or unit-by-unit layout is built, and the routed netlist has no equivalence check, no gate-level test and no start from unknown values.
- Coverage and formal proofs are not built: no line or branch figures, no SymbiYosys proofs.
- Mutation testing: the rows of the scheduler and the time base are not in CI, because m06 and m15 survive with no test that kills them and m24 is equivalent by reasoning but not proved. The rows of the ingress, registers, codec ports, resampler and rate estimator are in CI.
- The top-level testbench has not been run to completion in Verilator. It passes Verilator's lint, and the unit testbenches run there, but the C++ build of the top level took more than 30 minutes on this machine.
- No test starts every flop from a random value in CI. The test runner can do it, but the codec ports' assertions have no reset disable and fire during reset in that mode.
- The 20 ms lock target holds for 125 us packets. With 1 ms packets the lock count alone takes 16 ms at the lock count of 16.
- In one Verilator run a late-by-index packet 62 ns after an accepted one was dropped but not counted. It has not been reproduced in the simulator, where `back_to_back_events` checks every pair of packet kinds 0 to 40 cycles apart.
- Commit check: if a stream is refused at the enable commit and its old enabled partition overlaps a stream accepted earlier in the same commit, both stay active and their rings overlap.
- A stream keeps one gap record, so a second gap closer than the ramp length shortens the ramp around the first.
- A resampled stream gives a rate measurement only when floor(x) lands on the timestamped index. With a ratio above one, floor(x) can step over it, and that timestamp is popped unused.
- A word-clock edge that comes early inside a period loses a group, and the following samples leave one group early until the servo realigns the reference.
- The fill loop's default gains give a time constant of about 0.65 s, longer than any simulated run, so `fill_settle` measures the fill once the timestamp loop has settled, not the fill loop.
