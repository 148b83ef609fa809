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

## Release 1.0.1

This is release 1.0.1 of Beatrice-MCR, release 1.0 with repairs of its RTL. It has every feature of its requirements, its RTL passes the layout, equivalence and gate-level checks listed under measured results, and every finding of the design review is covered by the test or run named in `doc/design_review.rst`. The known issues at the end of this file stand against it, and none of them corrupts audio data or hangs the block.

## Features

- AXI4-Stream ingress with a sideband of stream, first-sample index and 32-bit ns presentation time, extended across the 4.29 s wrap against local time.
- Late, missing, discontinuous, malformed and overrunning packets are dropped, zero-filled or resynchronized as the interface specifies, and counted. Two gaps closer than the mute ramp share one ramp.
- One single-port jitter-buffer RAM of 12,288 words, partitioned into per-channel rings, with a first valid index so that a stream never plays unwritten words.
- Media clock servo: a type-II PI loop from the reference stream's phase error to a 32-bit frequency word every 125 us, with acquisition and tracking gains scaled to the packet interval, anti-windup, lock qualified over elapsed ticks, holdover and realignment. The servo and the rate estimator share one module of loop arithmetic and one of lock runs.
- Rate estimator: a timestamp loop and a slower fill loop per resampled stream, ratio clamped to 1 +/- 1,000 ppm, starting at equilibrium. The fill loop may move a stream against its presentation times by up to `FILL_LIMIT` (2.56 ms at reset) to hold its ring at the target. The fill is sampled in the first frame prepared after a packet has been written whole, so it is the level just after the packet landed, and the loop and the `FILL` register use that held sample. A stream starts from the commit index after its latest whole packet, so neither its start nor its fill sample waits on the pace of the source's beats.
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
| `make coverage` | every test in `dv/tests/*.list` under Verilator, `COV_JOBS` at a time (every core unless set), each under a CPU limit drawn from its simulated length in `dv/coverage/run_times.txt`, merged line and branch coverage of the RTL and the cover points; a failing test listed in `dv/tests/known_failures.txt` does not fail the run | no, see the known issues |
| `make mutants` | every row of the mutant table, and the proof of each row marked equivalent | yes |
| `make synth` | synthesis of the whole block for ASAP7 at the slow corner, with its report | no |
| `make pnr` | synthesis, then layout of the whole block under the OpenROAD flow scripts at the WC and BC corners, with its report | no |
| `make equiv` | after `make pnr`: equivalence of the synthesized and the routed netlist with the RTL, one whole-block proof each | no |
| `make gate-bringup` | after `make pnr`: the `bringup` test on the synthesized and the routed netlist with the cell models | no |
| `make gate-reset-x` | after `make pnr`: each netlist started from unknown values, through reset, checking that every control output is known | no |

`.ci/run` runs the targets marked for CI. On a clean clone on 8 cores it took 22 minutes, with four long runs and a coverage run sharing the machine: lint 3 s, elab under a second, test 854 s, formal 82 s, the Verilator build with its five tests 89 s, and mutants 263 s. The test step is set by `fill_offset`, `fill_offset_minus` and `fill_offset_cross`, which simulate 260 to 290 ms each, and the mutants step by the proof of m45. Each test of the simulator runs on one thread, one test a core. The resampler precision checks need NumPy and SciPy, which the CI script installs from PyPI. The team's synthesis, layout, simulation and equivalence tools, their versions and the step each one runs are listed in `tools/README.rst`.

The block is laid out whole, from `syn/config.mk` and `syn/bmcr.sdc`, because synthesis gives fewer than 40,000 standard cells.

## Measured results

Each figure below was measured on seed 1 by the make target named with it, on the RTL of this release unless the line says otherwise.

