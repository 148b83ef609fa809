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
- Late, missing, discontinuous, malformed and overrunning packets are dropped, zero-filled or resynchronized as the interface specifies, and counted. Two gaps closer than the mute ramp share one ramp.
- One single-port jitter-buffer RAM of 12,288 words, partitioned into per-channel rings, with a first valid index so that a stream never plays unwritten words.
- Media clock servo: a type-II PI loop from the reference stream's phase error to a 32-bit frequency word every 125 us, with acquisition and tracking gains, anti-windup, lock qualified over elapsed ticks, holdover and realignment.
- Rate estimator: a timestamp loop and a slower fill loop per resampled stream, ratio clamped to 1 +/- 1,000 ppm, starting at equilibrium. The fill is sampled once per measurement, and the loop and the `FILL` register use the same sample.
- Polyphase resampler with 64 taps, 128 phases and linear interpolation between phases, from a symmetric 8,193-point prototype stored as 4,096 coefficient and delta pairs.
- Four TDM ports at 48, 96 or 192 kHz with 32-bit slots on a 24.576 MHz bit clock. A word-clock period of the wrong length costs only the group it cuts, and later groups leave at their own edges.
- APB4 registers with shadowed per-stream configuration, a commit whose partition check never leaves two enabled rings on one word (a refused stream is stopped and its reason is readable), status, counters and interrupts. The C header is `sw/bmcr_regs.h`.
- Wide registers in the register unit, the port FIFOs and the ingress beat FIFO are written through one clock-gate wrapper, which synthesis maps to the platform's integrated clock gate.

## Documents

| document | contents |
|---|---|
| `doc/interface.rst` | ports, timing, resets, TDM format, registers, requests that meet |
| `doc/specification.rst` | units and the signals between them, the area plan and the jitter-buffer port budget |
| `doc/loops.rst` | gain choices and the loop analysis |
| `doc/synthesis.rst` | synthesis and layout set-up, constraints and figures |
| `doc/verification.rst` | testbenches, model, tests, precision measurement, loop responses, formal proofs, coverage, mutation testing |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `tools/README.rst` | the team's simulator, synthesis, layout and equivalence tools, versions, which tool runs each step |

## Running

| command | does | in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the design, every waiver in `rtl/bmcr_lint.vlt` with its reason, and the register header test | yes |
| `make elab` | elaboration check for latches, loops, undriven and multiply driven nets | yes |
| `make test` | every test in `dv/tests/*.list`, one summary line; a failing test listed in `dv/tests/known_failures.txt` does not fail the run | yes |
| `make test SEED=5` | the same on another seed | |
| `make test TEST=ref_switch` | one test | |
| `make formal` | the SymbiYosys proofs in `dv/formal` | yes |
| `make test-verilator TEST=registers` | one test under Verilator, from the build of `make coverage` | no, `make coverage` runs every test |
| `make coverage` | every test in `dv/tests/*.list` under Verilator, `COV_JOBS` at a time (every core unless set), merged line and branch coverage of the RTL and the cover points; a failing test listed in `dv/tests/known_failures.txt` does not fail the run | yes |
| `make mutants` | the mutant rows marked for CI | yes |
| `make synth` | synthesis of the whole block for ASAP7 at the slow corner, with its report | no |
| `make pnr` | synthesis, then layout of the whole block under the OpenROAD flow scripts at the WC and BC corners, with its report | no |

`.ci/run` runs the targets marked for CI. Before `make coverage` joined it, it took about 15 minutes on a clean clone on 8 cores: lint and elab a few seconds, test 353 s, formal 114 s, the Verilator build with two tests 306 s, and mutants 99 s. `make coverage` takes the place of the two Verilator tests. It has not yet run to its end in CI or by hand on this release, so the time of the whole CI run is not known (see the known issues). The resampler precision checks need NumPy and SciPy, which the CI script installs from PyPI. The team's synthesis, layout, simulation and equivalence tools, their versions and the step each one runs are listed in `tools/README.rst`.

