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
- Media clock servo: a type-II PI loop from the reference stream's phase error to a 32-bit frequency word every 125 us, with acquisition and tracking gains scaled to the packet interval, anti-windup, lock qualified over elapsed ticks, holdover and realignment.
- Rate estimator: a timestamp loop and a slower fill loop per resampled stream, ratio clamped to 1 +/- 1,000 ppm, starting at equilibrium. The fill loop may move a stream against its presentation times by up to `FILL_LIMIT` (2.56 ms at reset) to hold its ring at the target. The fill is sampled once per measurement, and the loop and the `FILL` register use the same sample.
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
| `make test-verilator TEST=registers` | one test, or a comma-separated list, under Verilator, from the build of `make coverage` | yes, with `registers`, `back_to_back_events`, `bringup_random`, `reset_bclk_random` and `reset_core_random` |
| `make coverage` | every test in `dv/tests/*.list` under Verilator, `COV_JOBS` at a time (every core unless set), merged line and branch coverage of the RTL and the cover points; a failing test listed in `dv/tests/known_failures.txt` does not fail the run | no, see the known issues |
| `make mutants` | the mutant rows marked for CI | yes |
| `make synth` | synthesis of the whole block for ASAP7 at the slow corner, with its report | no |
| `make pnr` | synthesis, then layout of the whole block under the OpenROAD flow scripts at the WC and BC corners, with its report | no |
| `make equiv` | after `make pnr`: equivalence of the synthesized and the routed netlist with the RTL, one whole-block proof each | no |
| `make gate-bringup` | after `make pnr`: the `bringup` test on the synthesized and the routed netlist with the cell models | no |
| `make gate-reset-x` | after `make pnr`: each netlist started from unknown values, through reset, checking that every control output is known | no |

`.ci/run` runs the targets marked for CI. On a clean clone on 8 cores it took 17 minutes: lint 3 s, elab under a second, test 606 s, formal 107 s, the Verilator build with its five tests 154 s, and mutants 174 s. The resampler precision checks need NumPy and SciPy, which the CI script installs from PyPI. The team's synthesis, layout, simulation and equivalence tools, their versions and the step each one runs are listed in `tools/README.rst`.

The block is laid out whole, from `syn/config.mk` and `syn/bmcr.sdc`, because synthesis gives fewer than 40,000 standard cells.

## Measured results

Each figure below was measured on seed 1 by the make target named with it, on the RTL of this release unless the line says otherwise.