| figure | target | result | measured by |
|---|---|---|---|
| lock from a synthesizer 100 ppm off, acquisition gains, 125 us packets | within 20 ms | 10.9 ms (+100 ppm), 9.3 ms (-100 ppm) | `make test TEST=lock_time`, `TEST=lock_time_minus` |
| lock as above with 1 ms packets | within 20 ms | 13.8 ms (+100 ppm), 12.8 ms (-100 ppm) | `make test TEST=lock_time_1ms`, `TEST=lock_time_1ms_minus` |
| reference departure after lock | within +/-100 ns of due time plus codec latency | worst 5.4 ns | `make test TEST=departure` |
| change of reference between talkers 200 ppm apart | lock only after a full good run on the new reference, then within +/-100 ns | lock 26 ticks after the change (3.2 ms after the commit), worst 3.9 ns after lock | `make test TEST=ref_switch_200ppm` |
| lock dropped at a change of reference | within two word-clock periods and one servo tick of the commit | `SERVO_LOCK` 0 and `SERVO_LOCK_CHANGE` set at the first poll, 1 us after the `COMMIT` write, for a new reference at 48 kHz, at 96 kHz and disabled, and for a change made during a bit-clock reset | `make test TEST=ref_change_lock_drop`, `TEST=ref_change_bclk_reset` |
| buffer fill, talkers at +100 and -100 ppm, reset fill gains and limit, from equilibrium | within +/-2 samples of target, no slips | 47.79 to 47.84 and 48.16 to 48.21 samples for a target of 48, no slip | `make test TEST=fill_settle` |
| buffer fill after the network delay moves by ten frames, talker 40 ppm fast, `FILL_SHIFTS` `KP_SHIFT` -4 and `KI_SHIFT` -7 and `FILL_LIMIT` 0x7FFF_FFFF (16 and 32 times the reset gains) | within +/-2 samples of target, no slips | 0.05 to 0.11 and 0.02 to 0.06 samples from the target of 64 over the last 10 ms, no slip; the ratio leaves its clamp 189.4 and 187.7 ms after the change, against bounds of 217.0 and 200.3 ms from the ratio clamp | `make test TEST=fill_offset`, `TEST=fill_offset_minus` |
| buffer fill after the network delay moves by ten frames, talker 40 ppm fast, reset `FILL_SHIFTS` (`KP_SHIFT` 0, `KI_SHIFT` -2) and `FILL_LIMIT` (2.56 ms) | within +/-2 samples of target, no slips, from ln(50) fill time constants (2.55 s) after the change | 0.207 and 0.203 samples from the target of 64 at worst over 10 ms from 2.55 s, 0.253 and 0.384 over 10 ms from 3.26 s (5 time constants); every read inside +/-2 samples from 1,266.7 and 1,120.1 ms after the change on, against 1,047 ms for a first-order loop; no slip | `make test TEST_LISTS=dv/tests/long.tests TEST=fill_offset_reset`, `TEST=fill_offset_reset_minus` |
| THD+N, 997 Hz at -1 dBFS, ratio 1 +/- 200 ppm | -100 dB or better | -118.4 dB | `make test TEST=unit_resampler_thd_minus200`, `TEST=unit_resampler_thd_plus200` |
| worst image, tones 1 to 20 kHz, ratio 1 +/- 200 ppm | -75 dB or below | -99.4 dB (20 kHz tone) | `make test TEST=unit_resampler_images_minus200`, `TEST=unit_resampler_images_plus200` |
| jitter-buffer port, busy cycles a word-clock period at full load | mean at most 4,224 | mean 3,152, worst period 3,665 | `make test TEST=full_load` |
| resampler issue cycles a period at full load | at most 6,144, at most 128 a job | mean 3,107, worst 3,454, worst job 128 | `make test TEST=full_load` |
| standard cells outside the SRAM macros | fewer than 40,000 | 39,524 | `make synth` |
| multipliers in the Yosys statistics | exactly 2 | 2 | `make synth` |
| worst setup slack, core clock at 2,604 ps, slow corner | 0 ps or more | 53.0 ps, and 4 ps in the synthesis estimate of the layout | `make synth` |
| worst setup slack, bit clock at 40,690 ps | 0 ps or more | 2,368 ps, on a Gray write pointer under its crossing bound | `make synth` |
| paths between the clocks, each under its maximum delay (one core period into the core clock and from the Gray write pointers, one bit period otherwise) | 0 ps or more | 2,013 ps into the core clock, 2,368 ps into the bit clock | `make synth` |
| layout: unrouted nets, router DRC violations | none | 0 of 48,858 signal nets and 0 | `make pnr` |
| layout: worst setup slack, core clock, WC and BC | 0 ps or more | 361.1 ps and 794.9 ps | `make pnr` |
| layout: worst setup slack, bit clock, WC and BC | 0 ps or more | 2,412.0 ps and 2,519.1 ps, on Gray write pointers under their crossing bound | `make pnr` |
| layout: paths between the clocks under their maximum delays, WC and BC | 0 ps or more | into the bit clock 2,412.0 ps and 2,519.1 ps, into the core clock 2,133.6 ps and 2,383.4 ps | `make pnr` |
| layout: worst hold slack, core clock and bit clock, WC | 0 ps or more | 34.2 ps and 69.0 ps | `make pnr` |
| layout: worst hold slack, core clock and bit clock, BC | 0 ps or more | 14.2 ps and 25.0 ps | `make pnr` |
| layout: cells and area | | 45,696 logic cells (7,222.4 um2) and 11 macros (34,230.9 um2), core area 62,429 um2 | `make pnr` |
| synthesized and routed netlists equal to the RTL | proved | both equivalent, one whole-block proof each (21 s and 20 s, 33,173 compare points, none open), with the control rule off, so glitches and clock-domain crossings are not checked | `make equiv` |
| `bringup` on the synthesized and routed netlists | passes | pass on both, 9,614 checks, no failure | `make gate-bringup` |
| control outputs known after reset from unknown values | every cycle checked | known on both netlists in all 40,000 core and 2,557 bit-clock cycles after reset release | `make gate-reset-x` |
| formal proofs | every proof passes | 7 of 7 (3 unbounded, 4 bounded, depths in the verification document); the servo and rate estimator proofs leave `FREQ_LIMIT` and `FILL_LIMIT` free | `make formal` |
| line and branch coverage of the RTL, and the cover points | 90 % each, every cover point hit | 98.2 % (2,599 of 2,646) and 97.8 % (2,203 of 2,252) over 146 tests under Verilator, 70 of 70 cover points hit | `make coverage` |
| mutants | every row killed, proved equivalent or waived (at most two) | 25 killed, 3 proved equivalent, 2 waived, none surviving of 30, every row in CI | `make mutants` |

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its reason. None of them corrupts audio data or hangs the block.