The block is laid out whole, from `syn/config.mk` and `syn/bmcr.sdc`, because synthesis gives fewer than 40,000 standard cells.

## Measured results

Each figure below was measured on seed 1 by the make target named with it, on the RTL of this release unless the line says otherwise.

| figure | target | result | measured by |
|---|---|---|---|
| lock from a synthesizer 100 ppm off, acquisition gains, 125 us packets | within 20 ms | 12.5 ms (+100 ppm), 11.0 ms (-100 ppm) | `make test TEST=lock_time`, `TEST=lock_time_minus` |
| lock as above with 1 ms packets | within 20 ms | no lock (missed, see the known issues) | `make test TEST=lock_time_1ms`, `TEST=lock_time_1ms_minus` |
| reference departure after lock | within +/-100 ns of due time plus codec latency | worst 3.9 ns over 960 frames of 16 channels | `make test TEST=departure` |
| buffer fill, talkers at +100 and -100 ppm | within +/-2 samples of target, no slips | 47.2 to 47.8 samples for a target of 48, no slip | `make test TEST=fill_settle` |
| THD+N, 997 Hz at -1 dBFS, ratio 1 +/- 200 ppm | -100 dB or better | -118.4 dB | `make test TEST=unit_resampler_thd_minus200`, `TEST=unit_resampler_thd_plus200` |
| worst image, tones 1 to 20 kHz, ratio 1 +/- 200 ppm | -75 dB or below | -99.4 dB (20 kHz tone) | `make test TEST=unit_resampler_images_minus200`, `TEST=unit_resampler_images_plus200` |
| jitter-buffer port, busy cycles a word-clock period at full load | mean at most 4,224 | mean 3,152, worst period 3,664 | `make test TEST=full_load` |
| resampler issue cycles a period at full load | at most 6,144, at most 128 a job | mean 3,107, worst 3,454, worst job 128 | `make test TEST=full_load` |
| standard cells outside the SRAM macros | fewer than 40,000 | 39,247 | `make synth` |
| multipliers in the Yosys statistics | exactly 2 | 2 | `make synth` |
| worst setup slack, core clock at 2,604 ps, slow corner | 0 ps or more | 79 ps, and 12 ps in the synthesis estimate of the layout | `make synth` |
| worst setup slack, bit clock at 40,690 ps | 0 ps or more | 10,247 ps | `make synth` |
| layout: unrouted nets, router DRC violations | none | 0 and 0 | `make pnr` |
| layout: worst setup slack, core clock, WC and BC | 0 ps or more | 288 ps and 933 ps | `make pnr` |
| layout: worst hold slack, core clock and bit clock, WC | 0 ps or more | 34 ps and 70 ps | `make pnr` |
| layout: worst hold slack, core clock and bit clock, BC | 0 ps or more | 16 ps and 32 ps | `make pnr` |
| formal proofs | every proof passes | 7 of 7 (3 unbounded, 4 bounded, depths in the verification document) | `make formal` |
| line and branch coverage of the RTL | 90 % each | 97.8 % and 97.0 % over the 93 tests that passed in a run of the whole list, with the precision checks rerun with SciPy and `packet_kinds` run alone, 69 of 70 cover points hit (`cover_arb_fill_waits` is not) | `make coverage` |
| mutants | every row killed, proved equivalent or waived (at most two) | 22 killed, 2 proved equivalent, 1 waived, 5 surviving of 30 | `make mutants MUTANTS=all` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its reason.