| figure | target | result | measured by |
|---|---|---|---|
| lock from a synthesizer 100 ppm off, acquisition gains, 125 us packets | within 20 ms | 10.9 ms (+100 ppm), 9.3 ms (-100 ppm) | `make test TEST=lock_time`, `TEST=lock_time_minus` |
| lock as above with 1 ms packets | within 20 ms | 13.8 ms (+100 ppm), 12.8 ms (-100 ppm) | `make test TEST=lock_time_1ms`, `TEST=lock_time_1ms_minus` |
| reference departure after lock | within +/-100 ns of due time plus codec latency | worst 5.4 ns | `make test TEST=departure` |
| change of reference between talkers 200 ppm apart | lock only after a full good run on the new reference, then within +/-100 ns | lock 22 ticks after the change (3.2 ms after the commit), worst 4.5 ns after lock | `make test TEST=ref_switch_200ppm` |
| buffer fill, talkers at +100 and -100 ppm | within +/-2 samples of target, no slips | 47.79 to 47.84 and 47.21 to 47.28 samples for a target of 48, no slip | `make test TEST=fill_settle` |
| THD+N, 997 Hz at -1 dBFS, ratio 1 +/- 200 ppm | -100 dB or better | -118.4 dB | `make test TEST=unit_resampler_thd_minus200`, `TEST=unit_resampler_thd_plus200` |
| worst image, tones 1 to 20 kHz, ratio 1 +/- 200 ppm | -75 dB or below | -99.4 dB (20 kHz tone) | `make test TEST=unit_resampler_images_minus200`, `TEST=unit_resampler_images_plus200` |
| jitter-buffer port, busy cycles a word-clock period at full load | mean at most 4,224 | mean 3,152, worst period 3,664 | `make test TEST=full_load` |
| resampler issue cycles a period at full load | at most 6,144, at most 128 a job | mean 3,107, worst 3,454, worst job 128 | `make test TEST=full_load` |
| standard cells outside the SRAM macros | fewer than 40,000 | 38,063 | `make synth` |
| multipliers in the Yosys statistics | exactly 2 | 2 | `make synth` |
| worst setup slack, core clock at 2,604 ps, slow corner | 0 ps or more | 38 ps, and 10 ps in the synthesis estimate of the layout | `make synth` |
| worst setup slack, bit clock at 40,690 ps | 0 ps or more | 10,247 ps | `make synth` |
| layout: unrouted nets, router DRC violations | none | 0 and 0 | `make pnr` |
| layout: worst setup slack, core clock, WC and BC | 0 ps or more | 282 ps and 907 ps | `make pnr` |
| layout: worst hold slack, core clock and bit clock, WC | 0 ps or more | 47 ps and 69 ps | `make pnr` |
| layout: worst hold slack, core clock and bit clock, BC | 0 ps or more | 19 ps and 31 ps | `make pnr` |
| synthesized and routed netlists equal to the RTL | proved | both equivalent, one whole-block proof each (150 s and 53 s), with the control rule off, so glitches and clock-domain crossings are not checked | `make equiv` |
| `bringup` on the synthesized and routed netlists | passes | pass on both, 9,614 checks, no failure | `make gate-bringup` |
| control outputs known after reset from unknown values | every cycle checked | known on both netlists in all 40,000 core and 2,557 bit-clock cycles after reset release | `make gate-reset-x` |
| formal proofs | every proof passes | 7 of 7 (3 unbounded, 4 bounded, depths in the verification document) | `make formal` |
| line and branch coverage of the RTL | 90 % each | 97.8 % and 97.0 % over the 93 tests that passed in one run of the whole list, 69 of 70 cover points hit, on the RTL before this release's fault fixes; `cover_arb_fill_waits` is hit 237 times by `fill_waits` run alone | `make coverage`, `make test-verilator TEST=fill_waits` |
| mutants | every row killed, proved equivalent or waived (at most two) | 23 killed, 3 proved equivalent, 2 waived, 2 surviving of 30, on the RTL before the servo and rate estimator changes; the 28 rows marked for CI are killed, proved or waived on this release | `make mutants MUTANTS=all`, `make mutants` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its reason.