- `fill_offset_reset` and `fill_offset_reset_minus`, the ten-frame delay change at the reset fill gains, are kept out of CI, because each simulates 3.3 s, which took about 105 minutes on one simulation thread of an 8-core machine shared with other runs. `fill_offset_cross` runs the same gains and delay change for 250 ms in CI and checks the fill sampling, but the fill cannot settle within it.
- The fill sampling checks of the loop tests see a new sample only when the held value changes, because no port shows a sample event. A packet over which the ratio lies within 2^-16 / n of one (2.5 ppm for six-frame packets) can give a sample equal to the one before, so such packets are counted apart and not judged. `fill_edge_sweep` and `fill_edge_sweep_96k` keep the ratio off one and judge every packet.
- For up to one frame after a playing stream is resynchronized, `FILL` can show the new first index minus the old read position, until the stream returns to waiting. No record carries that value, because the stream's queued timestamps are discarded with the resynchronization.
- Fill sample at 96 and 192 kHz below the largest channel count: a frame that fits in the free entries of the port FIFO is followed at once by the preparation of the next, so the sample moves by up to 2 samples at 96 kHz (up to 5 channels) and 4 at 192 kHz (up to 2 channels, 2 samples with 3) as a packet's arrival crosses them. At the largest channel count it moves by one sample at each frame. These steps follow from the pacing of the frames by the port FIFO (the unit specification, Scheduler, Fill), and only the largest channel count at 96 kHz is tested (`fill_edge_sweep_96k`).
- Area plan: the block is under 40,000 cells, but the plan's unit budgets (36,100 in all) are missed by 3,424 cells, mostly in the scheduler, whose time-shared playout datapath was not built (11,166 against 6,000).
- Servo lock margin with 1 ms packets: over the half frame of starting errors the unit test's worst lock is 16.0 ms after the first tick, and a fixed-point model gives 17.0 ms when every word takes effect one tick after its measurement. With the 2.3 ms that the reference takes to start playing after the enable, little of the 20 ms target is left. A 100 ppm frequency step after lock peaks at 88 to 100 ns of phase error with 1 ms packets in the same model.
- Servo hand-over at an unlock: the integrator takes `I + P_old - P_new` only when the output clamp did not act and the sum lies within the limit, and keeps its value otherwise. The word is continuous across the change of gains only while the acquisition proportional gain is not above the tracking one. The servo's `period_i` port is no longer read, since the half-frame test takes the period that the measurement carries.
- `fill_offset` and `fill_offset_minus` pass with little margin on their `RATIO` check (1.3 ppm for `fill_offset_minus`), because at the check point the fill loop, which is faster than the timestamp loop at the test's gains, still moves the trim. Each simulates about 290 ms and takes about 1,000 s of wall time on one simulation thread, so a test's wall-clock limit is 1,800 s, and under heavy load they can still reach it.
- The ingress model of the testbench classifies packets against the tail and horizon that the scheduler publishes, sampled at each packet's first beat, so a scheduler fault in those values shows only in the output comparisons. A change of the tail within the few cycles before the ingress reads it, with a packet exactly on a bound, would make the model and the RTL disagree. Netlist runs and the reference stream of `overrun` use an estimate from the codec outputs instead.
- `make coverage` is not in CI. Its whole run on this release took 8,504 CPU seconds (2,876 s of wall time with four tests at a time on 8 cores shared with other runs, so over an hour on two cores), because Verilator simulates the top level at only 125 to 288 us a CPU second, mostly in the evaluation of the gated clocks. CI runs five tests under Verilator instead. In the counter array of the register file no test leaves an event waiting for the shared incrementer or brings a counter to its maximum.
- The property modules of the asynchronous FIFO, the toggle synchronizer, the arbiter and the resampler run in the simulator only in `formal_props` and `formal_props_swapped`, not in the top-level tests. The servo, rate estimator and ingress property modules are bound to internal nets by name.
- Mutant proofs do not use eqy, whose `sat` strategy passed a planted change that is not equivalent. m24 and m25 are proved by Yosys's equivalence passes with every other net matched. The proof of m45 from reset took 263 s in CI but up to an hour on a heavily loaded machine, and a proof that reaches 7,200 s fails `make mutants`. m41 is waived on the evidence of tests and m21 by reasoning. `missed_group_frames`, which kills m15 and m47, reads the scheduler's ports and does not run on a netlist.
- The tests of a source that paces its beats run its talker at the word clock's rate with no jitter, so a `FILL` sample one packet old reads the same value and only the packets after the three-frame delay of `paced_source_start` can show one. That test judges the frames that may take the sample only for its 8-channel 48 kHz port, its phases step by 2.6 us, and the reference restarts of `paced_reference_start` keep the lock, so they check alignment and not acquisition. `ref_change_bclk_back` sees its second announcement only at the servo's input, because with the lock already low nothing at the ports changes, and `look_ahead_paced_switch` and `paced_start_fill` judge the scheduler from its internal signals.
- A selection that moves away from a stream and back within one group still announces a change when it returns, and the servo drops its lock.
- A core reset within about one bit clock of the period start that enables a port can capture the rate and channel count while they change. The port stops at the next period start, because its enable is then low, and captures both again at its next enable. A core reset holds each port's core side in reset until the bit clock runs.
- `RATIO` and `PHASE_ERROR` keep their values for the one cycle in which a stream stops being resampled. No APB read returns them together with a `STATE` that is not playing.
- A write of `COEF_DATA_HI` with `pstrb[0]` low still writes the table word, with the held high byte, and advances `COEF_INDEX`. The interface's byte-lane rule does not state this.
- Word-clock edges 256 and 512 bit clocks after an edge both start a period by the interface's rule, so the reference then plays one frame early (`wclk_half_glitch`). What the servo does after that is not checked.
- `lock_time_1ms` passes with acquisition gains a few steps off their reset values, because the servo scales the gains to the measurement interval.
- `FREQ_LIMIT` saturates at `0x00F0_0000` (about 3,662 ppm), which keeps the word-clock periods inside the scheduler's check only while the synthesizer stays within 100 ppm of its nominal frequency. A time increment of 256 ns or more is always taken as a step of the local time.
- Under Verilator a reset synchronizer whose output starts at zero makes no edge, so the flops behind it keep their random start values until their first clock edge. The codec monitor starts no frame while the bit-clock reset is asserted for that reason, and any new monitor of outputs during a reset needs the same guard.
- A resampled stream that plays sample codes at a moving ratio is tracked weakly by the testbench, because a code ramp's outputs also fit read positions a few hundredths of a sample away, and they hide single-sample errors of about one LSB. `commit_random` therefore gives the resampled streams random samples.
- Timestamps one group apart or closer at a ratio above one (96 and 192 kHz with short packets) do not each give a measurement: a timestamp passed in a group that already holds a record is dropped.
- Layout: `make equiv` proves the synthesized and routed netlists equal to the RTL with the control rule off, so glitches on clocks and resets and the clock-domain crossings are not checked by the proof. `make gate-bringup` and `make gate-reset-x` pass on both netlists in simulations without timing. Not run: a simulation with the extracted delays, any gate-level test other than `bringup` and the start from unknown values, and a DRC or LVS check of the merged GDS outside the router. The hold margin at the BC corner is 15.9 ps.
