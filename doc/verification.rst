Beatrice-MCR verification
=========================

The block is verified against one transaction-level reference model and a set of self-checking testbenches, all written from the Beatrice-MCR interface and the Beatrice-MCR unit specification by engineers who did not read the RTL bodies. Expected values come from the model, from a bit-exact model of a unit's arithmetic, or from an independent floating-point computation, never from the design. Every module carries concurrent assertions on its handshakes, FIFOs and invariants, and they are on in every run.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - testbench
     - top
     - contents
   * - top level
     - ``bmcr_tb``
     - the block with behavioural models of a talker per stream with its own drifting media clock, the local time source with rate changes and steps, the synthesizer as an oscillator that follows the frequency word and drives the bit and word clocks, four codecs that decode the TDM outputs and record every sample with its frame time, and an APB host with the bring-up in the driver's order
   * - resampler
     - ``bmcr_resampler_tb``
     - the resampler with a jitter-buffer stand-in whose arbiter refuses grants at random, jobs back to back, product jobs and coefficient accesses, in compressed time
   * - servo
     - ``bmcr_servo_tb``
     - the servo against a phase plant in compressed time, ticks every 96 cycles
   * - rate estimator
     - ``bmcr_rate_est_tb``
     - the rate estimator against a plant of four streams and a product-job responder with random delays