- Area plan: the block is under 40,000 cells, but the plan's unit budgets (36,100 in all) are missed by 1,963 cells, mostly in the scheduler, whose time-shared playout datapath was not built (10,284 against 6,000).
- Servo lock margin with 1 ms packets: over the half frame of starting errors the unit test's worst lock is 16.0 ms after the first tick, and a fixed-point model gives 17.0 ms when every word takes effect one tick after its measurement. With the 2.3 ms that the reference takes to start playing after the enable, little of the 20 ms target is left. A 100 ppm frequency step after lock peaks at 88 to 100 ns of phase error with 1 ms packets in the same model.
- Servo gear change at unlock: the integrator takes `I + P_old - P_new` with the unclamped proportional terms, so an unlock from a large error (a phase step of some microseconds) sets it to the opposite limit. In a fixed-point model of a 5 us phase step this delays the relock by 0.9 ms.
- Servo before holdover: the last word, proportional term included, is held for `HOLDOVER_TICKS` (10 ms) after the reference is lost, which with the tracking gains is about 1 ppm per ns of the last phase error. The first update after holdover or after a late first measurement uses the gains for 24 ticks or more, which are far smaller.
- Servo half-frame test: while unlocked the servo discards a measurement beyond half a frame of `period_i` as it stands when the measurement is compared, six cycles or more after it arrives, and not the period that the measurement carries. A word-clock glitch in between shrinks the bound and can cause a realignment that was not needed.
- `fill_offset`, `fill_offset_minus`: 80 ms after the network delay moves by ten frames the ratio still sits at its clamp, which bounds the speed of the correction (ten samples at 48 kHz take at least 217 ms with the talker 40 ppm fast), so the tests' check point comes too early. Even later the sampled `FILL` lies up to half a packet from its mean, because it moves in steps of `PACKET_FRAMES`, so single reads stay outside +/-2 samples with 6-frame packets.
- `packet_kinds`: after the packet faults on stream 3, `DISCONT_COUNT` of stream 3 reads 2 where the model counts 1. The test passed on the RTL before this release's time base, scheduler, servo and rate estimator changes, and the cause is not found.
- The fill sample of a resampled stream (`FILL` and the fill loop's input) moves in steps of `PACKET_FRAMES`, because the timestamped index starts a packet and the commit index moves by whole packets. A `FILL_TARGET` between two steps is held only as the mean of the samples (the unit specification, Fill).
- `FILL` shows its sample from the frame that records it, one period before the fill loop takes it, and shows a sample that the loop never uses when that group is then missed (review finding C10, stated and not changed, to keep the scheduler's area).
- Mutants m15 and m24 survive and are not in CI. No test catches m15, which finishes a lost group instead of skipping its remaining frames, and its unit differs at its own ports, so it cannot be proved equal. m24 is equivalent by reasoning, but its proof from reset got no answer within the time-out.
- `make coverage` is not in CI and has not run to its end on this release. The lists hold about 1.1 s of top-level simulated time, which Verilator runs at 95 to 244 us a CPU second, so a whole run needs about 6,500 CPU seconds, and the one whole run, on the RTL before this release's fault fixes with `COV_JOBS=3` on a loaded machine, took 6,054 s of wall time. In that run `fill_offset`, `fill_offset_minus` and `meas_count_plus1000` reached the 900 s time-out of a test, and a time-out fails the target, known failure or not. `meas_count_plus1000` has since been cut to about 62 ms of simulated time, and the random-start failures under Verilator were a testbench fault, now fixed. CI runs five short tests under Verilator instead.
- The property modules of the servo, the rate estimator and the ingress run only in their proofs, not in any simulation, because their assumptions hold `FREQ_LIMIT` and `FILL_LIMIT` constant, which several tests do not.
- The mutant m41 is waived on the evidence of tests, not of a proof: it changes only a negative sample at mute shift 24, and three tests that play negative samples through merged gaps, a start inside the ramp and a 192 kHz realignment pass with it.
- Three word-clock edges at 0, 256 and 512 bit clocks (a glitch with the next edge not held off) still give an extra period start. No test covers that case.
- `fill_settle` cannot see a `FILL_TARGET` error of less than half a packet in `FILL`, because the sample moves in whole packets; only its `RATIO` check catches such an error. `lock_time_1ms` passes with acquisition gains a few steps off their reset values, because the servo scales the gains to the measurement interval.
- `FREQ_LIMIT` saturates at `0x00F0_0000` (about 3,662 ppm), which keeps the word-clock periods inside the scheduler's check only while the synthesizer stays within 100 ppm of its nominal frequency. A time increment of 256 ns or more is always taken as a step of the local time.
- Under Verilator a reset synchronizer whose output starts at zero makes no edge, so the flops behind it keep their random start values until their first clock edge. The codec monitor starts no frame while the bit-clock reset is asserted for that reason, and any new monitor of outputs during a reset needs the same guard.
- A resampled stream that plays sample codes at a moving ratio is tracked weakly by the testbench, because a code ramp's outputs also fit read positions a few hundredths of a sample away, and they hide single-sample errors of about one LSB. `commit_random` therefore gives the resampled streams random samples.
- Timestamps one group apart or closer at a ratio above one (96 and 192 kHz with short packets) do not each give a measurement: a timestamp passed in a group that already holds a record is dropped.
- Layout: `make equiv` proves the synthesized and routed netlists equal to the RTL with the control rule off, so glitches on clocks and resets and the clock-domain crossings are not checked by the proof. `make gate-bringup` and `make gate-reset-x` pass on both netlists in simulations without timing. Not run: a simulation with the extracted delays, any gate-level test other than `bringup` and the start from unknown values, and a DRC or LVS check of the merged GDS outside the router. The hold margin at the BC corner is 19 ps.
- The block has not been released: the known issues above stand against release 1.0.