- Area plan: the block is under 40,000 cells, but the plan's unit budgets (36,100 in all) are missed by 3,147 cells, mostly in the scheduler, whose time-shared playout datapath was not built (10,130 against 6,000), and in the rate estimator (5,364 against 4,400). This leaves little margin for layout buffering.
- `lock_time_1ms`, `lock_time_1ms_minus`, `unit_servo_lock_time_1ms`: with 1 ms packets and the reset acquisition gains the loop gain is too high (one measurement per eight ticks), the phase error swings by about +/-500 ns and no lock comes within 20 ms. Lock is now qualified over elapsed ticks, which the 1 ms case needed but which does not settle the loop; the best figure is still no lock within the tests' 40 ms wait.
- `fill_offset`, `fill_offset_minus`: after the network delay moves by ten frames the fill stays 7.25 samples over or 10.6 under its target, because the fill loop's trim is limited to `FILL_LIMIT` (at most 1.57 samples at 48 kHz) and the stream keeps its presentation time. Fill within +/-2 samples holds only while the network delay stays near the one at the stream's start.
- `unit_timebase_reset`, `unit_timebase_random`: the time base pulses a false word-clock edge about three cycles after a core reset released with the word clock high, and stamps the first rise after a reset up to half an increment late.
- `unit_timebase_tick`: the servo tick comes three cycles after the first cycle whose local time reaches the grid point, where the specification names that cycle.
- `commit_random`: after one stream's ring shrinks by a commit, resampled streams that the commit did not touch play a few single wrong frames. The cause is not found.
- `period_bounds`: after its rounds of word-clock periods shorter than 512 bit clocks, in which the next edge is held off so that the count wraps, the reference later ramps down and realigns. The likely cause, a report of a period that a wrap started being paired with the last edge's timestamp, is not proven.
- `unit_rate_overshoot`: with each unit test run as a process of its own, the drawn stimulus changed and one stream's ratio ends 0.8 ppm from the model's, outside the test's 0.5 ppm tolerance. Not analysed.
- Review findings not fixed (the design review document has each): lock runs of the servo survive a change of reference, a realignment and holdover (C8); a measurement record across a change of reference has no defined output (C9); `FILL` runs one period ahead of the fill loop's use of it (C10); the rate estimator takes the frame period when a measurement starts (C3); `FREQ_LIMIT` above about 3,906 ppm stops the measurements (C4).
- Mutants m15, m24, m39, m41 and m45 survive their tests and are not in CI. m24 is equivalent by reasoning but not proved, and m45 is left with one partition unproved by the equivalence checker.
- `make coverage` does not fit the CI budget of about 12 minutes on 8 cores. The top-level testbench simulates 95 to 244 us of simulated time per CPU second under Verilator, about 170 on most tests, the lists hold about 1.1 s of top-level simulated time, about 6,500 CPU seconds, and `meas_count_plus1000` alone simulates about 170 ms (a lock, 25 ms of settling and a window of 130 ms), about 1,000 CPU seconds in either simulator. That is more than the 900 s time-out of a test, so the target fails on that time-out, and `make test` on this machine timed the test out too. On this machine, loaded to between 25 and 40 on 8 cores, the build of the six models took 1,877 s with `COV_JOBS=3`, and the one run of the whole list on this release took 6,054 s of wall time and 6,947 CPU seconds with `COV_JOBS=3`. In it `fill_offset`, `fill_offset_minus` and `meas_count_plus1000` reached the 900 s time-out, so the target failed.
- `bringup_random`, `ref_bypass_random`, `reset_bclk_random` and `reset_core_random` fail under Verilator, whose random start of every flop makes the disabled port 3 play data in its first frame after the bit-clock reset, and `reset_core_random` also ramps port 0 away from any gap. They pass in the simulator. They fail `make coverage` and are not yet analysed.
- No test makes a zero-fill write of the ingress wait for the jitter-buffer port, so the cover point `cover_arb_fill_waits` is not hit.
- Timestamps one group apart or closer at a ratio above one (96 and 192 kHz with short packets) do not each give a measurement: a timestamp passed in a group that already holds a record is dropped.
- Layout: the routed netlist has no equivalence check (two runs by hand gave no answer), no gate-level test and no start from unknown values. No DRC or LVS of the merged GDS was run outside the router. The hold margin at the BC corner is 16 ps.
- The block has not been released: the known issues above stand against release 1.0.