The model packages are ``bmcr_model_pkg`` (registers, commit checks, the ingress rules, rings and counters), ``bmcr_resampler_model_pkg`` (the resampler's arithmetic, bit-exact) and ``bmcr_loop_model_pkg`` (the servo and rate loops, bit-exact, with linear loop theory for their responses).

Reference samples encode their stream, channel and index, so the codec models prove that no sample is played twice or skipped once the stream is at full level, and that the mute ramp moves by one step per frame. Resampled outputs are compared with the resampler model applied to the samples that the talker sent, at the read position that the ratio gives.

Tests
-----

``make test`` runs every test in the lists under ``dv/tests`` on the seed given by ``SEED`` and prints one summary line. ``make test TEST=name`` runs one test.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``bringup``
     - bring-up in exactly the driver's order, reference integrity
   * - ``ref_bypass``
     - a 16-channel reference stream for several hundred frames
   * - ``resample_ratio1``
     - a reference and three resampled streams, outputs against the model, ratio near one
   * - ``full_load``
     - 64 channels at 48 kHz with clustered packet bursts and AXI backpressure, no lost group or port underrun
   * - ``mixed_rates``
     - streams at 48, 96 and 192 kHz together
   * - ``late_packet``
     - a packet after its presentation time is dropped and counted, nothing else disturbed
   * - ``missing_packet``
     - zero-fill, one count per gap, the mute ramp around the gap
   * - ``discontinuity``
     - forward and backward jumps of a ring or more, a talker that restarts at index zero, stale duplicates
   * - ``malformed``
     - a beat count that is not a multiple of the channel count, a packet for a disabled stream
   * - ``overrun``
     - packets that cross the tail in mid-packet are cut at the first offending frame
   * - ``timestamp_full``
     - more than 32 packets in flight, every sample still plays
   * - ``random_init``
     - random RAM contents, resampled start-up output never shows unwritten data
   * - ``reset_core``, ``reset_bclk``
     - a reset of each domain alone in mid-traffic and an access in the first cycle after it
   * - ``missed_group``
     - a lost group and the recovery to integrity
   * - ``registers``
     - reset values, access types, ``pslverr``, byte strobes, W1C, counters, commit refusals, coefficient read-back
   * - ``back_to_back_events``
     - every ordered pair of gap, duplicate, late, malformed, disabled-stream and in-sequence packets, 0 to 40 idle cycles apart, on every event bit and counter
   * - ``index_wrap``
     - reference and resampled streams across index 0x8000_0000 and across zero
   * - ``lock_time``, ``lock_time_minus``
     - lock within 20 ms from a synthesizer 100 ppm off, both signs, at the reset acquisition gains
   * - ``departure``
     - every reference sample after lock within +/-100 ns of its due time plus ``CODEC_LATENCY``
   * - ``fill_settle``
     - a talker drifting by +100 ppm and one by -100 ppm, fill within +/-2 samples of the target after each packet, no slip
   * - ``ts_wrap``, ``ts_wrap48``
     - the 32-bit presentation time and the 48-bit internal time wrap during lock without disturbance
   * - ``time_step``
     - local time and the talkers step forward and back together, relock without a break in the reference
   * - ``ref_loss``
     - the reference talker stops, holdover holds the integrator, the talker returns, realignment and relock
   * - ``ref_switch``, ``ref_switch_ramp``
     - change of reference at run time, in place and with the ramp when look-ahead is short, with small rings and short latency
   * - ``stale_at_ring_depth``, ``gap_at_ring_depth``, ``overrun_first_frame``, ``fill_register``, ``runtime_commit``, ``lost_group_skip``, ``reset_edges``
     - directed cases found by mutation testing: packet outcome at exactly one ring, no timestamp from a packet without a committed first frame, the ``FILL`` register, a run-time commit of a playing stream, the skip of a lost group, and the first word-clock edges after a core reset
   * - ``unit_resampler*``
     - bit-exact outputs with random stalls, rounding and saturation, the table ends and mirror point at fraction zero, coefficient access timing, reset, and the precision figures below
   * - ``unit_servo_*``
     - bit-exact frequency words, responses against linear loop theory for 125 us and 1 ms measurement periods, lock, holdover, steps, realignment, clamps
   * - ``unit_rate_*``
     - bit-exact ratios, loop and fill responses, clamps, lock, start at equilibrium

Resampler precision
-------------------

The precision tests drive the resampler RTL with the real coefficient table and a long 24-bit tone, with the read position advancing by a constant ratio. A Python check fits the ideal tone at the exact read positions to the output by least squares and measures the residual with a four-term Blackman-Harris window. THD+N is the residual power from 20 Hz to 20 kHz over the tone power, and the worst image is the largest residual spur up to half the sample rate. The same measurement of a SciPy floating-point model of the resampler shows the loss of the fixed-point arithmetic, and a spur of known level is injected to calibrate the measurement.

Mutation testing
----------------

A script draws one-line faults across the RTL units from a fixed seed and a fixed list of operators, and the table of faults, the test that should catch each and its result is kept with it. ``make mutants`` applies each row marked for CI to a copy of the design and runs its test.

Coverage
--------

Every test of the lists also runs under Verilator, from one build of each testbench: the top-level testbench with the RTL, and each unit testbench with its own files. The test is chosen at run time by ``+TEST``, as in the simulator, and a test must pass in both. ``make coverage`` builds the testbenches, runs the whole list with ``JOBS`` tests at a time (3 unless set), merges the coverage data of every run with ``verilator_coverage`` and measures the line and branch coverage of the files under ``rtl/`` alone. ``make test-verilator TEST=name`` runs one test from the same build.

The target fails when a build or a step cannot run, when any test fails under Verilator, when line or branch coverage is under 90 %, when an exclusion no longer names its line, or when a cover point below has no hit. A coverage hole gets a test. A line is excluded only when the design cannot reach it, and every exclusion is listed in ``dv/coverage/exclusions.txt`` by file and line together with the line's text and the reason, so that an exclusion whose line has moved fails the target instead of excluding another line.

The build splits the generated C++ into files and functions of bounded size, compiles it in ``JOBS`` parallel jobs at a low optimization level, and turns off Verilator's deduplication of identical logic, whose run time grows with the square of the testbench's inlined calls. The APB host is a class, so that its transfers are called rather than copied into every test, and each group of tests runs as a process of its own, so that no compiled function holds every test.

Cover points
~~~~~~~~~~~~

The cover points are concurrent ``cover property`` statements in ``bmcr_tb_cover``, which is bound into ``bmcr_top``. They observe only the block's ports and the unit ports named in the Beatrice-MCR unit specification. Verilator counts their hits into the same coverage data, and the target reads the merged counts, since ``get_coverage()`` returns zero there.

.. list-table::
   :header-rows: 1

   * - cover points
     - hit when
   * - ``cover_in_sequence_s``, for each stream s
     - a first beat carries the commit index of an active, enabled stream
   * - ``cover_late_s``, ``cover_gap_s``, ``cover_malformed_s``, ``cover_overrun_s``
     - the ingress reports ``LATE``, ``MISSING``, ``MALFORMED`` or ``OVERRUN`` for the stream
   * - ``cover_discontinuity_s``, ``cover_stale_s``
     - the ingress reports ``DISCONT`` with a resynchronization of the stream within 8 cycles of it, or without one
   * - ``cover_rate_48k``, ``cover_rate_96k``, ``cover_rate_192k``
     - a stream plays at that rate
   * - ``cover_state_disabled``, ``cover_state_waiting``, ``cover_state_aligning``, ``cover_state_playing``
     - a stream is in that state (the muted state is reserved and never entered, so it has no cover point)
   * - ``cover_gear_to_tracking``, ``cover_gear_to_acquisition``
     - the servo locks or unlocks, which changes its gains
   * - ``cover_holdover``, ``cover_rejoin``
     - the servo enters holdover, and leaves it when measurements return
   * - ``cover_ref_change_in_place``, ``cover_ref_change_ramp``
     - after a change of reference the old reference goes on without a silent group for 48 groups, or plays a silent group within them
   * - ``cover_irq_*``
     - each event that sets an ``EVENTS`` bit of a stream (``COMMIT_ERROR`` as read from ``EVENTS``), each global interrupt cause, and ``irq_o`` high
   * - ``cover_refuse_fit``, ``cover_refuse_overlap``, ``cover_refuse_depth``, ``cover_refuse_channels``, ``cover_refuse_rate``
     - a commit of an enabled stream whose shadow, as written over APB, breaks that rule of the commit check
   * - ``cover_fifo_full``, ``cover_fifo_empty``
     - an enabled codec port's FIFO has no free entry, or all 16 free
   * - ``cover_arb_bypass_over_write``, ``cover_arb_write_over_tap``, ``cover_arb_tap_over_write``
     - an ingress write waits while no tap read is granted (a bypass read holds the port), or a write and a tap read request the port in one cycle and the write or the tap read is granted

Coverage results
~~~~~~~~~~~~~~~~

``make coverage`` has not yet completed the whole list in one run within its time limit. The figures below were measured with the models and the report script of ``make coverage`` on seed 1, running the tests in batches and merging their data with ``verilator_coverage``. All 75 tests passed under Verilator, and the figures merge the data of all 75. The cover points were counted in a build in which each packet-kind point still summed the four streams, so the per-stream points have not been counted yet. No line is excluded.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - result
   * - lines of ``rtl/``
     - 90 %
     - 98.3 % (2,407 of 2,449)
   * - branches of ``rtl/``
     - 90 %
     - 97.4 % (1,718 of 1,764)
   * - cover points, packet kinds summed over the streams
     - every point hit
     - 43 of 43

The top-level testbench simulates 55 to 160 us of simulated time a second under Verilator, depending on the load of the machine. The list holds about 400 ms of top-level simulated time, so a run takes 40 minutes to two hours of CPU time, and ``fill_settle`` alone needs 6 to 16 minutes, which is over the 10 minutes that the coverage run is allowed. A profile of ``ref_bypass`` puts about 30 % of that time in Verilator's run-time lookups of assertion control, made once for every evaluation of a concurrent assertion.
